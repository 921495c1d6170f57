# Filter input buffer as instanced in the filter (WIDTH 3177, 23 padding
# bits): the padding is stored but never read, so it cannot reach out_data.
[gold]
read_slang -I../../rtl/include ../../rtl/jl_bf_buf.v --top jl_bf_buf -G WIDTH=3177
prep -top jl_bf_buf
memory_map
splitcells
splitnets
opt_clean -purge

[gate]
read_slang -I../../rtl/include ../../build/mutants/M018/rtl/jl_bf_buf.v --top jl_bf_buf -G WIDTH=3177
prep -top jl_bf_buf
memory_map
splitcells
splitnets
opt_clean -purge

[strategy sat]
use sat
depth 1
