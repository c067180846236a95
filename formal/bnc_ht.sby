[tasks]
chain
cover

[options]
chain: mode bmc
chain: depth 8
cover: mode cover
cover: depth 10
cover: vcd off

[engines]
smtbmc yices

[script]
read_slang -DFORMAL bnc_pkg.sv bnc_amap_if.sv bnc_cat_if.sv bnc_cfg_if.sv bnc_dir_if.sv bnc_exd_ctl_if.sv bnc_err_if.sv bnc_lb_ctl_if.sv bnc_lb_rd_if.sv bnc_lb_wr_if.sv bnc_pkt_if.sv bnc_read_done_if.sv bnc_regbus_if.sv bnc_rrt_look_if.sv bnc_rrt_probe_if.sv bnc_scmp_if.sv bnc_sl_txn_if.sv bnc_sreq_if.sv bnc_uc_sock_if.sv bnc_ffs.sv bnc_rr_arb.sv bnc_fifo.sv bnc_lbp_reserve.sv bnc_exd_sharers.sv bnc_ht_pkg.sv bnc_ht_pick.sv bnc_ht_pick_launch.sv bnc_ht_cam.sv bnc_ht_decide.sv bnc_ht_entry_if.sv bnc_ht_event_if.sv bnc_ht_send.sv bnc_ht_check.sv bnc_ht_free.sv bnc_ht_intake.sv bnc_ht_work.sv bnc_ht_table.sv bnc_ht_fields.sv bnc_ht_pending.sv bnc_ht_want.sv bnc_ht.sv bnc_ht_formal.sv --top bnc_ht_formal
prep -top bnc_ht_formal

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
../rtl/common/bnc_ffs.sv
../rtl/common/bnc_rr_arb.sv
../rtl/common/bnc_fifo.sv
../rtl/lbp/bnc_lbp_reserve.sv
../rtl/exd/bnc_exd_sharers.sv
../rtl/ht/bnc_ht_pkg.sv
../rtl/ht/bnc_ht_pick.sv
../rtl/ht/bnc_ht_pick_launch.sv
../rtl/ht/bnc_ht_cam.sv
../rtl/ht/bnc_ht_decide.sv
../rtl/ht/bnc_ht_entry_if.sv
../rtl/ht/bnc_ht_event_if.sv
../rtl/ht/bnc_ht_send.sv
../rtl/ht/bnc_ht_check.sv
../rtl/ht/bnc_ht_free.sv
../rtl/ht/bnc_ht_intake.sv
../rtl/ht/bnc_ht_work.sv
../rtl/ht/bnc_ht_table.sv
../rtl/ht/bnc_ht_fields.sv
../rtl/ht/bnc_ht_pending.sv
../rtl/ht/bnc_ht_want.sv
../rtl/ht/bnc_ht.sv
bnc_ht_formal.sv
