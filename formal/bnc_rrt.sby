[tasks]
own
cover

[options]
own: mode bmc
own: depth 10
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
own: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL bnc_pkg.sv bnc_amap_if.sv bnc_cat_if.sv bnc_cfg_if.sv bnc_dir_if.sv bnc_exd_ctl_if.sv bnc_err_if.sv bnc_lb_ctl_if.sv bnc_lb_rd_if.sv bnc_lb_wr_if.sv bnc_pkt_if.sv bnc_read_done_if.sv bnc_regbus_if.sv bnc_rrt_look_if.sv bnc_rrt_probe_if.sv bnc_scmp_if.sv bnc_sl_txn_if.sv bnc_sreq_if.sv bnc_uc_sock_if.sv bnc_wb_token_if.sv bnc_ffs.sv bnc_rr_arb.sv bnc_fifo.sv bnc_lbp_reserve.sv bnc_rrt_pkg.sv bnc_rrt_view_if.sv bnc_rrt_event_if.sv bnc_rrt_cam.sv bnc_rrt_entry.sv bnc_rrt_side.sv bnc_rrt_cmp.sv bnc_rrt_look.sv bnc_rrt_dirq.sv bnc_rrt_res.sv bnc_rrt_send.sv bnc_rrt_table.sv bnc_rrt.sv bnc_rrt_formal.sv --top bnc_rrt_formal -G RRT_ENTRIES=4
prep -top bnc_rrt_formal

[files]
../rtl/pkg/bnc_pkg.sv
../rtl/if/bnc_amap_if.sv
../rtl/if/bnc_cat_if.sv
../rtl/if/bnc_cfg_if.sv
../rtl/if/bnc_dir_if.sv
../rtl/if/bnc_exd_ctl_if.sv
../rtl/if/bnc_err_if.sv
../rtl/if/bnc_lb_ctl_if.sv
../rtl/if/bnc_lb_rd_if.sv
../rtl/if/bnc_lb_wr_if.sv
../rtl/if/bnc_pkt_if.sv
../rtl/if/bnc_read_done_if.sv
../rtl/if/bnc_regbus_if.sv
../rtl/if/bnc_rrt_look_if.sv
../rtl/if/bnc_rrt_probe_if.sv
../rtl/if/bnc_scmp_if.sv
../rtl/if/bnc_sl_txn_if.sv
../rtl/if/bnc_sreq_if.sv
../rtl/if/bnc_uc_sock_if.sv
../rtl/if/bnc_wb_token_if.sv
../rtl/common/bnc_ffs.sv
../rtl/common/bnc_rr_arb.sv
../rtl/common/bnc_fifo.sv
../rtl/lbp/bnc_lbp_reserve.sv
../rtl/rrt/bnc_rrt_pkg.sv
../rtl/rrt/bnc_rrt_view_if.sv
../rtl/rrt/bnc_rrt_event_if.sv
../rtl/rrt/bnc_rrt_cam.sv
../rtl/rrt/bnc_rrt_entry.sv
../rtl/rrt/bnc_rrt_side.sv
../rtl/rrt/bnc_rrt_cmp.sv
../rtl/rrt/bnc_rrt_look.sv
../rtl/rrt/bnc_rrt_dirq.sv
../rtl/rrt/bnc_rrt_res.sv
../rtl/rrt/bnc_rrt_send.sv
../rtl/rrt/bnc_rrt_table.sv
../rtl/rrt/bnc_rrt.sv
bnc_rrt_formal.sv
