[tasks]
control
data
cover

[options]
control: mode prove
control: depth 2
data: mode prove
data: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
control: read_slang -I. jl_skid.v jl_rob.v jl_rob_formal.sv --top jl_rob_formal
data: read_slang -I. -D ROB_DATA jl_skid.v jl_rob.v jl_rob_formal.sv --top jl_rob_formal
cover: read_slang -I. jl_skid.v jl_rob.v jl_rob_formal.sv --top jl_rob_formal
prep -top jl_rob_formal
memory_map
opt -fast

[files]
../rtl/include/jl_defs.vh
../rtl/jl_skid.v
../rtl/jl_rob.v
jl_rob_formal.sv
