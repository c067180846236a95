`verilator_config

// The testbench instantiates the shared interfaces alone, so the fields
// that belong to other units are neither driven nor read here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/bnc_*_if.sv"

// The testbench drives its stand-ins from procedural code
lint_off -rule BLKSEQ -file "*dv/unit/ht/tb_ht.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/ht/tb_ht.sv"
lint_off -rule UNUSEDPARAM -file "*dv/unit/ht/tb_ht.sv"
lint_off -rule DECLFILENAME -file "*dv/unit/ht/tb_ht.sv"

// Message fields are plain integers in the models, converted where they
// meet the packet fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/ht/tb_ht.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/ht/tb_ht.sv"

// The clock starts low before time zero
lint_off -rule PROCASSINIT -file "*dv/unit/ht/tb_ht.sv"

// The stand-ins' outputs are set by the clocked model and by the reset
// sequence
lint_off -rule MULTIDRIVEN -file "*rtl/if/bnc_*_if.sv"

// The file list carries the link agent's package, whose constants only the
// link agent uses, and the link agent is not part of this testbench
lint_off -rule UNUSEDPARAM -file "*rtl/sla/bnc_sla_pkg.sv"
