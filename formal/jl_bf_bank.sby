[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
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
