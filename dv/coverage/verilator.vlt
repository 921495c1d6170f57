`verilator_config
// only the design is measured
coverage_off -file "dv/*"
coverage_off -file "rtl/sva/*_chk.sv"
