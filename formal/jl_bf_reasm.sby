[tasks]
bmc
map
cover

[options]
bmc: mode bmc
bmc: depth 6
map: mode prove
map: depth 1
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc bitwuzla
map: smtbmc yices
cover: smtbmc yices

[script]
~map: read_slang -I. jl_bf_poslen.v jl_bf_reasm.v jl_bf_reasm_formal.sv --top jl_bf_reasm_formal
~map: prep -top jl_bf_reasm_formal
map: read_slang -I. jl_bf_poslen.v jl_bf_reasm_map_formal.sv --top jl_bf_reasm_map_formal
map: prep -top jl_bf_reasm_map_formal
memory_map
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/include/jl_defs.vh
../rtl/jl_bf_poslen.v
../rtl/jl_bf_reasm.v
jl_bf_reasm_formal.sv
jl_bf_reasm_map_formal.sv
