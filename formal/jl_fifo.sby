[tasks]
depth4
depth3
cover

[options]
depth4: mode prove
depth3: mode prove
cover: mode cover
cover: depth 12

[engines]
depth4: abc pdr
depth3: abc pdr
cover: smtbmc yices

[script]
depth4: read_slang jl_fifo.v jl_fifo_formal.sv --top jl_fifo_formal -G DEPTH=4 -G AW=2
cover: read_slang jl_fifo.v jl_fifo_formal.sv --top jl_fifo_formal -G DEPTH=4 -G AW=2
depth3: read_slang jl_fifo.v jl_fifo_formal.sv --top jl_fifo_formal -G DEPTH=3 -G AW=2
prep -top jl_fifo_formal
memory_map

[files]
../rtl/jl_fifo.v
jl_fifo_formal.sv
