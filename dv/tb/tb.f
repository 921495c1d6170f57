+incdir+rtl/include
+incdir+dv/tests
dv/tb/jl_tb_fmt_pkg.sv
dv/tb/jl_tb_pkg.sv
dv/tb/jl_tb_axi_mem.sv
dv/tb/jl_tb_backdoor.sv
dv/tb/jl_tb_top.sv
