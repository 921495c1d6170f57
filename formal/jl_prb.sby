[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. jl_secded_enc.v jl_secded_dec.v jl_h3.v jl_ram_sp.v jl_ram_tiles.v jl_prb_arb.v jl_prb_credit.v jl_prb_eng.v jl_prb_err.v jl_prb_hash.v jl_prb_read.v jl_prb_lane.v jl_prb_pick.v jl_prb.v jl_prb_formal.sv --top jl_prb_formal
prep -top jl_prb_formal
memory_map
opt -fast

[files]
../rtl/include/jl_defs.vh
../rtl/include/jl_seed_default.vh
../rtl/jl_secded_enc.v
../rtl/jl_secded_dec.v
../rtl/jl_h3.v
../rtl/jl_ram_sp.v
../rtl/jl_ram_tiles.v
../rtl/jl_prb_arb.v
../rtl/jl_prb_credit.v
../rtl/jl_prb_eng.v
../rtl/jl_prb_err.v
../rtl/jl_prb_hash.v
../rtl/jl_prb_read.v
../rtl/jl_prb_lane.v
../rtl/jl_prb_pick.v
../rtl/jl_prb.v
jl_prb_formal.sv
