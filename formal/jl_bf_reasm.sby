[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. jl_bf_rank.v jl_bf_reasm.v jl_bf_reasm_formal.sv --top jl_bf_reasm_formal
prep -top jl_bf_reasm_formal
memory_map
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/include/jl_defs.vh
../rtl/jl_bf_rank.v
../rtl/jl_bf_reasm.v
jl_bf_reasm_formal.sv
