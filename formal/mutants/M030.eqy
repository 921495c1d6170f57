# Relocation search: every bit of the default of reloc_free is assigned in
# the loop below it, so the mutated constant never reaches a register.
[gold]
read_slang -I../../rtl/include ../../rtl/jl_h3.v ../../rtl/jl_upd_reloc.v --top jl_upd_reloc
prep -top jl_upd_reloc

[gate]
read_slang -I../../rtl/include ../../rtl/jl_h3.v ../../build/mutants/M030/rtl/jl_upd_reloc.v --top jl_upd_reloc
prep -top jl_upd_reloc

[strategy sat]
use sat
depth 1
