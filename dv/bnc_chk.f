// Checkers with their bind statements
dv/chk/bnc_ffs_chk.sv
dv/chk/bnc_rr_arb_chk.sv
dv/chk/bnc_fifo_chk.sv
dv/chk/bnc_sp_ram_chk.sv
dv/chk/bnc_secded_dec_chk.sv
dv/chk/bnc_amap_lookup_chk.sv
dv/chk/bnc_csr_chk.sv
dv/chk/bnc_lbp_alloc_chk.sv
dv/chk/bnc_lbp_grant_chk.sv
dv/chk/bnc_lbp_data_chk.sv
dv/chk/bnc_lbp_reserve_chk.sv
dv/chk/bnc_fpl_chk.sv
dv/chk/bnc_sla_chk.sv
dv/chk/bnc_sla_token_chk.sv
dv/chk/bnc_dir_chk.sv
dv/chk/bnc_dir_update_chk.sv
dv/chk/bnc_dir_port_chk.sv
dv/chk/bnc_rld_chk.sv
dv/chk/bnc_rld_incl_chk.sv
dv/chk/bnc_exd_chk.sv
dv/chk/bnc_ht_chk.sv
dv/chk/bnc_ht_table_chk.sv
dv/chk/bnc_rrt_chk.sv
dv/chk/bnc_rrt_stat_chk.sv
dv/chk/bnc_ise_chk.sv
dv/chk/bnc_ucm_chk.sv

// Cover points of units whose checkers hold none
dv/chk/bnc_dir_cover_chk.sv
dv/chk/bnc_fpl_cover_chk.sv
dv/chk/bnc_sla_cover_chk.sv
dv/chk/bnc_ucm_cover_chk.sv
