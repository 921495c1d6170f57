[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 100
cover: mode cover
cover: depth 90

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. jl_h3.v jl_upd_reloc.v jl_upd_reloc_formal.sv --top jl_upd_reloc_formal
prep -top jl_upd_reloc_formal
memory_map
opt -fast
prove: techmap
bmc: techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/include/jl_defs.vh
../rtl/include/jl_seed_default.vh
../rtl/jl_h3.v
../rtl/jl_upd_reloc.v
jl_upd_reloc_formal.sv
