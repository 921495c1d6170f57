+incdir+rtl/include
rtl/jl_ram_sp.v
rtl/jl_ram_tiles.v
rtl/jl_h3.v
rtl/jl_secded_enc.v
rtl/jl_secded_dec.v
rtl/jl_prb_pick.v
rtl/jl_prb_hash.v
rtl/jl_prb_read.v
rtl/jl_prb_lane.v
rtl/jl_prb_arb.v
rtl/jl_prb_eng.v
rtl/jl_prb_err.v
rtl/jl_prb_credit.v
rtl/jl_prb.v
rtl/sva/jl_prb_chk.sv
dv/unit/prb/tb_prb.sv
