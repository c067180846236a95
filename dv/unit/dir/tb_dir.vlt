`verilator_config

// The testbench instantiates the shared interfaces alone, so the fields
// that belong to other units are neither driven nor read here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_*_if.sv"
