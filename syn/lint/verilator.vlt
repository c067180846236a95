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

// The address map decodes only the word index of its window and answers
// reads combinationally, so the outer address bits and the read strobe are
// not needed there
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_regbus_if.sv" -match "*'addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_regbus_if.sv" -match "*'read'*"

// The pool hands out IDs from per-client stashes and counts classes at
// reservation, so the class given with an allocation is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_lb_ctl_if.sv" -match "*alloc_class*"

// The snoop engine reads only hit, mark and unknown from its directory port
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_dir_if.sv" -match "*rsp_way*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_dir_if.sv" -match "*rsp_state*"

// The snoop engine serves a forward from a writeback buffer whatever its
// state, so the dirty flag of a probe result is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_rrt_probe_if.sv" -match "*result_dirty*"

// Byte enables and the data flag of a socket request are used only by the
// uncached unit, which is not built, and the tracker knows writebacks by
// their opcode
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_sreq_if.sv" -match "*'info'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bnc_sreq_if.sv" -match "*has_data*"

// Split the levels of the prefix tree, because each level reads the one below
// it in the same packed array and would otherwise look like a loop
split_var -module "bnc_ffs" -var "below"

// A one-bit find-first-set has a single level with nothing to split
lint_off -rule SPLITVAR -file "*rtl/common/bnc_ffs.sv" -match "*bitwidth is 1*"

// The completion offer block drives the probe tags and reads the probe hits,
// which depend only on those tags, so the loop is false. make elab fails on
// any real combinational loop.
lint_off -rule UNOPTFLAT -file "*rtl/sla/bnc_sla.sv" -match "*cat_probe_hit*"
