# Directory tests

DIR_TB_DIR := dv/unit/dir
DIR_TB_PKG := dv/unit/common/bnc_common_tb_pkg.sv

DIR_BANK_TB = $(BNC_VBUILD) $(DIR_TB_DIR)/tb_dir.vlt --top-module tb_dir $(DIR_TB_PKG) $(DIR_TB_DIR)/tb_dir.sv

TESTS += dir_rld_512x1 dir_rld_512x4 dir_rld_8192x4 dir_exd_512x1 dir_exd_512x4 dir_exd_8192x4 dir_exd_sharers

dir_rld_512x1_CMD = $(DIR_BANK_TB) -GSETS=512 -GBANKS=1 && $(BNC_VRUN)
dir_rld_512x4_CMD = $(DIR_BANK_TB) -GSETS=512 -GBANKS=4 && $(BNC_VRUN)
dir_rld_8192x4_CMD = $(DIR_BANK_TB) -GSETS=8192 -GBANKS=4 && $(BNC_VRUN)
dir_exd_512x1_CMD = $(DIR_BANK_TB) -DDIR_EXD -GSETS=512 -GBANKS=1 && $(BNC_VRUN)
dir_exd_512x4_CMD = $(DIR_BANK_TB) -DDIR_EXD -GSETS=512 -GBANKS=4 && $(BNC_VRUN)
dir_exd_8192x4_CMD = $(DIR_BANK_TB) -DDIR_EXD -GSETS=8192 -GBANKS=4 && $(BNC_VRUN)
dir_exd_sharers_CMD = $(BNC_VBUILD) --top-module tb_exd_sharers $(DIR_TB_PKG) \
                      $(DIR_TB_DIR)/tb_exd_sharers.sv && $(BNC_VRUN)

MUTANT_TEST_dir := dir_rld_512x4
MUTANT_TEST_rld := dir_rld_512x4
MUTANT_TEST_exd := dir_exd_512x4
