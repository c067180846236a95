// Barrage-NC sources in compile order, one file a line, paths from the
// repository root. Add each unit's files under its own label, leaf modules
// first.

// Package
rtl/pkg/bnc_pkg.sv

// Interfaces
rtl/if/bnc_amap_if.sv
rtl/if/bnc_cat_if.sv
rtl/if/bnc_cfg_if.sv
rtl/if/bnc_dir_if.sv
rtl/if/bnc_exd_ctl_if.sv
rtl/if/bnc_err_if.sv
rtl/if/bnc_lb_ctl_if.sv
rtl/if/bnc_lb_rd_if.sv
rtl/if/bnc_lb_wr_if.sv
rtl/if/bnc_pkt_if.sv
rtl/if/bnc_read_done_if.sv
rtl/if/bnc_regbus_if.sv
rtl/if/bnc_rrt_look_if.sv
rtl/if/bnc_rrt_probe_if.sv
rtl/if/bnc_scmp_if.sv
rtl/if/bnc_sl_txn_if.sv
rtl/if/bnc_sreq_if.sv
rtl/if/bnc_uc_sock_if.sv
rtl/if/bnc_wb_token_if.sv

// Common cells
rtl/common/bnc_ffs.sv
rtl/common/bnc_rr_arb.sv
rtl/common/bnc_fifo.sv
rtl/common/bnc_sp_ram.sv
rtl/common/bnc_secded_enc.sv
rtl/common/bnc_secded_dec.sv
rtl/common/bnc_crc32c.sv
rtl/common/bnc_reset_stage.sv

// Units
rtl/amap/bnc_amap_lookup.sv
rtl/amap/bnc_amap.sv
rtl/csr/bnc_csr_errlog.sv
rtl/csr/bnc_csr.sv
rtl/lbp/bnc_lbp_reserve.sv
rtl/lbp/bnc_lbp_alloc.sv
rtl/lbp/bnc_lbp_data.sv
rtl/lbp/bnc_lbp.sv
rtl/fpl/bnc_fpl_pool_if.sv
rtl/fpl/bnc_fpl_status_if.sv
rtl/fpl/bnc_fpl_beat_if.sv
rtl/fpl/bnc_fpl_tx.sv
rtl/fpl/bnc_fpl_rx_stage.sv
rtl/fpl/bnc_fpl_rx.sv
rtl/fpl/bnc_fpl_pool.sv
rtl/fpl/bnc_fpl_status.sv
rtl/fpl/bnc_fpl.sv
rtl/sla/bnc_sla_pkg.sv
rtl/sla/bnc_sla_mq.sv
rtl/sla/bnc_sla_cat.sv
rtl/sla/bnc_sla_stock.sv
rtl/sla/bnc_sla_token.sv
rtl/sla/bnc_sla_rx_data.sv
rtl/sla/bnc_sla_rx.sv
rtl/sla/bnc_sla_req.sv
rtl/sla/bnc_sla_cmp_in.sv
rtl/sla/bnc_sla_pack.sv
rtl/sla/bnc_sla_beat_if.sv
rtl/sla/bnc_sla_stream.sv
rtl/sla/bnc_sla_beat.sv
rtl/sla/bnc_sla_tx.sv
rtl/sla/bnc_sla.sv

// Directory bank pipeline
rtl/dir/bnc_dir_slots.sv
rtl/dir/bnc_dir_row_if.sv
rtl/dir/bnc_dir_update.sv
rtl/dir/bnc_dir_bank.sv
rtl/dir/bnc_dir.sv
rtl/rld/bnc_rld_order.sv
rtl/rld/bnc_rld.sv
rtl/exd/bnc_exd_sharers.sv
rtl/exd/bnc_exd_apply.sv
rtl/exd/bnc_exd.sv

// Home tracker
rtl/ht/bnc_ht_pkg.sv
rtl/ht/bnc_ht_pick.sv
rtl/ht/bnc_ht_pick_launch.sv
rtl/ht/bnc_ht_cam.sv
rtl/ht/bnc_ht_decide.sv
rtl/ht/bnc_ht_entry_if.sv
rtl/ht/bnc_ht_event_if.sv
rtl/ht/bnc_ht_send.sv
rtl/ht/bnc_ht_check.sv
rtl/ht/bnc_ht_free.sv
rtl/ht/bnc_ht_intake.sv
rtl/ht/bnc_ht_work.sv
rtl/ht/bnc_ht_table.sv
rtl/ht/bnc_ht_fields.sv
rtl/ht/bnc_ht_pending.sv
rtl/ht/bnc_ht_want.sv
rtl/ht/bnc_ht.sv

// Remote request tracker and snoop engine
rtl/rrt/bnc_rrt_pkg.sv
rtl/rrt/bnc_rrt_view_if.sv
rtl/rrt/bnc_rrt_event_if.sv
rtl/rrt/bnc_rrt_cam.sv
rtl/rrt/bnc_rrt_entry.sv
rtl/rrt/bnc_rrt_side.sv
rtl/rrt/bnc_rrt_cmp.sv
rtl/rrt/bnc_rrt_look.sv
rtl/rrt/bnc_rrt_dirq.sv
rtl/rrt/bnc_rrt_res.sv
rtl/rrt/bnc_rrt_send.sv
rtl/rrt/bnc_rrt_table.sv
rtl/rrt/bnc_rrt.sv
rtl/ise/bnc_ise_pkg.sv
rtl/ise/bnc_ise_entry_if.sv
rtl/ise/bnc_ise_arb.sv
rtl/ise/bnc_ise.sv

// Uncached and message path
rtl/ucm/bnc_ucm_pkg.sv
rtl/ucm/bnc_ucm_src.sv
rtl/ucm/bnc_ucm_tgt.sv
rtl/ucm/bnc_ucm.sv

// Top
rtl/top/bnc_top.sv
