# Packet layer tests

FPL_DIR := dv/unit/fpl

FPL_TB  := $(FPL_DIR)/tb_fpl.vlt $(FPL_DIR)/fpl_tb_pkg.sv $(FPL_DIR)/fpl_tb_link.sv \
           $(FPL_DIR)/fpl_tb_monitor.sv $(FPL_DIR)/tb_fpl.sv

TESTS += fpl_link fpl_replay fpl_replay_full fpl_replay_full_nak fpl_reset fpl_pool_stall fpl_error_count fpl_alloc_refill
TESTS += fpl_replay_period fpl_timeout_lowered fpl_nak_empty fpl_limit_lowered

fpl_link_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
fpl_replay_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
# Open RSP credits need held buffers, so the receiver holds more than a
# shipped pool gives to let forwards and responses cover the replay window
fpl_replay_full_CMD = $(BNC_VBUILD) --top-module tb_fpl -GSPARES=16 $(FPL_TB) && $(BNC_VRUN)
fpl_replay_full_nak_CMD = $(BNC_VBUILD) --top-module tb_fpl -GSPARES=16 $(FPL_TB) && $(BNC_VRUN)
fpl_reset_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
fpl_pool_stall_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
fpl_error_count_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
fpl_replay_period_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
fpl_timeout_lowered_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
fpl_nak_empty_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
fpl_limit_lowered_CMD = $(BNC_VBUILD) --top-module tb_fpl $(FPL_TB) && $(BNC_VRUN)
# The smallest pool holds the fewest buffers at each port
fpl_alloc_refill_CMD = $(BNC_VBUILD) --top-module tb_fpl -GPOOL_ENTRIES=64 $(FPL_TB) && $(BNC_VRUN)

MUTANT_TEST_fpl := fpl_replay
