`verilator_config

// The package is split into include files, one per model, named after the model
lint_off -rule DECLFILENAME -file "*dv/top/bnc_tb_*.svh"
lint_off -rule DECLFILENAME -file "*dv/top/bnc_tb_pkg.sv"

// Class members are read through object handles, which the unused-signal
// check does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/top/bnc_tb_*.svh"

// The clocked model step calls class methods whose locals are assigned with
// blocking statements on purpose; only the port drives use nonblocking ones
lint_off -rule BLKSEQ -file "*dv/top/bnc_tb_top.sv"

// Class members are written and read through object handles, which the
// driven and unused checks do not follow
lint_off -rule UNDRIVEN -file "*dv/top/bnc_tb_*.svh"

// The port monitor reads single fields of whole flits
lint_off -rule UNUSEDSIGNAL -file "*dv/top/bnc_tb_top.sv"
