+incdir+rtl/include
rtl/jl_rst_sync.v
rtl/jl_fifo.v
rtl/jl_skid.v
rtl/jl_ram_sp.v
rtl/jl_ram_tiles.v
rtl/jl_h3.v
rtl/jl_secded_enc.v
rtl/jl_secded_dec.v
rtl/jl_req.v
rtl/jl_idx.v
rtl/jl_bf.v
rtl/jl_prb.v
rtl/jl_rob.v
rtl/jl_upd.v
rtl/jl_csr.v
rtl/jl_top.v
