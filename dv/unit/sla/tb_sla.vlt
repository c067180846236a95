`verilator_config

// The behavioral models update their own state with blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/sla/tb_sla*"

// Model state starts from declared values and is cleared again at each reset
lint_off -rule PROCASSINIT -file "*dv/unit/sla/tb_sla*"

// Data patterns and message records use only some of their fields
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sla/tb_sla*"

// Signals on the unit side of an interface that the testbench does not model
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_*_if.sv"
