// Fabric port receiver

module bnc_fpl_rx
  import bnc_pkg::*;
#(
    parameter int REQ_DEPTH = 8,
    parameter int FWD_DEPTH = 16,
    parameter int RSP_DEPTH = 32,
    parameter int STAGE_DEPTH = 64,
    parameter int OUT_DEPTH = 4,
    parameter int ID_DEPTH = 32,
    parameter int SPARES = 8,
    localparam int SpareCountW = $clog2(SPARES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Fabric input
    input logic      rx_valid,
    input fab_flit_t rx_flit,

    // Link state of the far end for the local transmitter
    output logic                        far_valid,
    output seq_t                        far_ack,
    output logic                        far_nak,
    output fab_credit_t [FAB_VNETS-1:0] far_credit,

    // Receiver state carried by the local transmitter
    output seq_t                        local_ack,
    output logic                        local_nak,
    input  logic                        local_nak_taken,
    output fab_credit_t [FAB_VNETS-1:0] local_credit,

    // Request credit release, paced by the pool reservations held for requests
    output fab_credit_t req_window,
    output logic        req_release_want,
    input  logic        req_release,
    output logic        req_data_head,
    output lb_class_e   req_data_class,

    // Pool buffers held for this port
    input  logic   [SpareCountW-1:0] spare_count,
    input  lb_id_t                   spare_id,
    output logic                     spare_take,

    // Pool writes
    output logic                    wr_valid,
    input  logic                    wr_ready,
    output lb_id_t                  wr_id,
    output logic   [BEAT_IDX_W-1:0] wr_beat,
    output beat_t                   wr_data,
    output logic                    wr_poison,

    // Virtual network queue heads
    output logic [FAB_VNETS-1:0] head_valid,
    output pkt_t [FAB_VNETS-1:0] head_pkt,
    input  logic [FAB_VNETS-1:0] head_pop,

    // Status and errors
    output logic link_good,
    output logic link_error,
    output logic poison_error,
    output pa_t  poison_error_addr
);

  localparam int TicketW = 6;
  localparam int SideW = $bits(fab_sideband_t);
  localparam logic [CRC_W-1:0] CrcInit = '1;
  localparam int QueueDepth[FAB_VNETS] = '{REQ_DEPTH, FWD_DEPTH, RSP_DEPTH};

  typedef logic [TicketW-1:0] ticket_t;

  typedef struct packed {
    pkt_t    pkt;
    ticket_t ticket;
  } entry_t;

  // The data packets of one network must fit half the ticket space, and every
  // data packet the credits allow must fit the buffer number queue and the
  // beat staging
  if (REQ_DEPTH / 2 + 2 >= (1 << (TicketW - 1)) || RSP_DEPTH / 2 + 2 >= (1 << (TicketW - 1)))
  begin : g_ticket_check
    $error("bnc_fpl_rx: data packets in flight exceed the ticket space");
  end

  if ((REQ_DEPTH + RSP_DEPTH) / 2 > ID_DEPTH) begin : g_id_check
    $error("bnc_fpl_rx: buffer number queue smaller than the data credits");
  end

  if (REQ_DEPTH + RSP_DEPTH > STAGE_DEPTH || STAGE_DEPTH != (1 << $clog2(
          STAGE_DEPTH
      )) || STAGE_DEPTH < 2) begin : g_stage_check
    $error("bnc_fpl_rx: beat staging must be a power of two that holds every data credit");
  end

  if (SPARES < 2) begin : g_spare_check
    $error("bnc_fpl_rx: each network needs a held buffer the other cannot take");
  end

  if (REQ_DEPTH > (1 << (FAB_CREDIT_W - 1)) || FWD_DEPTH > (1 << (FAB_CREDIT_W - 1)) ||
      RSP_DEPTH > (1 << (FAB_CREDIT_W - 1))) begin : g_credit_check
    $error("bnc_fpl_rx: queue depths exceed half the credit counter space");
  end

  function automatic lb_class_e receive_class(input fab_op_e opcode, input logic to_home);
    if (opcode == F_PUTM) return LB_CLS_HT;
    if (opcode == F_UC_WR) return LB_CLS_UC_TGT;
    if (opcode == F_UC_DATA) return LB_CLS_UC_RD;
    if (to_home) return LB_CLS_HT;
    return LB_CLS_RRT;
  endfunction

  // -------------------------------------------------------------------------
  // Input flop and CRC
  // -------------------------------------------------------------------------

  logic                  in_valid_q;
  fab_flit_t             in_flit_q;
  logic      [CRC_W-1:0] crc_calc;
  logic                  crc_valid_q;
  fab_flit_t             crc_flit_q;
  logic      [CRC_W-1:0] crc_calc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q  <= 1'b0;
      crc_valid_q <= 1'b0;
    end else begin
      in_valid_q  <= running && rx_valid;
      crc_valid_q <= running && in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    in_flit_q  <= rx_flit;
    crc_flit_q <= in_flit_q;
    crc_calc_q <= ~crc_calc;
  end

  bnc_crc32c #(
      .DATA_W(FAB_CRC_COVER_W)
  ) u_crc (
      .crc_in (CrcInit),
      .data_in({in_flit_q.sb[SideW-1:CRC_W], in_flit_q.payload}),
      .crc_out(crc_calc)
  );

  // -------------------------------------------------------------------------
  // CRC and sequence check
  // -------------------------------------------------------------------------

  fab_sideband_t side;
  logic          crc_ok;
  logic          good;
  logic          sequenced;
  seq_t          expected_q;
  seq_t          ack_q;
  seq_t          seq_ahead;
  logic          in_order;
  logic          gap;
  logic          accept;
  logic          error;
  logic          episode_q;
  logic          nak_q;
  logic          good_seen_q;

  assign side = crc_flit_q.sb;
  assign crc_ok = crc_calc_q == side.crc;
  assign good = crc_valid_q && crc_ok;
  assign sequenced = side.ftype != FT_IDLE;
  assign seq_ahead = side.seq - expected_q;
  assign in_order = seq_ahead == '0;
  assign gap = !in_order && !seq_ahead[FAB_SEQ_W-1];

  // The credits cover every buffer a flit takes here, so an in-order flit is
  // never refused
  assign accept = good && sequenced && in_order;
  assign error = crc_valid_q && (!crc_ok || (sequenced && gap));

  // Take acks and credits from every good flit
  logic                        far_valid_q;
  seq_t                        far_ack_q;
  logic                        far_nak_q;
  fab_credit_t [FAB_VNETS-1:0] far_credit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_valid_q  <= 1'b0;
      far_ack_q    <= '1;
      far_nak_q    <= 1'b0;
      far_credit_q <= '0;
      expected_q   <= '0;
      ack_q        <= '1;
      episode_q    <= 1'b0;
      nak_q        <= 1'b0;
      good_seen_q  <= 1'b0;
    end else begin
      far_valid_q <= good;
      if (good) begin
        far_ack_q    <= side.ack;
        far_nak_q    <= side.nak;
        far_credit_q <= side.credit;
        good_seen_q  <= 1'b1;
      end
      if (accept) begin
        expected_q <= expected_q + seq_t'(1);
        ack_q      <= expected_q;
      end

      // Send one nak per error episode
      if (error && !episode_q) begin
        episode_q <= 1'b1;
        nak_q     <= 1'b1;
      end else begin
        if (accept) begin
          episode_q <= 1'b0;
        end
        if (local_nak_taken) begin
          nak_q <= 1'b0;
        end
      end
    end
  end

  assign far_valid  = far_valid_q;
  assign far_ack    = far_ack_q;
  assign far_nak    = far_nak_q;
  assign far_credit = far_credit_q;
  assign local_ack  = ack_q;
  assign local_nak  = nak_q;
  assign link_good  = good_seen_q;
  // Log every bad CRC and the gap that opens an episode
  assign link_error = crc_valid_q && (!crc_ok || (sequenced && gap && !episode_q));

  // Commit a pool reservation for each request that carries data
  assign req_data_head  = accept && (side.ftype == FT_DHEAD) && (side.vnet == VN_REQ);
  assign req_data_class = receive_class(side.hdr.opcode, side.hdr.to_home);

  // -------------------------------------------------------------------------
  // Queue stage
  // -------------------------------------------------------------------------

  logic       acc_valid_q;
  flit_type_e acc_ftype_q;
  vnet_e      acc_vnet_q;
  fab_hdr_t   acc_hdr_q;
  logic       acc_poison_q;
  beat_t      acc_data_q;
  logic       acc_ctrl;
  logic       acc_head;
  logic       acc_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    acc_ftype_q  <= side.ftype;
    acc_vnet_q   <= side.vnet;
    acc_hdr_q    <= side.hdr;
    acc_poison_q <= side.poison;
    acc_data_q   <= crc_flit_q.payload;
  end

  assign acc_ctrl = acc_valid_q && (acc_ftype_q == FT_CTRL);
  assign acc_head = acc_valid_q && (acc_ftype_q == FT_DHEAD);
  assign acc_tail = acc_valid_q && (acc_ftype_q == FT_DTAIL);

  // Give a data packet the next buffer held for this port. The credit rule
  // below keeps one there for every data packet the far end can still send.
  fab_hdr_t                 cur_hdr_q;
  vnet_e                    cur_vnet_q;
  lb_id_t                   cur_id_q;
  logic                     cur_poison_q;
  logic                     cur_word_q;
  ticket_t  [FAB_VNETS-1:0] ticket_q;
  logic                     tail_poison;

  assign spare_take = acc_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_poison_q <= 1'b0;
      cur_word_q <= 1'b0;
      ticket_q <= '0;
      cur_hdr_q <= '0;
      cur_vnet_q <= VN_REQ;
      cur_id_q <= '0;
    end else begin
      if (acc_head) begin
        cur_hdr_q    <= acc_hdr_q;
        cur_vnet_q   <= acc_vnet_q;
        cur_id_q     <= spare_id;
        cur_poison_q <= acc_poison_q;
        cur_word_q   <= acc_hdr_q.opcode inside {F_UC_WR, F_UC_DATA};
      end else if (acc_tail) begin
        ticket_q[cur_vnet_q] <= ticket_q[cur_vnet_q] + ticket_t'(1);
      end
    end
  end

  // Log a line that arrives with either beat poisoned. Uncached data is
  // beat 0 alone, so the poison bit of its tail is dropped.
  assign tail_poison = acc_poison_q && !cur_word_q;
  assign poison_error = acc_tail && (cur_poison_q || tail_poison);
  assign poison_error_addr = cur_hdr_q.addr;

  // -------------------------------------------------------------------------
  // Beat staging
  // -------------------------------------------------------------------------

  bnc_fpl_beat_if #(.TICKET_W(TicketW)) beat_bus ();

  assign beat_bus.beat_valid  = acc_head || acc_tail;
  assign beat_bus.beat_index  = acc_tail ? BEAT_IDX_W'(1) : '0;
  assign beat_bus.beat_poison = acc_tail ? tail_poison : acc_poison_q;
  assign beat_bus.beat_data   = acc_data_q;
  assign beat_bus.id_valid    = acc_head;
  assign beat_bus.id_vnet     = acc_vnet_q;
  assign beat_bus.id_buffer   = spare_id;

  bnc_fpl_rx_stage #(
      .STAGE_DEPTH(STAGE_DEPTH),
      .OUT_DEPTH  (OUT_DEPTH),
      .ID_DEPTH   (ID_DEPTH),
      .TICKET_W   (TicketW)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_bus (beat_bus),
      .wr_valid (wr_valid),
      .wr_ready (wr_ready),
      .wr_id    (wr_id),
      .wr_beat  (wr_beat),
      .wr_data  (wr_data),
      .wr_poison(wr_poison)
  );

  // -------------------------------------------------------------------------
  // Virtual network queues and credit return
  // -------------------------------------------------------------------------

  // A packet enters its network's queue when it is accepted, so the credit
  // it took covers its whole stay. A data packet is offered to its consumer
  // only once both beats are in the pool, so no packet overtakes another of
  // its network. Tickets count the data packets of each network.
  logic   [FAB_VNETS-1:0] queue_push;
  entry_t                 queue_in;
  logic   [FAB_VNETS-1:0] queue_valid;
  entry_t [FAB_VNETS-1:0] queue_head;

  always_comb begin
    queue_in = '0;
    if (acc_tail) begin
      queue_in.pkt.hdr      = cur_hdr_q;
      queue_in.pkt.has_data = 1'b1;
      queue_in.pkt.buffer   = cur_id_q;
      queue_in.ticket       = ticket_q[cur_vnet_q];
    end else begin
      queue_in.pkt.hdr = acc_hdr_q;
    end
    for (int v = 0; v < FAB_VNETS; v++) begin
      queue_push[v] = (acc_ctrl && (acc_vnet_q == vnet_e'(v))) ||
                      (acc_tail && (cur_vnet_q == vnet_e'(v)));
    end
  end

  // Credits keep the queues from overflowing, and bnc_fpl_chk asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FAB_VNETS-1:0] queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar v = 0; v < FAB_VNETS; v++) begin : g_queue
    logic    [$clog2(QueueDepth[v]+1)-1:0] unused_queue_count;
    ticket_t                               behind;

    bnc_fifo #(
        .WIDTH($bits(entry_t)),
        .DEPTH(QueueDepth[v])
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_push[v]),
        .in_ready (queue_ready[v]),
        .in_data  (queue_in),
        .out_valid(queue_valid[v]),
        .out_ready(head_pop[v]),
        .out_data (queue_head[v]),
        .count    (unused_queue_count)
    );

    // Offer the head once its beats are written
    assign behind = beat_bus.written[v] - queue_head[v].ticket - ticket_t'(1);
    assign head_valid[v] = queue_valid[v] && (!queue_head[v].pkt.has_data || !behind[TicketW-1]);
    assign head_pkt[v] = queue_head[v].pkt;
  end

  // Return credits when the consumer takes a packet
  fab_credit_t [FAB_VNETS-1:0] freed_q;
  fab_credit_t [FAB_VNETS-1:0] returned;
  fab_credit_t                 req_pending_q;
  fab_credit_t                 rsp_pending_q;

  always_comb begin
    for (int v = 0; v < FAB_VNETS; v++) begin
      returned[v] = '0;
      if (head_pop[v]) begin
        returned[v] = queue_head[v].pkt.has_data ? fab_credit_t'(2) : fab_credit_t'(1);
      end
    end
  end

  // Offer REQ and RSP credits only while a held buffer stands behind every
  // data packet they allow. A packet is counted whole at its head, in the
  // stage that takes its buffer, so the open credits of a network need half
  // of them rounded up in buffers.
  fab_credit_t req_received_q;
  fab_credit_t rsp_received_q;
  fab_credit_t acc_credits;
  fab_credit_t req_open;
  fab_credit_t rsp_open;
  fab_credit_t buffers_needed;
  fab_credit_t req_needed;
  fab_credit_t rsp_needed;
  logic        req_below_cap;
  logic        rsp_below_cap;
  logic        req_tries;
  logic        rsp_tries;
  logic        req_grows;
  logic        rsp_grows;
  logic        req_fits;
  logic        rsp_fits;
  logic        req_wants;
  logic        rsp_release;

  assign acc_credits = acc_head ? fab_credit_t'(2) : fab_credit_t'(acc_ctrl);
  assign req_open = freed_q[VN_REQ] - req_received_q;
  assign rsp_open = freed_q[VN_RSP] - rsp_received_q;
  assign req_needed = (req_open + 1'b1) >> 1;
  assign rsp_needed = (rsp_open + 1'b1) >> 1;
  assign buffers_needed = req_needed + rsp_needed;
  assign req_grows = !req_open[0];
  assign rsp_grows = !rsp_open[0];

  // Open credits cannot be taken back, so a network whose sender has gone
  // quiet keeps its buffers. Leave at least one to the other network to
  // avoid starving it.
  assign req_below_cap = !req_grows || (req_needed < fab_credit_t'(SPARES - 1));
  assign rsp_below_cap = !rsp_grows || (rsp_needed < fab_credit_t'(SPARES - 1));
  assign req_wants = req_pending_q != '0;

  // Serve RSP first, because a response never waits for a request. The cap
  // above still leaves REQ a buffer.
  assign req_tries = req_wants && req_below_cap;
  assign rsp_tries = (rsp_pending_q != '0) && rsp_below_cap;
  assign rsp_fits = buffers_needed + fab_credit_t'(rsp_grows) <= fab_credit_t'(spare_count);
  assign rsp_release = rsp_tries && rsp_fits;
  assign req_fits = buffers_needed + fab_credit_t'(rsp_release && rsp_grows) +
                    fab_credit_t'(req_grows) <= fab_credit_t'(spare_count);
  assign req_release_want = req_tries && req_fits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_q[VN_REQ] <= '0;
      freed_q[VN_FWD] <= fab_credit_t'(FWD_DEPTH);
      freed_q[VN_RSP] <= '0;
      req_pending_q   <= fab_credit_t'(REQ_DEPTH);
      rsp_pending_q   <= fab_credit_t'(RSP_DEPTH);
      req_received_q  <= '0;
      rsp_received_q  <= '0;
    end else begin
      freed_q[VN_REQ] <= freed_q[VN_REQ] + fab_credit_t'(req_release);
      freed_q[VN_FWD] <= freed_q[VN_FWD] + returned[VN_FWD];
      freed_q[VN_RSP] <= freed_q[VN_RSP] + fab_credit_t'(rsp_release);
      req_pending_q   <= req_pending_q + returned[VN_REQ] - fab_credit_t'(req_release);
      rsp_pending_q   <= rsp_pending_q + returned[VN_RSP] - fab_credit_t'(rsp_release);
      if (acc_vnet_q == VN_REQ) begin
        req_received_q <= req_received_q + acc_credits;
      end
      if (acc_vnet_q == VN_RSP) begin
        rsp_received_q <= rsp_received_q + acc_credits;
      end
    end
  end

  assign local_credit = freed_q;
  assign req_window   = req_open;

endmodule
