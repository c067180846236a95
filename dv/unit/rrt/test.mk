# Remote request tracker tests

RRT_TB := dv/unit/rrt/tb_rrt.vlt -Idv/unit/rrt --top-module tb_rrt dv/unit/rrt/tb_rrt.sv

TESTS += rrt_directed rrt_random rrt_random_128 rrt_wb_bound rrt_evict_bound rrt_evict_recall \
         rrt_check_bound rrt_wb_cmp_first rrt_wb_cmp_behind_data

rrt_directed_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_random_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_wb_bound_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_evict_bound_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_evict_recall_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_check_bound_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_wb_cmp_first_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_wb_cmp_behind_data_CMD = $(BNC_VBUILD) $(RRT_TB) && $(BNC_VRUN)
rrt_random_128_CMD = $(BNC_VBUILD) -GRRT_ENTRIES=128 $(RRT_TB) && $(BNC_VRUN)

MUTANT_TEST_rrt := rrt_directed

# Incoming snoop engine
TESTS += ise_directed ise_dir_order_cost ise_park_order

ise_directed_CMD = $(BNC_VBUILD) dv/unit/rrt/tb_rrt.vlt --top-module tb_ise dv/unit/rrt/tb_ise.sv && $(BNC_VRUN)
ise_dir_order_cost_CMD = $(BNC_VBUILD) dv/unit/rrt/tb_rrt.vlt --top-module tb_ise dv/unit/rrt/tb_ise.sv && $(BNC_VRUN)
ise_park_order_CMD = $(BNC_VBUILD) dv/unit/rrt/tb_rrt.vlt --top-module tb_ise dv/unit/rrt/tb_ise.sv && $(BNC_VRUN)

MUTANT_TEST_ise := ise_directed
