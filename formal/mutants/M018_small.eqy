# Filter input buffer at a reduced size (WIDTH 10, SLICE 4, two padding
# bits), with the same padding rule as the full-size proof.
[gold]
read_slang -I../../rtl/include ../../rtl/jl_bf_buf.v --top jl_bf_buf -G WIDTH=10 -G SLICE=4
prep -top jl_bf_buf
memory_map
splitcells
splitnets
opt_clean -purge

[gate]
read_slang -I../../rtl/include ../../build/mutants/M018/rtl/jl_bf_buf.v --top jl_bf_buf -G WIDTH=10 -G SLICE=4
prep -top jl_bf_buf
memory_map
splitcells
splitnets
opt_clean -purge

[strategy sat]
use sat
depth 1
