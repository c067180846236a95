# Socket link agent tests

SLA_DIR := dv/unit/sla

# sla_directed runs every directed case in one simulation to save builds
SLA_TESTS := sla_directed sla_backpressure sla_reset sla_random_1 sla_random_2 sla_credit_hold \
             sla_rsp_one_credit sla_cmp_behind_data sla_posted_behind_write \
             sla_evict_behind_writeback sla_cmp_data_room

TESTS += $(SLA_TESTS)

SLA_CMD = $(BNC_VBUILD) $(SLA_DIR)/tb_sla.vlt +incdir+$(SLA_DIR) \
          --top-module tb_sla $(SLA_DIR)/tb_sla.sv && $(BNC_VRUN)

$(foreach test,$(SLA_TESTS),$(eval $(test)_CMD = $$(SLA_CMD)))

MUTANT_TEST_sla := sla_random_1
