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
                  top_one_low_home_contention:home_contention
ONE_TESTS_mid  := top_one_vector_skip_home:vector_skip_home top_one_vector_upgrade:vector_upgrade \
                  top_one_overflow_inv:overflow_inv top_one_decode_fabric:decode_fabric \
                  top_one_refused_victim:refused_victim top_one_mid_remote:remote \
                  top_one_mid_evict:evict top_one_mid_random:random
ONE_TESTS_high := top_one_high_home:home top_one_high_remote:remote top_one_high_evict:evict \
                  top_one_high_random:random top_one_home_throughput:home_throughput \
                  top_one_req_throughput:req_throughput

# Every test of one set runs the same build
define ONE_SET
$(foreach entry,$(ONE_TESTS_$(1)),$(eval $(firstword $(subst :, ,$(entry)))_CMD = \
  $$(call BNC_SHARED_VBUILD,one_$(1)) $$(ONE_TB) $$(ONE_PARAMS_$(1)) && \
  $$(call BNC_SHARED_VRUN,one_$(1)) +case=$(lastword $(subst :, ,$(entry)))))
TESTS += $(foreach entry,$(ONE_TESTS_$(1)),$(firstword $(subst :, ,$(entry))))
endef

$(foreach set,low mid high,$(eval $(call ONE_SET,$(set))))
