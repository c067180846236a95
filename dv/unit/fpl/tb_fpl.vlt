`verilator_config

// The testbench models keep their state in variables updated in place at the
// clock edge and drive the packet layer only through nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/fpl/*"

// Monitors and models read only the fields they check, and the testbench
// joins two packet layers alone, so interface fields that belong to other
// units are neither driven nor read
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/fpl/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_*_if.sv"
