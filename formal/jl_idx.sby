[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. jl_secded_enc.v jl_secded_dec.v jl_ram_sp.v jl_ram_tiles.v jl_idx_lane.v jl_idx_bad.v jl_idx.v jl_idx_formal.sv --top jl_idx_formal -G IDX_AW=4
prep -top jl_idx_formal
memory_map
opt -fast

[files]
../rtl/include/jl_defs.vh
../rtl/jl_secded_enc.v
../rtl/jl_secded_dec.v
../rtl/jl_ram_sp.v
../rtl/jl_ram_tiles.v
../rtl/jl_idx_lane.v
../rtl/jl_idx_bad.v
../rtl/jl_idx.v
jl_idx_formal.sv
