+incdir+rtl/include
rtl/jl_fifo.v
rtl/jl_ram_sp.v
rtl/jl_ram_tiles.v
rtl/jl_bf_rank.v
rtl/jl_bf_pack.v
rtl/jl_bf_lanes.v
rtl/jl_bf_issue.v
rtl/jl_bf_bank.v
rtl/jl_bf_poslen.v
rtl/jl_bf_reasm.v
rtl/jl_bf_perr.v
rtl/jl_bf.v
rtl/sva/jl_bf_chk.sv
dv/unit/bf/tb_bf.sv
