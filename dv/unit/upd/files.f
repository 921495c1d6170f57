+incdir+rtl/include
rtl/jl_h3.v
rtl/jl_upd_key.v
rtl/jl_upd_cnt.v
rtl/jl_upd_mem.v
rtl/jl_upd_match.v
rtl/jl_upd_reloc.v
rtl/jl_upd_fix.v
rtl/jl_upd_cmd.v
rtl/jl_upd_seq.v
rtl/jl_upd_loc.v
rtl/jl_upd_beat.v
rtl/jl_upd_port.v
rtl/jl_upd.v
rtl/sva/jl_upd_chk.sv
dv/unit/upd/tb_upd.sv
