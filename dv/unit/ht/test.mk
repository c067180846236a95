# Home tracker tests

HT_TB_DIR := dv/unit/ht
HT_TB_PKG := dv/unit/common/bnc_common_tb_pkg.sv

HT_TB = $(call BNC_SHARED_VBUILD,ht) $(HT_TB_DIR)/tb_ht.vlt --top-module tb_ht $(HT_TB_PKG) $(HT_TB_DIR)/tb_ht.sv

TESTS += ht_directed ht_random_1 ht_random_2 ht_random_3 ht_reset ht_random_snoop_1 ht_random_snoop_2 \
         ht_random_snoop_3 ht_evict_upgrade ht_snoop_relink \
         ht_snoop_arriving ht_snoop_before_read ht_one_pass ht_snoop_meets_request ht_snoop_stream \
         ht_one_req_credit ht_victim_hold

ht_directed_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_random_1_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_random_2_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_random_3_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_reset_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_random_snoop_1_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_random_snoop_2_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_random_snoop_3_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_evict_upgrade_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)

ht_snoop_relink_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_snoop_arriving_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_snoop_before_read_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_one_pass_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_snoop_meets_request_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_snoop_stream_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_one_req_credit_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)
ht_victim_hold_CMD = $(HT_TB) && $(call BNC_SHARED_VRUN,ht)

MUTANT_TEST_ht := ht_directed
