# CSR and address map tests

TESTS += csr_amap

csr_amap_CMD = $(BNC_VBUILD) --top-module tb_csr dv/unit/csr/tb_csr.sv && $(BNC_VRUN)

MUTANT_TEST_amap := csr_amap
MUTANT_TEST_csr := csr_amap
