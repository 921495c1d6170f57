[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. jl_prb_arb.v jl_prb_arb_formal.sv --top jl_prb_arb_formal
prep -top jl_prb_arb_formal

[files]
../rtl/include/jl_defs.vh
../rtl/jl_prb_arb.v
jl_prb_arb_formal.sv
