# Relocation search: the default of reloc_group_acc is overwritten in the
# first loop pass, because index 0 starts a group.
[gold]
read_slang -I../../rtl/include ../../rtl/jl_h3.v ../../rtl/jl_upd_reloc.v --top jl_upd_reloc
prep -top jl_upd_reloc

[gate]
read_slang -I../../rtl/include ../../rtl/jl_h3.v ../../build/mutants/M010/rtl/jl_upd_reloc.v --top jl_upd_reloc
prep -top jl_upd_reloc

[strategy sat]
use sat
depth 1
