# Top-level tests of the four-node machine

TOP_DIR := dv/top
# Four controllers flattened into one module make the C++ several times
# larger, so the harness keeps its modules as separate classes
TOP_TB  := -fno-inline --build-jobs $(NPROC) $(TOP_DIR)/bnc_tb_top.vlt +incdir+$(TOP_DIR) $(TOP_DIR)/bnc_tb_pkg.sv

# Small parameter set of the top-level tests
TOP_PARAMS := -GNUM_NODES=4 -GRRT_ENTRIES=16 -GEXD_SETS=512 -GRLD_SETS=512 -GDIR_BANKS=1 \
              -GLB_ENTRIES=64 -GEVICT_ENTRIES=8

# Default parameter set, for the random test at full size and the throughput target
TOP_FULL_PARAMS := -GNUM_NODES=32 -GRRT_ENTRIES=128 -GEXD_SETS=8192 -GRLD_SETS=8192 -GDIR_BANKS=4 \
                   -GLB_ENTRIES=256 -GEVICT_ENTRIES=32

# Directed, random and measurement tests of the design
TOP_TESTS := top_remote_read top_remote_write top_upgrade top_three_hop top_inv_sharers \
             top_writeback top_merged_reads top_reset_first_access top_latency \
             top_random_1 top_random_2 top_random_3 top_reset_mid_traffic \
             top_inv_merge top_wb_cross_wb_first top_wb_cross_snoop_first top_race_gone_read \
             top_upgrade_recall top_request_behind_putm top_inv_before_deferred \
             top_recall_forward_cycle top_home_wb_cross_snoop \
             top_random_crc top_crc_replay_full top_ecc_exd top_ecc_rld top_decode_error \
             top_random_4 top_random_5 top_random_6 top_random_7 \
             top_random_crc_2 top_poison top_random_poison top_local_remote_race_home \
             top_local_remote_race_fresh top_local_remote_race_gone \
             top_cex_recall_wb top_cex_read_before_answer top_cex_evict_before_answer \
             top_cex_wb_cmp_overtakes top_cex_sharer_data top_cex_wb_before_snoop top_cex_victim_update \
             top_random_full_dir top_evict_upgrade_before_ptr top_evict_upgrade_after_ptr \
             top_evict_upgrade_inv_in_home top_home_contention

# Four controllers with the largest trackers and pool, small directories,
# and node numbers past four for the node models
TOP_WIDE_PARAMS := -GNUM_NODES=8 -GRRT_ENTRIES=128 -GEXD_SETS=512 -GRLD_SETS=512 -GDIR_BANKS=4 \
                   -GLB_ENTRIES=256 -GEVICT_ENTRIES=32

# Uncached, interrupt, poison end to end and RAS register tests
TOP_TESTS += top_uc_write_read top_uc_random top_int_msg top_uc_timeout top_poison_e2e \
             top_compack_hold top_ras_apb

# Uncached stress: a slow target, a silent node beside coherent traffic,
# interrupt order and the uncached error logs
TOP_TESTS += top_ucs_pool_fill top_ucs_silent_coherent top_ucs_int_order top_ucs_error_logs

# Export directory evictions with a full eviction buffer, a recall crossing a
# PutM and sharers in exact pointers
TOP_TESTS += top_evict_buffer_full top_evict_putm_before_recall top_evict_putm_after_recall \
             top_evict_sharers_ptr

# Full lengths of the tests whose CI form is shorter, on the small build.
# Each runs at the seed of its CI form.
TOP_LONG_TESTS := top_random_1_long top_random_2_long top_random_3_long top_reset_mid_traffic_long \
                  top_local_remote_race_home_long top_local_remote_race_gone_long \
                  top_random_full_dir_long top_random_4_long top_random_5_long top_random_6_long \
                  top_random_7_long top_random_crc_long top_random_crc_2_long top_random_poison_long

# Tests at the default parameters
TOP_FULL_TESTS := top_random_full

# Tests of the wide build
TOP_WIDE_TESTS := top_evict_upgrade_before_vec top_evict_upgrade_after_vec

# Eviction of a line with sharers in the pair vector, which needs node models
TOP_WIDE_TESTS += top_evict_sharers_vec

# Four controllers at the sizes of the throughput target, with directories
# of 512 sets, which hold the streams' working sets, and four node numbers
TOP_TPUT_PARAMS := -GNUM_NODES=4 -GRRT_ENTRIES=128 -GEXD_SETS=512 -GRLD_SETS=512 -GDIR_BANKS=4 \
                   -GLB_ENTRIES=256 -GEVICT_ENTRIES=32

