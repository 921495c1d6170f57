[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang jl_skid.v jl_skid_formal.sv --top jl_skid_formal
prep -top jl_skid_formal

[files]
../rtl/jl_skid.v
jl_skid_formal.sv
