// Fabric packet layer

module bnc_fpl
  import bnc_pkg::*;
#(
    // The route table always holds MAX_NODES entries, so the node count is not needed here
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_NODES = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter int REPLAY_DEPTH = FAB_REPLAY_DEPTH,
    parameter int REQ_DEPTH = FAB_RX_REQ_CREDITS,
    parameter int FWD_DEPTH = FAB_RX_FWD_CREDITS,
    parameter int RSP_DEPTH = FAB_RX_RSP_CREDITS,
    parameter int SPARES = lb_fpl_spares(LB_MAX_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    bnc_cfg_if.fpl cfg,

    input  logic      fab0_rx_valid,
    input  fab_flit_t fab0_rx_flit,
    output logic      fab0_tx_valid,
    output fab_flit_t fab0_tx_flit,
    input  logic      fab1_rx_valid,
    input  fab_flit_t fab1_rx_flit,
    output logic      fab1_tx_valid,
    output fab_flit_t fab1_tx_flit,

    bnc_pkt_if.dst rrt_req,
    bnc_pkt_if.dst ht_fwd,
    bnc_pkt_if.dst ht_rsp,
    bnc_pkt_if.dst ise_rsp,
    bnc_pkt_if.dst ucm_req,
    bnc_pkt_if.dst ucm_rsp,

    bnc_pkt_if.src ht_req_in,
    bnc_pkt_if.src ht_rsp_in,
    bnc_pkt_if.src ise_fwd_in,
    bnc_pkt_if.src rrt_rsp_in,
    bnc_pkt_if.src ucm_req_in,
    bnc_pkt_if.src ucm_rsp_in,

    bnc_lb_ctl_if.client lb,
    bnc_lb_wr_if.writer  lb_wr0,
    bnc_lb_wr_if.writer  lb_wr1,
    bnc_lb_rd_if.reader  lb_rd0,
    bnc_lb_rd_if.reader  lb_rd1,

    bnc_read_done_if.reporter ise_read,

    bnc_err_if.source err
);

  localparam int SOURCES = 6;
  localparam int OUTPUTS = 6;
  localparam int PORTS = FAB_PORTS;

  // Output order: ht_req_in, ucm_req_in, ise_fwd_in, ht_rsp_in, ucm_rsp_in, rrt_rsp_in
  localparam int unsigned OUT_HT_REQ = 0;
  localparam int unsigned OUT_UCM_REQ = 1;
  localparam int unsigned OUT_ISE_FWD = 2;
  localparam int unsigned OUT_HT_RSP = 3;
  localparam int unsigned OUT_UCM_RSP = 4;
  localparam int unsigned OUT_RRT_RSP = 5;
  localparam vnet_e OutputVnet[OUTPUTS] = '{VN_REQ, VN_REQ, VN_FWD, VN_RSP, VN_RSP, VN_RSP};

  // The line address parity picks the port when a node is reached through both
  function automatic logic route_port(input route_e entry, input pa_t addr);
    case (entry)
      ROUTE_PORT1: return 1'b1;
      ROUTE_BOTH:  return ^line_of(addr);
      default:     return 1'b0;
    endcase
  endfunction

  function automatic int unsigned output_of(input vnet_e vnet, input fab_op_e opcode,
                                            input logic to_home);
    if (vnet == VN_REQ) begin
      return (opcode inside {F_RD_SHARED, F_RD_OWN, F_UPGRADE, F_PUTM}) ? OUT_HT_REQ : OUT_UCM_REQ;
    end
    if (vnet == VN_FWD) return OUT_ISE_FWD;
    if (to_home) return OUT_HT_RSP;
    if (opcode inside {F_UC_DATA, F_UC_ACK, F_UC_ERR}) return OUT_UCM_RSP;
    return OUT_RRT_RSP;
  endfunction

  // -------------------------------------------------------------------------
  // Sources and routing
  // -------------------------------------------------------------------------

  logic [SOURCES-1:0] src_valid;
  pkt_t [SOURCES-1:0] src_pkt;
  logic [SOURCES-1:0] src_ready;
  logic [SOURCES-1:0] src_port;
  logic [PORTS-1:0][SOURCES-1:0] src_push;
  logic [PORTS-1:0][SOURCES-1:0] src_room;

  // Source order: rrt_req, ucm_req, ht_fwd, ht_rsp, ise_rsp, ucm_rsp
  assign src_valid = {
    ucm_rsp.valid, ise_rsp.valid, ht_rsp.valid, ht_fwd.valid, ucm_req.valid, rrt_req.valid
  };
  assign src_pkt = {ucm_rsp.pkt, ise_rsp.pkt, ht_rsp.pkt, ht_fwd.pkt, ucm_req.pkt, rrt_req.pkt};
  assign {ucm_rsp.ready, ise_rsp.ready, ht_rsp.ready, ht_fwd.ready, ucm_req.ready, rrt_req.ready} = src_ready;

  bnc_fpl_pool_if #(.SPARES(SPARES)) pool_bus ();
  bnc_fpl_status_if status_bus ();

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      pool_bus.accept_data[s]   = src_valid[s] && src_ready[s] && src_pkt[s].has_data;
      pool_bus.accept_buffer[s] = src_pkt[s].buffer;
    end
  end

  // Accept when both port queues of the source have room
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      src_port[s]  = route_port(cfg.route[src_pkt[s].hdr.dst], src_pkt[s].hdr.addr);
      src_ready[s] = src_room[0][s] && src_room[1][s];
      for (int p = 0; p < PORTS; p++) begin
        src_push[p][s] = src_valid[s] && src_ready[s] && (src_port[s] == 1'(p));
      end
    end
  end

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------

  logic        [PORTS-1:0]                 rx_valid;
  fab_flit_t   [PORTS-1:0]                 rx_flit;
  logic        [PORTS-1:0]                 tx_valid;
  fab_flit_t   [PORTS-1:0]                 tx_flit;
  logic        [PORTS-1:0]                 far_valid;
  seq_t        [PORTS-1:0]                 far_ack;
  logic        [PORTS-1:0]                 far_nak;
  fab_credit_t [PORTS-1:0][ FAB_VNETS-1:0] far_credit;
  seq_t        [PORTS-1:0]                 local_ack;
  logic        [PORTS-1:0]                 local_nak;
  logic        [PORTS-1:0]                 local_nak_taken;
  fab_credit_t [PORTS-1:0][ FAB_VNETS-1:0] local_credit;
  logic        [PORTS-1:0]                 rd_req_valid;
  logic        [PORTS-1:0]                 rd_req_ready;
  lb_id_t      [PORTS-1:0]                 rd_req_id;
  logic        [PORTS-1:0][BEAT_IDX_W-1:0] rd_req_beat;
  logic        [PORTS-1:0]                 rd_rsp_valid;
  logic        [PORTS-1:0]                 rd_rsp_ready;
  beat_t       [PORTS-1:0]                 rd_rsp_data;
  logic        [PORTS-1:0]                 rd_rsp_poison;
  logic        [PORTS-1:0]                 wr_valid;
  logic        [PORTS-1:0]                 wr_ready;
  lb_id_t      [PORTS-1:0]                 wr_id;
  logic        [PORTS-1:0][BEAT_IDX_W-1:0] wr_beat;
  beat_t       [PORTS-1:0]                 wr_data;
  logic        [PORTS-1:0]                 wr_poison;
  logic        [PORTS-1:0][ FAB_VNETS-1:0] head_valid;
  pkt_t        [PORTS-1:0][ FAB_VNETS-1:0] head_pkt;
  logic        [PORTS-1:0][ FAB_VNETS-1:0] head_pop;
  logic        [PORTS-1:0]                 link_failed;
  logic        [PORTS-1:0]                 link_good;

  assign rx_valid = {fab1_rx_valid, fab0_rx_valid};
  assign rx_flit = {fab1_rx_flit, fab0_rx_flit};
  assign fab0_tx_valid = tx_valid[0];
  assign fab0_tx_flit = tx_flit[0];
  assign fab1_tx_valid = tx_valid[1];
  assign fab1_tx_flit = tx_flit[1];

  // Flatten the pool ports
  assign lb_rd0.req_valid = rd_req_valid[0];
  assign lb_rd0.req_id = rd_req_id[0];
  assign lb_rd0.req_beat = rd_req_beat[0];
  assign lb_rd0.rsp_ready = rd_rsp_ready[0];
  assign lb_rd1.req_valid = rd_req_valid[1];
  assign lb_rd1.req_id = rd_req_id[1];
  assign lb_rd1.req_beat = rd_req_beat[1];
  assign lb_rd1.rsp_ready = rd_rsp_ready[1];
  assign rd_req_ready = {lb_rd1.req_ready, lb_rd0.req_ready};
  assign rd_rsp_valid = {lb_rd1.rsp_valid, lb_rd0.rsp_valid};
  assign rd_rsp_data = {lb_rd1.rsp_data, lb_rd0.rsp_data};
  assign rd_rsp_poison = {lb_rd1.rsp_poison, lb_rd0.rsp_poison};

  assign lb_wr0.valid = wr_valid[0];
  assign lb_wr0.id = wr_id[0];
  assign lb_wr0.beat = wr_beat[0];
  assign lb_wr0.data = wr_data[0];
  assign lb_wr0.poison = wr_poison[0];
  assign lb_wr1.valid = wr_valid[1];
  assign lb_wr1.id = wr_id[1];
  assign lb_wr1.beat = wr_beat[1];
  assign lb_wr1.data = wr_data[1];
  assign lb_wr1.poison = wr_poison[1];
  assign wr_ready = {lb_wr1.ready, lb_wr0.ready};

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    bnc_fpl_tx #(
        .REPLAY_DEPTH(REPLAY_DEPTH)
    ) u_tx (
        .clk            (clk),
        .rst_n          (rst_n),
        .running        (cfg.running),
        .src_push       (src_push[p]),
        .src_pkt        (src_pkt),
        .src_room       (src_room[p]),
        .far_valid      (far_valid[p]),
        .far_ack        (far_ack[p]),
        .far_nak        (far_nak[p]),
        .far_credit     (far_credit[p]),
        .local_ack      (local_ack[p]),
        .local_nak      (local_nak[p]),
        .local_nak_taken(local_nak_taken[p]),
        .local_credit   (local_credit[p]),
        .rd_req_valid   (rd_req_valid[p]),
        .rd_req_ready   (rd_req_ready[p]),
        .rd_req_id      (rd_req_id[p]),
        .rd_req_beat    (rd_req_beat[p]),
        .rd_rsp_valid   (rd_rsp_valid[p]),
        .rd_rsp_ready   (rd_rsp_ready[p]),
        .rd_rsp_data    (rd_rsp_data[p]),
        .rd_rsp_poison  (rd_rsp_poison[p]),
        .read_done      (pool_bus.read_done[p]),
        .read_id        (pool_bus.read_id[p]),
        .read_release   (pool_bus.read_release[p]),
        .read_class     (pool_bus.read_class[p]),
        .read_report    (pool_bus.read_report[p]),
        .replay_timeout (cfg.replay_timeout),
        .replay_limit   (cfg.replay_limit),
        .replay_start   (status_bus.replay_start[p]),
        .link_failed    (link_failed[p]),
        .link_fail_pulse(status_bus.link_fail_pulse[p]),
        .tx_valid       (tx_valid[p]),
        .tx_flit        (tx_flit[p])
    );

    bnc_fpl_rx #(
        .REQ_DEPTH(REQ_DEPTH),
        .FWD_DEPTH(FWD_DEPTH),
        .RSP_DEPTH(RSP_DEPTH),
        .SPARES   (SPARES)
    ) u_rx (
        .clk              (clk),
        .rst_n            (rst_n),
        .running          (cfg.running),
        .rx_valid         (rx_valid[p]),
        .rx_flit          (rx_flit[p]),
        .far_valid        (far_valid[p]),
        .far_ack          (far_ack[p]),
        .far_nak          (far_nak[p]),
        .far_credit       (far_credit[p]),
        .local_ack        (local_ack[p]),
        .local_nak        (local_nak[p]),
        .local_nak_taken  (local_nak_taken[p]),
        .local_credit     (local_credit[p]),
        .req_window       (pool_bus.req_window[p]),
        .req_release_want (pool_bus.req_release_want[p]),
        .req_release      (pool_bus.req_release[p]),
        .req_data_head    (pool_bus.req_data_head[p]),
        .req_data_class   (pool_bus.req_data_class[p]),
        .spare_count      (pool_bus.spare_count[p]),
        .spare_id         (pool_bus.spare_id[p]),
        .spare_take       (pool_bus.spare_take[p]),
        .wr_valid         (wr_valid[p]),
        .wr_ready         (wr_ready[p]),
        .wr_id            (wr_id[p]),
        .wr_beat          (wr_beat[p]),
        .wr_data          (wr_data[p]),
        .wr_poison        (wr_poison[p]),
        .head_valid       (head_valid[p]),
        .head_pkt         (head_pkt[p]),
        .head_pop         (head_pop[p]),
        .link_good        (link_good[p]),
        .link_error       (status_bus.link_error[p]),
        .poison_error     (status_bus.poison_error[p]),
        .poison_error_addr(status_bus.poison_error_addr[p])
    );
  end

  // -------------------------------------------------------------------------
  // Dispatch to the consumers
  // -------------------------------------------------------------------------

  logic [OUTPUTS-1:0][PORTS-1:0] candidate;
  logic [OUTPUTS-1:0]            out_port;
  logic [OUTPUTS-1:0]            out_valid;
  pkt_t [OUTPUTS-1:0]            out_pkt;
  logic [OUTPUTS-1:0]            out_ready;
  logic [OUTPUTS-1:0]            hold_q;
  logic [OUTPUTS-1:0]            hold_port_q;
  logic [OUTPUTS-1:0]            priority_q;

  always_comb begin
    for (int o = 0; o < OUTPUTS; o++) begin
      for (int p = 0; p < PORTS; p++) begin
        candidate[o][p] = head_valid[p][OutputVnet[o]] && (output_of(
          OutputVnet[o],
          head_pkt[p][OutputVnet[o]].hdr.opcode,
          head_pkt[p][OutputVnet[o]].hdr.to_home
        ) == o);
      end

      // Keep an offered packet until it is taken
      if (hold_q[o]) begin
        out_port[o] = hold_port_q[o];
      end else if (candidate[o] == 2'b11) begin
        out_port[o] = priority_q[o];
      end else begin
        out_port[o] = candidate[o][1];
      end
      out_valid[o] = candidate[o][out_port[o]];
      out_pkt[o]   = head_pkt[out_port[o]][OutputVnet[o]];
    end
  end

  // Pop apart from the offer, because a consumer's ready may follow its valid
  always_comb begin
    head_pop = '0;
    for (int o = 0; o < OUTPUTS; o++) begin
      if (out_valid[o] && out_ready[o]) begin
        head_pop[out_port[o]][OutputVnet[o]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q      <= '0;
      hold_port_q <= '0;
      priority_q  <= '0;
    end else begin
      hold_q      <= out_valid & ~out_ready;
      hold_port_q <= out_port;
      for (int o = 0; o < OUTPUTS; o++) begin
        if (out_valid[o] && out_ready[o]) begin
          priority_q[o] <= !out_port[o];
        end
      end
    end
  end

  assign ht_req_in.valid = out_valid[OUT_HT_REQ];
  assign ht_req_in.pkt = out_pkt[OUT_HT_REQ];
  assign pool_bus.putm_taken = ht_req_in.valid && ht_req_in.ready && ht_req_in.pkt.has_data;
  assign ucm_req_in.valid = out_valid[OUT_UCM_REQ];
  assign ucm_req_in.pkt = out_pkt[OUT_UCM_REQ];
  assign ise_fwd_in.valid = out_valid[OUT_ISE_FWD];
  assign ise_fwd_in.pkt = out_pkt[OUT_ISE_FWD];
  assign ht_rsp_in.valid = out_valid[OUT_HT_RSP];
  assign ht_rsp_in.pkt = out_pkt[OUT_HT_RSP];
  assign ucm_rsp_in.valid = out_valid[OUT_UCM_RSP];
  assign ucm_rsp_in.pkt = out_pkt[OUT_UCM_RSP];
  assign rrt_rsp_in.valid = out_valid[OUT_RRT_RSP];
  assign rrt_rsp_in.pkt = out_pkt[OUT_RRT_RSP];
  assign out_ready = {
    rrt_rsp_in.ready,
    ucm_rsp_in.ready,
    ht_rsp_in.ready,
    ise_fwd_in.ready,
    ucm_req_in.ready,
    ht_req_in.ready
  };

  // -------------------------------------------------------------------------
  // Pool client, errors and events
  // -------------------------------------------------------------------------

  bnc_fpl_pool #(
      .SPARES(SPARES)
  ) u_pool (
      .clk     (clk),
      .rst_n   (rst_n),
      .running (cfg.running),
      .pool_bus(pool_bus),
      .lb      (lb),
      .ise_read(ise_read)
  );

  bnc_fpl_status u_status (
      .clk       (clk),
      .rst_n     (rst_n),
      .status_bus(status_bus),
      .err       (err)
  );

  assign cfg.link_up = cfg.running ? (link_good & ~link_failed) : '0;
  assign cfg.link_failed = link_failed;

endmodule
