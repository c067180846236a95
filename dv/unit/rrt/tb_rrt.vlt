`verilator_config

// The testbench instantiates the shared interfaces alone, so fields that
// belong to other units are neither driven nor read here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/bnc_*_if.sv"

// The behavioral models update their own bookkeeping at once inside clocked
// processes, and several monitors stamp the watchdog's progress time
lint_off -rule BLKSEQ -file "*dv/unit/rrt/tb_*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/rrt/tb_*"
lint_off -rule PROCASSINIT -file "*dv/unit/rrt/tb_*"

// Probe result codes are listed whole although the cases use a few
lint_off -rule UNUSEDPARAM -file "*dv/unit/rrt/tb_rrt.sv" -match "*PROBE_RETRY*"

// The models index lines, sets and counts with plain integers
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rrt/tb_*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/rrt/tb_*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/rrt/tb_*"

// The test tasks raise a request and the driver process drops it once taken
lint_off -rule MULTIDRIVEN -file "*dv/unit/rrt/tb_*.sv" -match "*_valid_q*"
lint_off -rule MULTIDRIVEN -file "*dv/unit/rrt/tb_rrt.sv" -match "*probe_answered*"
lint_off -rule MULTIDRIVEN -file "*dv/unit/rrt/tb_rrt.sv" -match "*last_progress*"

// The snoop engine's test does not elaborate the tracker, which alone uses
// the tracker package
lint_off -rule UNUSEDPARAM -file "*rtl/rrt/bnc_rrt_pkg.sv"
