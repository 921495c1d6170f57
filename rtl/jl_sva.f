rtl/sva/jl_bf_chk.sv
rtl/sva/jl_bf_front_chk.sv
rtl/sva/jl_csr_chk.sv
rtl/sva/jl_idx_chk.sv
rtl/sva/jl_prb_chk.sv
rtl/sva/jl_req_chk.sv
rtl/sva/jl_rob_chk.sv
rtl/sva/jl_top_chk.sv
rtl/sva/jl_upd_chk.sv
rtl/sva/jl_fifo_chk.sv
rtl/sva/jl_skid_chk.sv
