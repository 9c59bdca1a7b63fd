`verilator_config

// Coverage of the RTL only
coverage_off -file "dv/det/tb/*"
coverage_off -file "dv/tb/*"
coverage_off -file "dv/sva/*_chk.sv"
