`verilator_config

// Count lines and branches of the RTL only. Cover properties in the checkers
// are user points and stay on.
coverage_off -file "*dv/*"
