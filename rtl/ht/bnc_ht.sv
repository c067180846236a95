// Home tracker

module bnc_ht
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter int unsigned NUM_NODES = 32,
    parameter int unsigned EVICT_ENTRIES = 32,
    parameter int unsigned LB_ENTRIES = 256
) (
    input logic                   clk,
    input logic                   rst_n,
          bnc_cfg_if.unit         cfg,
          bnc_pkt_if.dst          fab_req,
          bnc_pkt_if.dst          fab_rsp,
          bnc_pkt_if.src          fab_fwd_out,
          bnc_pkt_if.src          fab_rsp_out,
          bnc_dir_if.client       exd,
          bnc_exd_ctl_if.ht       exd_ctl,
          bnc_amap_if.client      amap,
          bnc_sl_txn_if.initiator sock,
          bnc_sl_txn_if.target    sock_snp,
    input logic                   sock_snp_arriving,
          bnc_lb_ctl_if.client    lb,
          bnc_err_if.source       err
);

  localparam int unsigned Entries = HT_ENTRIES + EVICT_ENTRIES;

  if (NUM_NODES < 4 || NUM_NODES > MAX_NODES) begin : g_nodes_error
    $error("bnc_ht: NUM_NODES %0d is out of range", NUM_NODES);
  end
  if (EVICT_ENTRIES < 8 || EVICT_ENTRIES > EVICT_MAX_ENTRIES) begin : g_evict_error
    $error("bnc_ht: EVICT_ENTRIES %0d is out of range", EVICT_ENTRIES);
  end

  logic up_q;
  logic live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Accept nothing in reset. The reset term is needed because the flops
  // clear only at the next edge.
  assign live = up_q && rst_n;

  bnc_ht_entry_if #(.ENTRIES(Entries)) ent ();
  bnc_ht_event_if #(.ENTRIES(Entries)) ev ();

  // New lines, directory port and answers
  bnc_ht_intake #(
      .ENTRIES      (Entries),
      .EVICT_ENTRIES(EVICT_ENTRIES),
      .LB_ENTRIES   (LB_ENTRIES)
  ) u_intake (
      .clk     (clk),
      .rst_n   (rst_n),
      .live    (live),
      .ent     (ent),
      .ev      (ev),
      .fab_req (fab_req),
      .exd     (exd),
      .exd_ctl (exd_ctl),
      .amap    (amap),
      .sock_snp(sock_snp),
      .err     (err)
  );

  // Decisions and output work
  bnc_ht_work #(
      .ENTRIES(Entries)
  ) u_work (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live),
      .node_id     (cfg.node_id),
      .node_count  (cfg.node_count),
      .ent         (ent),
      .ev          (ev),
      .fab_rsp     (fab_rsp),
      .fab_fwd_out (fab_fwd_out),
      .fab_rsp_out (fab_rsp_out),
      .sock        (sock),
      .sock_snp    (sock_snp),
      .snp_arriving(sock_snp_arriving),
      .lb          (lb)
  );

  // Entry chain and phase
  bnc_ht_table #(
      .ENTRIES(Entries)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .ent  (ent),
      .ev   (ev)
  );

  // Pick requests
  bnc_ht_want #(
      .ENTRIES(Entries)
  ) u_want (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_kept(ev.write_kept),
      .new_valid (ev.cam_take),
      .new_index (ev.cam_index),
      .new_read  (ev.cam_read),
      .ent       (ent)
  );

  // Entry request and line fields
  bnc_ht_fields #(
      .ENTRIES(Entries)
  ) u_fields (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(cfg.node_id),
      .ent    (ent),
      .ev     (ev)
  );

  // Entry work fields
  bnc_ht_pending #(
      .ENTRIES(Entries)
  ) u_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .ent  (ent),
      .ev   (ev)
  );

  // Configuration read only in part
  // verilator lint_off UNUSEDSIGNAL
  logic unused_cfg;
  assign unused_cfg = ^{cfg.enable, cfg.route, cfg.replay_timeout, cfg.replay_limit, cfg.running};
  // verilator lint_on UNUSEDSIGNAL

endmodule
