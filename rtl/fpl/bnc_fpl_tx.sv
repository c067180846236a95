// Fabric port transmitter

module bnc_fpl_tx
  import bnc_pkg::*;
#(
    parameter int REPLAY_DEPTH = 32,
    parameter int SOURCE_DEPTH = 2,
    parameter int DESC_DEPTH = 8,
    parameter int READ_DEPTH = 4,
    parameter int PAYLOAD_DEPTH = 4,
    localparam int SOURCES = 6
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Packets routed to this port
    input  logic [SOURCES-1:0] src_push,
    input  pkt_t [SOURCES-1:0] src_pkt,
    output logic [SOURCES-1:0] src_room,

    // Link state taken from good flits of the far end
    input logic                        far_valid,
    input seq_t                        far_ack,
    input logic                        far_nak,
    input fab_credit_t [FAB_VNETS-1:0] far_credit,

    // Receiver state carried on every flit
    input  seq_t                        local_ack,
    input  logic                        local_nak,
    output logic                        local_nak_taken,
    input  fab_credit_t [FAB_VNETS-1:0] local_credit,

    // Pool reads, and the tail of each data packet once both beats are read
    output logic                       rd_req_valid,
    input  logic                       rd_req_ready,
    output lb_id_t                     rd_req_id,
    output logic      [BEAT_IDX_W-1:0] rd_req_beat,
    input  logic                       rd_rsp_valid,
    output logic                       rd_rsp_ready,
    input  beat_t                      rd_rsp_data,
    input  logic                       rd_rsp_poison,
    output logic                       read_done,
    output lb_id_t                     read_id,
    output logic                       read_release,
    output lb_class_e                  read_class,
    output logic                       read_report,

    // Replay control and status
    input  logic [LINK_TIMEOUT_W-1:0] replay_timeout,
    input  logic [  LINK_LIMIT_W-1:0] replay_limit,
    output logic                      replay_start,
    output logic                      link_failed,
    output logic                      link_fail_pulse,

    // Fabric output
    output logic      tx_valid,
    output fab_flit_t tx_flit
);

  localparam int ReplayIndexW = $clog2(REPLAY_DEPTH);
  localparam int WindowW = FAB_SEQ_W + 1;
  localparam int DescCountW = $clog2(DESC_DEPTH + 1);
  localparam int ReadCountW = $clog2(READ_DEPTH + 1);
  localparam int SideW = $bits(fab_sideband_t) - CRC_W;
  localparam logic [CRC_W-1:0] CrcInit = '1;
  localparam logic [WindowW-1:0] WindowOne = 1;
  localparam logic [WindowW-1:0] WindowTwo = 2;

  // Source order: rrt_req, ucm_req, ht_fwd, ht_rsp, ise_rsp, ucm_rsp
  localparam vnet_e SourceVnet[SOURCES] = '{VN_REQ, VN_REQ, VN_FWD, VN_RSP, VN_RSP, VN_RSP};
  localparam int SourceIse = 4;

  function automatic logic [SOURCES-1:0] request_sources();
    logic [SOURCES-1:0] sources;
    for (int s = 0; s < SOURCES; s++) begin
      sources[s] = SourceVnet[s] == VN_REQ;
    end
    return sources;
  endfunction

  localparam logic [SOURCES-1:0] RequestSources = request_sources();

  // Uncached data is one beat, so the tail of its packet carries nothing
  function automatic logic word_packet(input fab_op_e opcode);
    return opcode inside {F_UC_WR, F_UC_DATA};
  endfunction

  // Flit waiting for its sequence number. The buffer fields are used on a
  // tail only.
  typedef struct packed {
    flit_type_e ftype;
    vnet_e      vnet;
    fab_hdr_t   hdr;
    lb_id_t     buffer;
    logic       release_buffer;
    lb_class_e  buffer_class;
    logic       report;
    logic       blank;
  } desc_t;

  // Beat read from the pool with its payload CRC
  typedef struct packed {
    logic             poison;
    logic [CRC_W-1:0] crc;
    beat_t            data;
  } payload_t;

  // Replay buffer entry
  typedef struct packed {
    flit_type_e       ftype;
    vnet_e            vnet;
    fab_hdr_t         hdr;
    logic             poison;
    logic [CRC_W-1:0] crc;
    beat_t            data;
  } stored_t;

  typedef struct packed {
    lb_id_t                id;
    logic [BEAT_IDX_W-1:0] beat;
  } read_t;

  if (REPLAY_DEPTH > (1 << (FAB_SEQ_W - 1)) || REPLAY_DEPTH != (1 << ReplayIndexW)) begin : g_depth_check
    $error("bnc_fpl_tx: REPLAY_DEPTH must be a power of two up to half the sequence space");
  end

  // -------------------------------------------------------------------------
  // Source queues
  // -------------------------------------------------------------------------

  logic [SOURCES-1:0] head_valid;
  logic [SOURCES-1:0] head_pop;
  pkt_t [SOURCES-1:0] head_pkt;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    logic [$clog2(SOURCE_DEPTH+1)-1:0] unused_count;

    bnc_fifo #(
        .WIDTH($bits(pkt_t)),
        .DEPTH(SOURCE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (src_push[s]),
        .in_ready (src_room[s]),
        .in_data  (src_pkt[s]),
        .out_valid(head_valid[s]),
        .out_ready(head_pop[s]),
        .out_data (head_pkt[s]),
        .count    (unused_count)
    );
  end

  // -------------------------------------------------------------------------
  // Arbitration
  // -------------------------------------------------------------------------

  fab_credit_t [      FAB_VNETS-1:0] far_adv_q;
  fab_credit_t [      FAB_VNETS-1:0] sent_q;
  fab_credit_t [      FAB_VNETS-1:0] available;
  seq_t                              next_seq_q;
  seq_t                              acked_q;
  seq_t                              unacked;
  logic        [        WindowW-1:0] pending_q;
  logic                              tail_pending_q;
  lb_id_t                            tail_id_q;
  vnet_e                             tail_vnet_q;
  logic                              tail_release_q;
  lb_class_e                         tail_class_q;
  logic                              tail_report_q;
  logic                              tail_blank_q;
  logic                              desc_room_one;
  logic                              desc_room_two;
  logic                              read_room_two;
  logic        [     DescCountW-1:0] desc_count;
  logic        [     ReadCountW-1:0] read_count;
  logic        [        SOURCES-1:0] eligible;
  logic        [        SOURCES-1:0] request;
  logic        [        SOURCES-1:0] grant;
  logic        [$clog2(SOURCES)-1:0] grant_index;
  logic                              pick;
  pkt_t                              pick_pkt;
  vnet_e                             pick_vnet;
  logic                              desc_push;
  desc_t                             desc_in;
  logic                              read_push;
  read_t                             read_in;
  logic                              new_flit;

  always_comb begin
    for (int v = 0; v < FAB_VNETS; v++) begin
      available[v] = far_adv_q[v] - sent_q[v];
    end
  end

  assign unacked       = next_seq_q - acked_q - seq_t'(1);
  assign desc_room_one = desc_count <= DescCountW'(DESC_DEPTH - 1);
  assign desc_room_two = desc_count <= DescCountW'(DESC_DEPTH - 2);
  assign read_room_two = read_count <= ReadCountW'(READ_DEPTH - 2);

  // Find the sources that can go now
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      logic data;
      logic [WindowW-1:0] size;
      data = head_pkt[s].has_data;
      size = data ? WindowTwo : WindowOne;
      eligible[s] = running && head_valid[s] && !tail_pending_q &&
                    (available[SourceVnet[s]] >= fab_credit_t'(size)) &&
                    (WindowW'(unacked) + pending_q + size <= WindowW'(REPLAY_DEPTH)) &&
                    (data ? (desc_room_two && read_room_two) : desc_room_one);
    end
  end

  // Forwards and responses go ahead of requests
  assign request = (|(eligible & ~RequestSources)) ? (eligible & ~RequestSources) : eligible;

  bnc_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (pick),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign pick      = |request;
  assign pick_pkt  = head_pkt[grant_index];
  assign pick_vnet = SourceVnet[grant_index];
  assign head_pop  = pick ? grant : '0;

  // Queue the first flit now and the tail next cycle
  always_comb begin
    desc_push = 1'b0;
    desc_in   = '0;
    read_push = 1'b0;
    read_in   = '0;
    if (tail_pending_q) begin
      desc_push              = 1'b1;
      desc_in.ftype          = FT_DTAIL;
      desc_in.vnet           = tail_vnet_q;
      desc_in.buffer         = tail_id_q;
      desc_in.release_buffer = tail_release_q;
      desc_in.buffer_class   = tail_class_q;
      desc_in.report         = tail_report_q;
      desc_in.blank          = tail_blank_q;
      read_push              = !tail_blank_q;
      read_in.id             = tail_id_q;
      read_in.beat           = BEAT_IDX_W'(1);
    end else if (pick) begin
      desc_push     = 1'b1;
      desc_in.ftype = pick_pkt.has_data ? FT_DHEAD : FT_CTRL;
      desc_in.vnet  = pick_vnet;
      desc_in.hdr   = pick_pkt.hdr;
      read_push     = pick_pkt.has_data;
      read_in.id    = pick_pkt.buffer;
      read_in.beat  = '0;
    end
  end

  // Count credits on the first send only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q         <= '0;
      tail_pending_q <= 1'b0;
      tail_id_q      <= '0;
      tail_vnet_q    <= VN_REQ;
      tail_release_q <= 1'b0;
      tail_class_q   <= LB_CLS_RRT;
      tail_report_q  <= 1'b0;
      tail_blank_q   <= 1'b0;
      pending_q      <= '0;
    end else begin
      if (pick) begin
        sent_q[pick_vnet] <= sent_q[pick_vnet] + (pick_pkt.has_data ? fab_credit_t'(2) : fab_credit_t'(1));
      end
      tail_pending_q <= pick && pick_pkt.has_data;
      if (pick) begin
        tail_id_q      <= pick_pkt.buffer;
        tail_vnet_q    <= pick_vnet;
        tail_release_q <= pick_pkt.release_buffer;
        tail_class_q   <= pick_pkt.buffer_class;
        tail_report_q  <= grant_index == ($clog2(SOURCES))'(SourceIse);
        tail_blank_q   <= word_packet(pick_pkt.hdr.opcode);
      end
      pending_q <= pending_q + (pick ? (pick_pkt.has_data ? WindowTwo : WindowOne) : '0) -
                   WindowW'(new_flit);
    end
  end

  // -------------------------------------------------------------------------
  // Flit descriptors and pool reads
  // -------------------------------------------------------------------------

  logic  desc_valid;
  logic  desc_pop;
  desc_t desc_head;
  read_t read_head;

  // The count checks at the pick keep these queues from overflowing, and
  // bnc_fpl_chk asserts it, so their ready outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic  desc_ready;
  logic  read_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_ready),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count)
  );

  bnc_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(READ_DEPTH)
  ) u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_push),
      .in_ready (read_ready),
      .in_data  (read_in),
      .out_valid(rd_req_valid),
      .out_ready(rd_req_ready),
      .out_data (read_head),
      .count    (read_count)
  );

  assign rd_req_id   = read_head.id;
  assign rd_req_beat = read_head.beat;

  // Compute the payload CRC as the beat arrives
  logic     [                  CRC_W-1:0] beat_crc;
  logic     [                  CRC_W-1:0] zero_crc;
  payload_t                               payload_in;
  payload_t                               payload_head;
  logic                                   payload_valid;
  logic                                   payload_pop;
  logic     [$clog2(PAYLOAD_DEPTH+1)-1:0] unused_payload_count;

  bnc_crc32c #(
      .DATA_W(BEAT_W)
  ) u_beat_crc (
      .crc_in (CrcInit),
      .data_in(rd_rsp_data),
      .crc_out(beat_crc)
  );

  bnc_crc32c #(
      .DATA_W(BEAT_W)
  ) u_zero_crc (
      .crc_in (CrcInit),
      .data_in('0),
      .crc_out(zero_crc)
  );

  assign payload_in = '{poison: rd_rsp_poison, crc: beat_crc, data: rd_rsp_data};

  bnc_fifo #(
      .WIDTH($bits(payload_t)),
      .DEPTH(PAYLOAD_DEPTH)
  ) u_payload (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rsp_valid),
      .in_ready (rd_rsp_ready),
      .in_data  (payload_in),
      .out_valid(payload_valid),
      .out_ready(payload_pop),
      .out_data (payload_head),
      .count    (unused_payload_count)
  );

  // -------------------------------------------------------------------------
  // Acks, replay and the replay buffer
  // -------------------------------------------------------------------------

  seq_t                         ack_step;
  logic                         ack_ok;
  logic                         ack_advance;
  seq_t                         acked_next;
  logic                         nak_replay;
  logic                         replay_active_q;
  seq_t                         replay_pointer_q;
  logic                         replay_read;
  logic                         replay_valid_q;
  seq_t                         replay_seq_q;
  logic                         replay_trigger;
  logic                         timer_expired;
  logic    [LINK_TIMEOUT_W-1:0] timer_q;
  logic    [  LINK_LIMIT_W-1:0] replay_count_q;
  logic                         limit_reached;
  logic                         link_failed_q;
  logic                         ram_enable;
  logic                         ram_write;
  logic    [  ReplayIndexW-1:0] ram_address;
  stored_t                      ram_wdata;
  stored_t                      ram_rdata;

  // Apply a cumulative ack that lies inside the unacked window
  assign ack_step       = far_ack - acked_q;
  assign ack_ok         = far_valid && (ack_step <= unacked);
  assign ack_advance    = ack_ok && (ack_step != '0);
  assign acked_next     = ack_ok ? far_ack : acked_q;

  // Replay on a nak that leaves flits stored, or when the timer reaches the
  // timeout. The compare is at or past, so a timeout lowered under a stall
  // fires at once.
  assign nak_replay     = ack_ok && far_nak && (ack_step != unacked);
  assign timer_expired  = (replay_timeout != '0) && (unacked != '0) && (timer_q >= replay_timeout);
  assign replay_trigger = nak_replay || timer_expired;
  assign replay_read    = replay_active_q && (replay_pointer_q != next_seq_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acked_q          <= '1;
      replay_active_q  <= 1'b0;
      replay_pointer_q <= '0;
      replay_valid_q   <= 1'b0;
      replay_seq_q     <= '0;
      timer_q          <= '0;
      replay_count_q   <= '0;
      link_failed_q    <= 1'b0;
      far_adv_q        <= '0;
    end else begin
      acked_q <= acked_next;
      if (far_valid) begin
        far_adv_q <= far_credit;
      end

      // Restart the timer on progress or replay. It counts the cycle that
      // follows as the first, and holds at its top value.
      if (ack_advance || replay_trigger || (unacked == '0)) begin
        timer_q <= LINK_TIMEOUT_W'(1);
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end

      // Rewind to the oldest unacked flit
      if (replay_trigger) begin
        replay_active_q  <= 1'b1;
        replay_pointer_q <= acked_next + seq_t'(1);
        replay_valid_q   <= 1'b0;
      end else begin
        replay_valid_q <= replay_read;
        if (replay_read) begin
          replay_seq_q     <= replay_pointer_q;
          replay_pointer_q <= replay_pointer_q + seq_t'(1);
        end else if (replay_active_q) begin
          replay_active_q <= 1'b0;
        end
      end

      // Count replays without progress
      if (ack_advance) begin
        replay_count_q <= '0;
      end else if (replay_trigger && (replay_count_q != '1)) begin
        replay_count_q <= replay_count_q + 1'b1;
      end
      if (replay_trigger && limit_reached) begin
        link_failed_q <= 1'b1;
      end
    end
  end

  // Fail on the replay that takes the count to the limit, or past a limit
  // lowered under a stall
  assign limit_reached = (replay_limit != '0) && (replay_count_q >= replay_limit - 1'b1);

  assign replay_start = replay_trigger;
  assign link_failed = link_failed_q;
  assign link_fail_pulse = replay_trigger && !link_failed_q && limit_reached;

  // -------------------------------------------------------------------------
  // Sequence, CRC fold and output flop
  // -------------------------------------------------------------------------

  fab_sideband_t             side;
  beat_t                     payload;
  logic          [CRC_W-1:0] payload_crc;
  logic          [CRC_W-1:0] folded_crc;
  logic                      out_valid_q;
  fab_flit_t                 out_flit;
  fab_flit_t                 out_flit_q;
  logic                      data_flit;

  // Send the tail of an uncached packet with a zero payload and no poison,
  // without reading beat 1 of its buffer, which was never written
  assign data_flit = desc_head.ftype inside {FT_DHEAD, FT_DTAIL} && !desc_head.blank;
  assign new_flit = running && desc_valid && !replay_active_q && !replay_valid_q &&
                    (!data_flit || payload_valid);
  assign desc_pop = new_flit;
  assign payload_pop = new_flit && data_flit;

  // Report a data packet whose two beats have both left the pool
  assign read_done = new_flit && (desc_head.ftype == FT_DTAIL);
  assign read_id = desc_head.buffer;
  assign read_release = desc_head.release_buffer;
  assign read_class = desc_head.buffer_class;
  assign read_report = desc_head.report;

  // Pick replay, new or idle flit
  always_comb begin
    side        = '0;
    payload     = '0;
    payload_crc = zero_crc;
    if (replay_valid_q) begin
      side.ftype  = ram_rdata.ftype;
      side.vnet   = ram_rdata.vnet;
      side.hdr    = ram_rdata.hdr;
      side.seq    = replay_seq_q;
      side.poison = ram_rdata.poison;
      payload     = ram_rdata.data;
      payload_crc = ram_rdata.crc;
    end else if (new_flit) begin
      side.ftype = desc_head.ftype;
      side.vnet  = desc_head.vnet;
      side.hdr   = desc_head.hdr;
      side.seq   = next_seq_q;
      if (data_flit) begin
        side.poison = payload_head.poison;
        payload     = payload_head.data;
        payload_crc = payload_head.crc;
      end
    end
    side.ack    = local_ack;
    side.nak    = local_nak;
    side.credit = local_credit;
  end

  bnc_crc32c #(
      .DATA_W(SideW)
  ) u_fold_crc (
      .crc_in (payload_crc),
      .data_in(side[$bits(fab_sideband_t)-1:CRC_W]),
      .crc_out(folded_crc)
  );

  // Keep every new sequenced flit until it is acked
  assign ram_wdata = '{
          ftype: desc_head.ftype,
          vnet: desc_head.vnet,
          hdr: desc_head.hdr,
          poison: data_flit ? payload_head.poison : 1'b0,
          crc: data_flit ? payload_head.crc : zero_crc,
          data: data_flit ? payload_head.data : '0
      };
  assign ram_write = new_flit;
  assign ram_enable = new_flit || replay_read;
  assign ram_address = new_flit ? next_seq_q[ReplayIndexW-1:0] : replay_pointer_q[ReplayIndexW-1:0];

  bnc_sp_ram #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH($bits(stored_t))
  ) u_replay (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq_q  <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= running;
      if (new_flit) begin
        next_seq_q <= next_seq_q + seq_t'(1);
      end
    end
  end

  always_comb begin
    out_flit = '{sb: side, payload: payload};
    out_flit.sb.crc = ~folded_crc;
  end

  always_ff @(posedge clk) begin
    out_flit_q <= out_flit;
  end

  assign local_nak_taken = running;
  assign tx_valid        = out_valid_q;
  assign tx_flit         = out_flit_q;

endmodule
