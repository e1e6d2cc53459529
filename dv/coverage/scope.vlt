`verilator_config
// Line and branch points of the RTL only. Covers in dv/coverage stay on.
coverage_off -file "dv/*"
coverage_on -file "dv/coverage/*"
