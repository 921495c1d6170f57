+incdir+rtl/include
rtl/jl_ram_sp.v
rtl/jl_ram_tiles.v
rtl/jl_secded_enc.v
rtl/jl_secded_dec.v
rtl/jl_idx_lane.v
rtl/jl_idx_bad.v
rtl/jl_idx.v
dv/unit/idx/tb_idx.sv
rtl/sva/jl_idx_chk.sv
