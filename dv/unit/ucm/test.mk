# Uncached path tests

UCM_TESTS := ucm_directed ucm_random_1 ucm_random_2 ucm_reset ucm_posted_behind_data

TESTS += $(UCM_TESTS)

UCM_CMD = $(call BNC_SHARED_VBUILD,ucm) --top-module tb_ucm dv/unit/ucm/tb_ucm.sv \
          && $(call BNC_SHARED_VRUN,ucm)

$(foreach test,$(UCM_TESTS),$(eval $(test)_CMD = $$(UCM_CMD)))

MUTANT_TEST_ucm := ucm_random_1