# Read rate tests of the throughput build
TOP_TPUT_TESTS := top_throughput top_throughput_evict

# Self-tests of the testbench models, which exercise no RTL
TOP_SELFTESTS := top_selftest_crc top_selftest_link top_selftest_switch top_selftest_socket \
                 top_selftest_socket_stale top_selftest_socket_late top_selftest_socket_stale_grant \
                 top_selftest_socket_slow \
                 top_selftest_socket_poison_added top_selftest_socket_poison_dropped top_selftest_fnode \
                 top_selftest_fnode_grant top_selftest_fnode_inv

# The CompAck rule judged at the socket's port, at its earliest legal snoop
# and against a stand-in that snoops too early
TOP_SELFTESTS += top_selftest_socket_compack_edge top_selftest_socket_early_snoop

# Uncached order and read checks of the reference model, with planted faults
TOP_SELFTESTS += top_selftest_ref_uc top_selftest_ref_uc_unperformed top_selftest_ref_uc_order \
                 top_selftest_ref_uc_stale

TESTS += $(TOP_TESTS) $(TOP_SELFTESTS)

# The wide and full builds take tens of minutes, so their tests run under
# make test-long and not in make test
LONG_TESTS += $(TOP_LONG_TESTS) $(TOP_FULL_TESTS) $(TOP_TPUT_TESTS) $(TOP_WIDE_TESTS)

# The read rate tests run far longer than their build, so the throughput
# build is compiled at -O1
VL_HARNESS_KEYS += top_tput

# Every test of one parameter set runs the same build. Each build defines
# BNC_TB_SMALL, BNC_TB_TPUT, BNC_TB_WIDE or BNC_TB_FULL, and the test dispatch calls only
# the tests of that build, so Verilator leaves every other test task out of
# the testbench module. That module held every test task of every build in
# one 135,000-line C++ file, which alone kept the wide build at -O1 compiling
# for over 90 minutes. With the dispatch cut to top_remote_read, the small
# build's testbench module came to 4,323 lines, and the whole build took
# 1,535 s of CPU time and 1,398 s at -O0 on 8 cores at a load of 37 to 56,
# nearly all of it in the RTL's C++. top_remote_read then ran in 9.0 s.
TOP_CMD = $(call BNC_SHARED_VBUILD,top_small) $(TOP_TB) $(TOP_PARAMS) +define+BNC_TB_SMALL \
          --top-module bnc_tb_top $(TOP_DIR)/bnc_tb_top.sv && $(call BNC_SHARED_VRUN,top_small)
TOP_SELFTEST_CMD = $(call BNC_SHARED_VBUILD,top_selftest) $(TOP_TB) --top-module bnc_tb_selftest \
                   $(TOP_DIR)/bnc_tb_selftest.sv && $(call BNC_SHARED_VRUN,top_selftest)

TOP_FULL_CMD = $(call BNC_SHARED_VBUILD,top_full) $(TOP_TB) $(TOP_FULL_PARAMS) +define+BNC_TB_FULL \
               --top-module bnc_tb_top $(TOP_DIR)/bnc_tb_top.sv && $(call BNC_SHARED_VRUN,top_full)

TOP_WIDE_CMD = $(call BNC_SHARED_VBUILD,top_wide) $(TOP_TB) $(TOP_WIDE_PARAMS) +define+BNC_TB_WIDE \
               --top-module bnc_tb_top $(TOP_DIR)/bnc_tb_top.sv && $(call BNC_SHARED_VRUN,top_wide)

TOP_TPUT_CMD = $(call BNC_SHARED_VBUILD,top_tput) $(TOP_TB) $(TOP_TPUT_PARAMS) +define+BNC_TB_TPUT \
               --top-module bnc_tb_top $(TOP_DIR)/bnc_tb_top.sv && $(call BNC_SHARED_VRUN,top_tput)

$(foreach test,$(TOP_TESTS) $(TOP_LONG_TESTS),$(eval $(test)_CMD = $$(TOP_CMD)))
$(foreach test,$(TOP_TPUT_TESTS),$(eval $(test)_CMD = $$(TOP_TPUT_CMD)))
$(foreach test,$(TOP_WIDE_TESTS),$(eval $(test)_CMD = $$(TOP_WIDE_CMD)))
$(foreach test,$(TOP_FULL_TESTS),$(eval $(test)_CMD = $$(TOP_FULL_CMD)))
$(foreach test,$(TOP_SELFTESTS),$(eval $(test)_CMD = $$(TOP_SELFTEST_CMD)))
