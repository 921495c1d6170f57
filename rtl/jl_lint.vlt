`verilator_config
// Every module includes the shared JL_ constants and uses only a subset of them.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'JL_*"
