+incdir+rtl/include
rtl/jl_skid.v
rtl/jl_rob.v
rtl/sva/jl_rob_chk.sv
dv/unit/rob/tb_rob.sv
