`verilator_config
// Line and branch points on the RTL only, the checkers' cover properties stay
coverage_off -file "dv/*"
