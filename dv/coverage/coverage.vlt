`verilator_config
// Coverage counts the RTL only
coverage_off -file "*dv/tb/*"
