`verilator_config
// Every module includes the shared JL_ constants and uses only a subset of them.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'JL_*"
// The RAM wrapper's reset only reaches the input registers that IN_REG adds.
lint_off -rule UNUSEDSIGNAL -file "*jl_ram_sp.v" -match "Signal is not used: 'rst_n'"
