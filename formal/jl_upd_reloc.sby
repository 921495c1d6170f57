[tasks]
handshake
home
cover
cover_exec

[options]
handshake: mode prove
home: mode prove
home: depth 8
cover: mode cover
cover: depth 40
cover_exec: mode cover
cover_exec: depth 80
cover_exec: skip 72

[engines]
handshake: abc pdr
home: smtbmc bitwuzla
cover: smtbmc yices
cover_exec: smtbmc yices

[script]
handshake: read_slang -I. -D HANDSHAKE_ONLY jl_h3.v jl_upd_reloc.v jl_upd_reloc_formal.sv --top jl_upd_reloc_formal
home: read_slang -I. -D HELPERS jl_h3.v jl_upd_reloc.v jl_upd_reloc_formal.sv --top jl_upd_reloc_formal
cover: read_slang -I. jl_h3.v jl_upd_reloc.v jl_upd_reloc_formal.sv --top jl_upd_reloc_formal
cover_exec: read_slang -I. -D EXEC_COVER jl_h3.v jl_upd_reloc.v jl_upd_reloc_formal.sv --top jl_upd_reloc_formal
prep -top jl_upd_reloc_formal
memory_map
opt -fast
handshake: techmap
handshake: opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/include/jl_defs.vh
../rtl/include/jl_seed_default.vh
../rtl/jl_h3.v
../rtl/jl_upd_reloc.v
jl_upd_reloc_formal.sv
