`verilator_config
// coverage is measured on the design only
coverage_off -file "dv/*"
