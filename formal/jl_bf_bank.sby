[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. jl_bf_bank.v jl_bf_bank_formal.sv --top jl_bf_bank_formal
prep -top jl_bf_bank_formal
memory_map
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/include/jl_defs.vh
../rtl/jl_bf_bank.v
jl_bf_bank_formal.sv
