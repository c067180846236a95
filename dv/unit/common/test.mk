# Common cell tests

COMMON_DIR := dv/unit/common
COMMON_PKG := $(COMMON_DIR)/bnc_common_tb_pkg.sv

TESTS += common_ffs common_rr_arb common_fifo common_secded common_crc32c common_sp_ram common_sp_ram_macros

common_ffs_CMD = $(BNC_VBUILD) --top-module tb_bnc_ffs $(COMMON_PKG) $(COMMON_DIR)/bnc_ffs_tester.sv \
                 $(COMMON_DIR)/tb_bnc_ffs.sv && $(BNC_VRUN)
common_rr_arb_CMD = $(BNC_VBUILD) --top-module tb_bnc_rr_arb $(COMMON_PKG) $(COMMON_DIR)/bnc_rr_arb_tester.sv \
                    $(COMMON_DIR)/tb_bnc_rr_arb.sv && $(BNC_VRUN)
common_fifo_CMD = $(BNC_VBUILD) --top-module tb_bnc_fifo $(COMMON_PKG) $(COMMON_DIR)/bnc_fifo_tester.sv \
                  $(COMMON_DIR)/tb_bnc_fifo.sv && $(BNC_VRUN)
common_secded_CMD = $(BNC_VBUILD) --top-module tb_bnc_secded $(COMMON_PKG) $(COMMON_DIR)/bnc_secded_tester.sv \
                    $(COMMON_DIR)/tb_bnc_secded.sv && $(BNC_VRUN)
common_crc32c_CMD = $(BNC_VBUILD) --top-module tb_bnc_crc32c $(COMMON_PKG) $(COMMON_DIR)/bnc_crc32c_tester.sv \
                    $(COMMON_DIR)/tb_bnc_crc32c.sv && $(BNC_VRUN)
common_sp_ram_CMD = $(BNC_VBUILD) --top-module tb_bnc_sp_ram $(COMMON_PKG) $(COMMON_DIR)/bnc_sp_ram_tester.sv \
                    $(COMMON_DIR)/tb_bnc_sp_ram.sv && $(BNC_VRUN)

# Run the RAM test again on the macro tiles
common_sp_ram_macros_CMD = $(BNC_VBUILD) -DSYNTHESIS -f $(MACROS_F) --top-module tb_bnc_sp_ram $(COMMON_PKG) \
                           $(COMMON_DIR)/bnc_sp_ram_tester.sv $(COMMON_DIR)/tb_bnc_sp_ram.sv && $(BNC_VRUN)
