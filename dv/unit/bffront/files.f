+incdir+rtl/include
rtl/jl_bf_rank.v
rtl/jl_bf_pack.v
rtl/jl_bf_lanes.v
rtl/jl_bf_issue.v
rtl/sva/jl_bf_front_chk.sv
dv/unit/bffront/tb_bffront.sv
