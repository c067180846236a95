# One-controller tests: one bnc_top, its socket model, and node models for
# every other node behind the switch model

ONE_DIR := dv/top
ONE_TB  := $(ONE_DIR)/bnc_tb_top.vlt +incdir+$(ONE_DIR) $(ONE_DIR)/bnc_tb_pkg.sv \
           --top-module bnc_tb_one $(ONE_DIR)/bnc_tb_one.sv

# Parameter sets that take every parameter to both ends of its range and
# DIR_BANKS to 1, 2 and 4. The high set is the shipped default, at which the
# throughput targets are stated.
ONE_PARAMS_low  := -GNUM_NODES=4 -GRRT_ENTRIES=16 -GEXD_SETS=512 -GRLD_SETS=8192 -GDIR_BANKS=1 \
                   -GLB_ENTRIES=64 -GEVICT_ENTRIES=8
ONE_PARAMS_mid  := -GNUM_NODES=32 -GRRT_ENTRIES=128 -GEXD_SETS=512 -GRLD_SETS=512 -GDIR_BANKS=2 \
                   -GLB_ENTRIES=256 -GEVICT_ENTRIES=64
ONE_PARAMS_high := -GNUM_NODES=32 -GRRT_ENTRIES=128 -GEXD_SETS=8192 -GRLD_SETS=8192 -GDIR_BANKS=4 \
                   -GLB_ENTRIES=256 -GEVICT_ENTRIES=32

# Test name and the case it runs, per parameter set
ONE_TESTS_low  := top_one_low_home:home top_one_low_remote:remote top_one_low_evict:evict \
                  top_one_low_random:random top_one_reset_alone:reset_alone \
                  top_one_reset_alone_stream:reset_alone_stream \
                  top_one_cross_inv_data:cross_inv_data top_one_cross_regrant_wb:cross_regrant_wb \
                  top_one_cross_wb_stale:cross_wb_stale top_one_cross_wb_stale_light:cross_wb_stale_light \
                  top_one_cross_putm_error:cross_putm_error \
                  top_one_cross_compack_forward:cross_compack_forward \
                  top_one_cross_compack_recall:cross_compack_recall \
                  top_one_cross_set_stress:cross_set_stress \
                  top_one_low_home_contention:home_contention \
                  top_one_low_home_held_forwards:home_held_forwards
ONE_TESTS_mid  := top_one_vector_skip_home:vector_skip_home top_one_vector_upgrade:vector_upgrade \
                  top_one_overflow_inv:overflow_inv top_one_decode_fabric:decode_fabric \
                  top_one_refused_victim:refused_victim top_one_mid_remote:remote \
                  top_one_mid_evict:evict top_one_mid_random:random
ONE_TESTS_high := top_one_high_home:home top_one_high_remote:remote top_one_high_evict:evict \
                  top_one_high_random:random top_one_home_throughput:home_throughput \
                  top_one_req_throughput:req_throughput

# Snoop answers behind held socket reads, the home under many shared lines,
# first-response bounds, merged reads meeting an Inv, APB and replay registers
ONE_TESTS_low  += top_one_low_snoop_req_buffer_1:snoop_req_buffer_1 \
                  top_one_low_snoop_req_buffer_2:snoop_req_buffer_2 \
                  top_one_low_req_buffer_late:req_buffer_late \
                  top_one_low_snoop_behind_write:snoop_behind_write \
                  top_one_low_home_many_lines:home_many_lines \
                  top_one_low_cmp_behind_reads:cmp_behind_reads \
                  top_one_low_rsp_credit_2:rsp_credit_2 top_one_low_merged_read_inv:merged_read_inv \
                  top_one_apb_unaligned:apb_unaligned top_one_req_timeout_log:req_timeout_log \
                  top_one_replay_period:replay_period top_one_nak_nothing_stored:nak_nothing_stored \
                  top_one_timeout_lowered:timeout_lowered top_one_limit_lowered:limit_lowered
ONE_TESTS_high += top_one_high_snoop_req_buffer_1:snoop_req_buffer_1 \
                  top_one_high_snoop_req_buffer_2:snoop_req_buffer_2 \
                  top_one_high_wb_behind_writebacks:wb_behind_writebacks \
                  top_one_high_wb_behind_full_cat:wb_behind_full_cat \
                  top_one_high_inv_victim_reorder:inv_victim_reorder \
                  top_one_high_rsp_credit_1:rsp_credit_1 top_one_high_rsp_credit_2:rsp_credit_2

# Forwards parked at a request entry ahead of a WbMtoI, and bursts of export
# directory victims
ONE_TESTS_low  += top_one_cross_parked_forward:cross_parked_forward
ONE_TESTS_high += top_one_exd_victim_burst:exd_victim_burst

# First responses with two socket DAT buffers, or one RSP buffer among
# uncached writes and interrupt messages
ONE_TESTS_low  += top_one_low_dat_credit_2:dat_credit_2 top_one_low_rsp_credit_1_uc:rsp_credit_1_uc
ONE_TESTS_high += top_one_high_dat_credit_2:dat_credit_2 top_one_high_rsp_credit_1_uc:rsp_credit_1_uc

# Every test of one set runs the same build
define ONE_SET
$(foreach entry,$(ONE_TESTS_$(1)),$(eval $(firstword $(subst :, ,$(entry)))_CMD = \
  $$(call BNC_SHARED_VBUILD,one_$(1)) $$(ONE_TB) $$(ONE_PARAMS_$(1)) && \
  $$(call BNC_SHARED_VRUN,one_$(1)) +case=$(lastword $(subst :, ,$(entry)))))
TESTS += $(foreach entry,$(ONE_TESTS_$(1)),$(firstword $(subst :, ,$(entry))))
endef

$(foreach set,low mid high,$(eval $(call ONE_SET,$(set))))
