+incdir+rtl/include
rtl/jl_csr_log.v
rtl/jl_csr_stats.v
rtl/jl_csr.v
rtl/sva/jl_csr_chk.sv
dv/unit/csr/jl_regs_dpi.c
dv/tb/jl_tb_fmt_pkg.sv
dv/unit/csr/tb_csr.sv
