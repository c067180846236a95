# Socket link agent tests

SLA_DIR := dv/unit/sla

# sla_directed runs every directed case in one simulation to save builds
SLA_TESTS := sla_directed sla_backpressure sla_reset sla_random_1 sla_random_2

TESTS += $(SLA_TESTS)

SLA_CMD = $(BNC_VBUILD) $(SLA_DIR)/tb_sla.vlt +incdir+$(SLA_DIR) \
          --top-module tb_sla $(SLA_DIR)/tb_sla.sv && $(BNC_VRUN)

$(foreach test,$(SLA_TESTS),$(eval $(test)_CMD = $$(SLA_CMD)))

# The tests without the uncached unit share one build
SLA_NO_UCM_TESTS := sla_no_ucm sla_no_ucm_random

TESTS += $(SLA_NO_UCM_TESTS)

SLA_NO_UCM_CMD = $(call BNC_SHARED_VBUILD,sla_no_ucm) $(SLA_DIR)/tb_sla.vlt +incdir+$(SLA_DIR) \
                 --top-module tb_sla -GUcmPresent=0 $(SLA_DIR)/tb_sla.sv \
                 && $(call BNC_SHARED_VRUN,sla_no_ucm)

$(foreach test,$(SLA_NO_UCM_TESTS),$(eval $(test)_CMD = $$(SLA_NO_UCM_CMD)))

MUTANT_TEST_sla := sla_random_1
