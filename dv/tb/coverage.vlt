`verilator_config

// Coverage of the RTL only
coverage_off -file "dv/tb/*"
coverage_off -file "dv/sva/*_chk.sv"

// The constant functions that size the carry-save tree run only while the
// design elaborates, so no simulation can reach their lines
coverage_off -file "rtl/ous_tl_csa.v" -lines 18-57
