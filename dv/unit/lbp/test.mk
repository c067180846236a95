# Line buffer pool tests

TESTS += lbp_traffic

lbp_traffic_CMD = $(BNC_VBUILD) --top-module tb_lbp dv/unit/lbp/tb_lbp.sv && $(BNC_VRUN)

MUTANT_TEST_lbp := lbp_traffic
