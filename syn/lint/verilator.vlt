`verilator_config

// The decoder re-encodes the received data and keeps only the parity bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bnc_secded_dec.sv" -match "*code_expected*"

// A one-entry FIFO keeps its only entry in the output register and never
// steers to the body array
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bnc_fifo.sv" -match "*body_p*"

// The testbench package carries its random stream class
lint_off -rule DECLFILENAME -file "*dv/unit/common/bnc_common_tb_pkg.sv"

// Directories locate every line by tag compare, so the way hint is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_dir_if.sv" -match "*req_way*"
