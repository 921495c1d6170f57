[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 26

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. jl_req.v jl_req_formal.sv --top jl_req_formal
prep -top jl_req_formal

[files]
../rtl/include/jl_defs.vh
../rtl/jl_req.v
jl_req_formal.sv
