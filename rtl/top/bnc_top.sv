// Barrage-NC node controller top

module bnc_top
  import bnc_pkg::*;
#(
    parameter int unsigned NUM_NODES = 32,
    parameter int unsigned RRT_ENTRIES = 128,
    parameter int unsigned EXD_SETS = 8192,
    parameter int unsigned RLD_SETS = 8192,
    parameter int unsigned DIR_BANKS = 4,
    parameter int unsigned LB_ENTRIES = 256,
    parameter int unsigned EVICT_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // Socket link, socket to controller
    input logic sl_rx_valid,
    input logic [SL_FLIT_W-1:0] sl_rx_flit,

    // Socket link, controller to socket
    output logic sl_tx_valid,
    output logic [SL_FLIT_W-1:0] sl_tx_flit,

    // Fabric port 0
    input logic fab0_rx_valid,
    input logic [FAB_FLIT_W-1:0] fab0_rx_flit,
    output logic fab0_tx_valid,
    output logic [FAB_FLIT_W-1:0] fab0_tx_flit,

    // Fabric port 1
    input logic fab1_rx_valid,
    input logic [FAB_FLIT_W-1:0] fab1_rx_flit,
    output logic fab1_tx_valid,
    output logic [FAB_FLIT_W-1:0] fab1_tx_flit,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq_err
);

  localparam int unsigned EXD_STATE_W = $bits(exd_state_t);

  // Reset copies of the units that gate a ready or a RAM enable with their
  // reset. They take the reset one cycle late from a flop, so that no path
  // into another unit starts at rst_n. The link agent, the packet layer, the
  // registers and the address map use the reset only on flops and stay on
  // rst_n, so the chip ports can transfer from the first cycle after rst_n
  // rises. rst_n must stay low for at least two cycles, so that both groups
  // are in reset together before either leaves it.
  localparam int unsigned ResetLbp = 0;
  localparam int unsigned ResetRld = 1;
  localparam int unsigned ResetExd = 2;
  localparam int unsigned ResetHt = 3;
  localparam int unsigned ResetRrt = 4;
  localparam int unsigned ResetIse = 5;
  localparam int unsigned ResetUcm = 6;
  localparam int unsigned ResetLbpPorts = 7;
  localparam int unsigned ResetRldPorts = 8;
  localparam int unsigned ResetCopies = 9;

  logic [ResetCopies-1:0] unit_rst_n;

  bnc_reset_stage #(
      .COPIES(ResetCopies)
  ) u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .rst_n_q(unit_rst_n)
  );

  // Unit connections
  bnc_cfg_if cfg ();
  bnc_regbus_if amap_regs ();
  bnc_amap_if amap_sock ();
  bnc_amap_if amap_fab ();
  bnc_amap_if amap_uc ();

  bnc_sreq_if sla_rrt_req ();
  bnc_wb_token_if sla_rrt_token ();
  bnc_rrt_look_if sla_rrt_look ();
  bnc_sreq_if sla_ucm_req ();
  bnc_scmp_if rrt_cmp ();
  bnc_scmp_if ucm_cmp ();
  bnc_sl_txn_if ht_sock ();
  bnc_sl_txn_if ise_sock ();
  bnc_uc_sock_if uc_sock ();
  bnc_sl_txn_if sock_snp ();
  // Early notice of a socket snoop, for the home tracker
  logic sock_snp_arriving;
  bnc_sl_txn_if rrt_recall ();
  bnc_cat_if cat ();
  bnc_rrt_probe_if rrt_probe ();

  bnc_dir_if #(.STATE_W(RLD_STATE_W)) rld_rrt ();
  bnc_dir_if #(.STATE_W(RLD_STATE_W)) rld_ise ();
  bnc_dir_if #(.STATE_W(EXD_STATE_W)) exd_ht ();
  bnc_exd_ctl_if exd_ctl ();

  bnc_pkt_if rrt_fab_req ();
  bnc_pkt_if ht_fab_fwd ();
  bnc_pkt_if ht_fab_rsp ();
  bnc_pkt_if ise_fab_rsp ();
  bnc_pkt_if ucm_fab_req ();
  bnc_pkt_if ucm_fab_rsp ();
  bnc_pkt_if fab_ht_req ();
  bnc_pkt_if fab_ht_rsp ();
  bnc_pkt_if fab_ise_fwd ();
  bnc_pkt_if fab_rrt_rsp ();
  bnc_pkt_if fab_ucm_req ();
  bnc_pkt_if fab_ucm_rsp ();

  bnc_lb_ctl_if lb_sla ();
  bnc_lb_ctl_if lb_rrt ();
  bnc_lb_ctl_if lb_ht ();
  bnc_lb_ctl_if lb_ise ();
  bnc_read_done_if ise_read ();
  bnc_lb_ctl_if lb_ucm ();
  bnc_lb_ctl_if lb_fpl ();
  bnc_lb_wr_if lbw_sla ();
  bnc_lb_wr_if lbw_fab0 ();
  bnc_lb_wr_if lbw_fab1 ();
  bnc_lb_rd_if lbr_sla ();
  bnc_lb_rd_if lbr_fab0 ();
  bnc_lb_rd_if lbr_fab1 ();

  bnc_err_if err_sla ();
  bnc_err_if err_rrt ();
  bnc_err_if err_rld ();
  bnc_err_if err_exd ();
  bnc_err_if err_ht ();
  bnc_err_if err_ise ();
  bnc_err_if err_fpl ();
  bnc_err_if err_ucm ();

  // Configuration and status
  bnc_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cfg(cfg),
      .amap_regs(amap_regs),
      .err_sla(err_sla),
      .err_rrt(err_rrt),
      .err_rld(err_rld),
      .err_exd(err_exd),
      .err_ht(err_ht),
      .err_ise(err_ise),
      .err_fpl(err_fpl),
      .err_ucm(err_ucm),
      .irq_err(irq_err)
  );

  // Address map
  bnc_amap u_amap (
      .clk(clk),
      .rst_n(rst_n),
      .regs(amap_regs),
      .sock(amap_sock),
      .fab(amap_fab),
      .uc(amap_uc),
      .cfg(cfg)
  );

  // Line buffer pool
  bnc_lbp #(
      .LB_ENTRIES(LB_ENTRIES)
  ) u_lbp (
      .clk(clk),
      .rst_n(unit_rst_n[ResetLbp]),
      .port_rst_n(unit_rst_n[ResetLbpPorts]),
      .sla(lb_sla),
      .rrt(lb_rrt),
      .ht(lb_ht),
      .ise(lb_ise),
      .ucm(lb_ucm),
      .fpl(lb_fpl),
      .wr_sla(lbw_sla),
      .wr_fab0(lbw_fab0),
      .wr_fab1(lbw_fab1),
      .rd_sla(lbr_sla),
      .rd_fab0(lbr_fab0),
      .rd_fab1(lbr_fab1)
  );

  // Socket link agent
  bnc_sla #(
      .NUM_NODES(NUM_NODES)
  ) u_sla (
      .clk(clk),
      .rst_n(rst_n),
      .sl_rx_valid(sl_rx_valid),
      .sl_rx_flit(sl_rx_flit),
      .sl_tx_valid(sl_tx_valid),
      .sl_tx_flit(sl_tx_flit),
      .cfg(cfg),
      .amap(amap_sock),
      .rrt_req(sla_rrt_req),
      .rrt_token(sla_rrt_token),
      .rrt_look(sla_rrt_look),
      .ucm_req(sla_ucm_req),
      .rrt_cmp(rrt_cmp),
      .ucm_cmp(ucm_cmp),
      .ht_sock(ht_sock),
      .ise_sock(ise_sock),
      .uc_sock(uc_sock),
      .sock_snp(sock_snp),
      .sock_snp_arriving(sock_snp_arriving),
      .cat(cat),
      .lb(lb_sla),
      .lb_wr(lbw_sla),
      .lb_rd(lbr_sla),
      .err(err_sla)
  );

  // Remote-line directory
  bnc_rld #(
      .RLD_SETS(RLD_SETS),
      .DIR_BANKS(DIR_BANKS)
  ) u_rld (
      .clk(clk),
      .rst_n(unit_rst_n[ResetRld]),
      .port_rst_n(unit_rst_n[ResetRldPorts]),
      .cfg(cfg),
      .rrt(rld_rrt),
      .ise(rld_ise),
      .err(err_rld)
  );

  // Export directory
  bnc_exd #(
      .EXD_SETS(EXD_SETS),
      .DIR_BANKS(DIR_BANKS),
      .NUM_NODES(NUM_NODES)
  ) u_exd (
      .clk(clk),
      .rst_n(unit_rst_n[ResetExd]),
      .cfg(cfg),
      .ht(exd_ht),
      .ht_ctl(exd_ctl),
      .err(err_exd)
  );

  // Home tracker
  bnc_ht #(
      .NUM_NODES(NUM_NODES),
      .EVICT_ENTRIES(EVICT_ENTRIES),
      .LB_ENTRIES(LB_ENTRIES)
  ) u_ht (
      .clk(clk),
      .rst_n(unit_rst_n[ResetHt]),
      .cfg(cfg),
      .fab_req(fab_ht_req),
      .fab_rsp(fab_ht_rsp),
      .fab_fwd_out(ht_fab_fwd),
      .fab_rsp_out(ht_fab_rsp),
      .exd(exd_ht),
      .exd_ctl(exd_ctl),
      .amap(amap_fab),
      .sock(ht_sock),
      .sock_snp(sock_snp),
      .sock_snp_arriving(sock_snp_arriving),
      .lb(lb_ht),
      .err(err_ht)
  );

  // Remote request tracker
  bnc_rrt #(
      .RRT_ENTRIES(RRT_ENTRIES)
  ) u_rrt (
      .clk(clk),
      .rst_n(unit_rst_n[ResetRrt]),
      .cfg(cfg),
      .req(sla_rrt_req),
      .wb_token(sla_rrt_token),
      .look(sla_rrt_look),
      .cmp(rrt_cmp),
      .fab_req(rrt_fab_req),
      .fab_rsp(fab_rrt_rsp),
      .rld(rld_rrt),
      .probe(rrt_probe),
      .recall(rrt_recall),
      .lb(lb_rrt),
      .err(err_rrt)
  );

  // Incoming snoop engine
  bnc_ise u_ise (
      .clk(clk),
      .rst_n(unit_rst_n[ResetIse]),
      .cfg(cfg),
      .fab_fwd(fab_ise_fwd),
      .fab_rsp_out(ise_fab_rsp),
      .rld(rld_ise),
      .probe(rrt_probe),
      .recall(rrt_recall),
      .sock(ise_sock),
      .cat(cat),
      .lb(lb_ise),
      .sent(ise_read),
      .err(err_ise)
  );

  // Fabric packet layer
  bnc_fpl #(
      .NUM_NODES(NUM_NODES),
      .SPARES   (lb_fpl_spares(LB_ENTRIES))
  ) u_fpl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fab0_rx_valid(fab0_rx_valid),
      .fab0_rx_flit(fab0_rx_flit),
      .fab0_tx_valid(fab0_tx_valid),
      .fab0_tx_flit(fab0_tx_flit),
      .fab1_rx_valid(fab1_rx_valid),
      .fab1_rx_flit(fab1_rx_flit),
      .fab1_tx_valid(fab1_tx_valid),
      .fab1_tx_flit(fab1_tx_flit),
      .rrt_req(rrt_fab_req),
      .ht_fwd(ht_fab_fwd),
      .ht_rsp(ht_fab_rsp),
      .ise_rsp(ise_fab_rsp),
      .ucm_req(ucm_fab_req),
      .ucm_rsp(ucm_fab_rsp),
      .ht_req_in(fab_ht_req),
      .ht_rsp_in(fab_ht_rsp),
      .ise_fwd_in(fab_ise_fwd),
      .rrt_rsp_in(fab_rrt_rsp),
      .ucm_req_in(fab_ucm_req),
      .ucm_rsp_in(fab_ucm_rsp),
      .lb(lb_fpl),
      .lb_wr0(lbw_fab0),
      .lb_wr1(lbw_fab1),
      .lb_rd0(lbr_fab0),
      .lb_rd1(lbr_fab1),
      .ise_read(ise_read),
      .err(err_fpl)
  );

  // Uncached and message path
  bnc_ucm u_ucm (
      .clk(clk),
      .rst_n(unit_rst_n[ResetUcm]),
      .cfg(cfg),
      .req(sla_ucm_req),
      .cmp(ucm_cmp),
      .fab_req(ucm_fab_req),
      .fab_rsp_in(fab_ucm_rsp),
      .fab_req_in(fab_ucm_req),
      .fab_rsp(ucm_fab_rsp),
      .amap(amap_uc),
      .sock(uc_sock),
      .lb(lb_ucm),
      .err(err_ucm)
  );

endmodule
