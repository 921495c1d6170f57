# Lookup error record: the default of prb_first is only seen when no entry
# is flagged, and then every drop term is masked by prb_flag.
[gold]
read_slang -I../../rtl/include ../../rtl/jl_prb_err.v --top jl_prb_err
prep -top jl_prb_err

[gate]
read_slang -I../../rtl/include ../../build/mutants/M025/rtl/jl_prb_err.v --top jl_prb_err
prep -top jl_prb_err

# prove through the priority select rather than at it
[match *]
gold-nomatch prb_first
gate-nomatch prb_first

[strategy sat]
use sat
depth 1
