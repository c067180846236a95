// Packet layer link proof wrapper

module bnc_fpl_link_formal
  import bnc_pkg::*;
#(
    parameter int REPLAY_DEPTH = 4,
    parameter int FWD_DEPTH = 2,
    parameter int TIMEOUT = 4,
    parameter int TAG_W = 4,
    parameter int PROGRESS_BOUND = 10
) (
    input logic clk,
    input logic rst_n,

    // Source and sink
    input logic push_want,
    input logic sink_ready,

    // Forward channel faults
    input logic       drop,
    input logic       flip,
    input logic [1:0] flip_field,

    // Return path losses
    input logic back_lost
);

  localparam int Sources = 6;
  localparam int FwdSource = 2;
  localparam int SpareCountW = $clog2(2 + 1);

  // Transmitter
  logic [Sources-1:0] src_push;
  pkt_t [Sources-1:0] src_pkt;
  logic [Sources-1:0] src_room;
  logic tx_far_valid;
  seq_t tx_far_ack;
  logic tx_far_nak;
  fab_credit_t [FAB_VNETS-1:0] tx_far_credit;
  logic tx_nak_taken;
  logic tx_valid;
  fab_flit_t tx_flit;
  logic replay_start;
  logic link_failed;
  logic link_fail_pulse;
  logic rd_req_valid;
  lb_id_t rd_req_id;
  logic [BEAT_IDX_W-1:0] rd_req_beat;
  logic rd_rsp_ready;
  logic read_done;
  lb_id_t read_id;
  logic read_release;
  lb_class_e read_class;
  logic read_report;

  // Receiver
  logic rx_valid;
  fab_flit_t rx_flit;
  logic rx_far_valid;
  seq_t rx_far_ack;
  logic rx_far_nak;
  fab_credit_t [FAB_VNETS-1:0] rx_far_credit;
  seq_t rx_local_ack;
  logic rx_local_nak;
  logic rx_nak_taken;
  fab_credit_t [FAB_VNETS-1:0] rx_local_credit;
  fab_credit_t req_window;
  logic req_release_want;
  logic req_data_head;
  lb_class_e req_data_class;
  logic spare_take;
  logic wr_valid;
  lb_id_t wr_id;
  logic [BEAT_IDX_W-1:0] wr_beat;
  beat_t wr_data;
  logic wr_poison;
  logic [FAB_VNETS-1:0] head_valid;
  pkt_t [FAB_VNETS-1:0] head_pkt;
  logic [FAB_VNETS-1:0] head_pop;
  logic link_good;
  logic link_error;
  logic poison_error;
  pa_t poison_error_addr;

  logic [TAG_W-1:0] pushed_q;
  logic [TAG_W-1:0] taken_q;

  // Push forwards from one source, each tagged with its number
  always_comb begin
    src_push = '0;
    src_pkt = '0;
    src_push[FwdSource] = push_want && src_room[FwdSource];
    src_pkt[FwdSource].hdr.opcode = F_INV;
    src_pkt[FwdSource].hdr.addr = pa_t'(pushed_q);
  end

  bnc_fpl_tx #(
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .DESC_DEPTH(2),
      .READ_DEPTH(2),
      .PAYLOAD_DEPTH(2)
  ) u_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .running        (1'b1),
      .src_push       (src_push),
      .src_pkt        (src_pkt),
      .src_room       (src_room),
      .far_valid      (tx_far_valid),
      .far_ack        (tx_far_ack),
      .far_nak        (tx_far_nak),
      .far_credit     (tx_far_credit),
      .local_ack      (seq_t'(8'hff)),
      .local_nak      (1'b0),
      .local_nak_taken(tx_nak_taken),
      .local_credit   ('0),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (1'b1),
      .rd_req_id      (rd_req_id),
      .rd_req_beat    (rd_req_beat),
      .rd_rsp_valid   (1'b0),
      .rd_rsp_ready   (rd_rsp_ready),
      .rd_rsp_data    ('0),
      .rd_rsp_poison  (1'b0),
      .read_done      (read_done),
      .read_id        (read_id),
      .read_release   (read_release),
      .read_class     (read_class),
      .read_report    (read_report),
      .replay_timeout (LINK_TIMEOUT_W'(TIMEOUT)),
      .replay_limit   ('0),
      .replay_start   (replay_start),
      .link_failed    (link_failed),
      .link_fail_pulse(link_fail_pulse),
      .tx_valid       (tx_valid),
      .tx_flit        (tx_flit)
  );

  // Drop a flit or flip one bit of its payload, CRC, sequence number or
  // type. CRC-32C finds every single-bit error, so a flipped flit must be
  // refused wherever the bit lies, and four places keep the proof small.
  localparam int FlipBit[4] = '{0, 256, 322, 430};

  always_comb begin
    rx_valid = tx_valid && !drop;
    rx_flit  = tx_flit;
    if (flip) rx_flit[FlipBit[flip_field]] = !tx_flit[FlipBit[flip_field]];
  end

  bnc_fpl_rx #(
      .REQ_DEPTH  (2),
      .FWD_DEPTH  (FWD_DEPTH),
      .RSP_DEPTH  (2),
      .STAGE_DEPTH(4),
      .OUT_DEPTH  (2),
      .ID_DEPTH   (4),
      .SPARES     (2)
  ) u_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .running          (1'b1),
      .rx_valid         (rx_valid),
      .rx_flit          (rx_flit),
      .far_valid        (rx_far_valid),
      .far_ack          (rx_far_ack),
      .far_nak          (rx_far_nak),
      .far_credit       (rx_far_credit),
      .local_ack        (rx_local_ack),
      .local_nak        (rx_local_nak),
      .local_nak_taken  (rx_nak_taken),
      .local_credit     (rx_local_credit),
      .req_window       (req_window),
      .req_release_want (req_release_want),
      .req_release      (req_release_want),
      .req_data_head    (req_data_head),
      .req_data_class   (req_data_class),
      .spare_count      (SpareCountW'(2)),
      .spare_id         ('0),
      .spare_take       (spare_take),
      .wr_valid         (wr_valid),
      .wr_ready         (1'b1),
      .wr_id            (wr_id),
      .wr_beat          (wr_beat),
      .wr_data          (wr_data),
      .wr_poison        (wr_poison),
      .head_valid       (head_valid),
      .head_pkt         (head_pkt),
      .head_pop         (head_pop),
      .link_good        (link_good),
      .link_error       (link_error),
      .poison_error     (poison_error),
      .poison_error_addr(poison_error_addr)
  );

  assign head_pop = head_valid & {FAB_VNETS{sink_ready}};

  // Return the receiver's ack, nak and credits through a path that can lose
  // a flit. The far transmitter puts the nak into its next flit.
  assign rx_nak_taken = rx_local_nak;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_far_valid  <= 1'b0;
      tx_far_ack    <= '0;
      tx_far_nak    <= 1'b0;
      tx_far_credit <= '0;
    end else begin
      tx_far_valid  <= !back_lost;
      tx_far_ack    <= rx_local_ack;
      tx_far_nak    <= rx_local_nak;
      tx_far_credit <= rx_local_credit;
    end
  end

  // Count packets pushed and taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      taken_q  <= '0;
    end else begin
      if (src_push[FwdSource]) pushed_q <= pushed_q + 1'b1;
      if (head_pop[VN_FWD]) taken_q <= taken_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic started;
  logic [7:0] stalled_q;
  logic [TAG_W-1:0] open_count;

  // Start in reset
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);
  always_comb if (started) assume (rst_n);

  assign open_count = pushed_q - taken_q;

  // Check each packet leaves once, in order, on its own network
  always_comb begin
    if (started && rst_n) begin
      assert (!head_valid[VN_REQ] && !head_valid[VN_RSP]);
      if (head_valid[VN_FWD]) begin
        assert (head_pkt[VN_FWD].hdr.opcode == F_INV);
        assert (head_pkt[VN_FWD].hdr.addr[TAG_W-1:0] == taken_q);
        assert (open_count != '0);
      end
    end
  end

  // Packet and replay buffer word for a tag, as the source pushes it
  typedef struct packed {
    flit_type_e       ftype;
    vnet_e            vnet;
    fab_hdr_t         hdr;
    logic             poison;
    logic [CRC_W-1:0] crc;
    beat_t            data;
  } stored_copy_t;

  typedef struct packed {
    flit_type_e ftype;
    vnet_e      vnet;
    fab_hdr_t   hdr;
    lb_id_t     buffer;
    logic       release_buffer;
    lb_class_e  buffer_class;
    logic       report;
    logic       blank;
  } desc_copy_t;

  function automatic desc_copy_t tagged_desc(input logic [TAG_W-1:0] tag);
    desc_copy_t desc;
    desc = '0;
    desc.ftype = FT_CTRL;
    desc.vnet = VN_FWD;
    desc.hdr = tagged_pkt(tag).hdr;
    return desc;
  endfunction

  function automatic pkt_t tagged_pkt(input logic [TAG_W-1:0] tag);
    pkt_t pkt;
    pkt = '0;
    pkt.hdr.opcode = F_INV;
    pkt.hdr.addr = pa_t'(tag);
    return pkt;
  endfunction

  function automatic stored_copy_t tagged_word(input seq_t seq, input logic [CRC_W-1:0] zero_crc);
    stored_copy_t word;
    word = '0;
    word.ftype = FT_CTRL;
    word.vnet = VN_FWD;
    word.hdr = tagged_pkt(seq[TAG_W-1:0]).hdr;
    word.crc = zero_crc;
    return word;
  endfunction

  // Relate the state of both ends for the induction step. A packet's tag is
  // its sequence number modulo the tag space, because the one source sends
  // single-flit packets only.
  seq_t next_seq;
  seq_t acked;
  seq_t unacked;
  seq_t expected;
  logic [TAG_W-1:0] in_flight;
  logic [1:0] source_count;
  logic [1:0] desc_count;
  logic [1:0] queue_count;
  fab_credit_t fwd_open;
  fab_credit_t fwd_owed;

  assign next_seq = u_tx.next_seq_q;
  assign acked = u_tx.acked_q;
  assign unacked = u_tx.unacked;
  assign expected = u_rx.expected_q;
  assign source_count = u_tx.g_source[FwdSource].u_queue.count_q;
  assign desc_count = u_tx.u_desc.count_q;
  assign queue_count = u_rx.g_queue[VN_FWD].u_queue.count_q;
  assign fwd_open = u_rx.freed_q[VN_FWD] - u_tx.sent_q[VN_FWD];
  assign fwd_owed = fab_credit_t'(u_tx.pending_q) + fab_credit_t'(next_seq - expected) +
                    fab_credit_t'(u_rx.acc_valid_q) + fab_credit_t'(queue_count);

  // Check the queues that this harness uses, each two deep with a one-word body
  `define BNC_FORMAL_FIFO(q) \
    assert (q.count_q <= 2'd2); \
    if (q.count_q == 2'd2) assert (!q.ready_q); \
    assert (q.head_valid_q == (q.count_q != 2'd0)); \
    assert (q.g_body.write_pointer_q == 1'b0 && q.g_body.read_pointer_q == 1'b0);

  always_comb begin
    if (started && rst_n) begin
      `BNC_FORMAL_FIFO(u_tx.g_source[0].u_queue)
      `BNC_FORMAL_FIFO(u_tx.g_source[1].u_queue)
      `BNC_FORMAL_FIFO(u_tx.g_source[2].u_queue)
      `BNC_FORMAL_FIFO(u_tx.g_source[3].u_queue)
      `BNC_FORMAL_FIFO(u_tx.g_source[4].u_queue)
      `BNC_FORMAL_FIFO(u_tx.g_source[5].u_queue)
      `BNC_FORMAL_FIFO(u_tx.u_desc)
      `BNC_FORMAL_FIFO(u_rx.g_queue[0].u_queue)
      `BNC_FORMAL_FIFO(u_rx.g_queue[1].u_queue)
      `BNC_FORMAL_FIFO(u_rx.g_queue[2].u_queue)
      for (int s = 0; s < Sources; s++) begin
        if (s != FwdSource) assert (u_tx.head_valid[s] == 1'b0);
      end
      assert (u_rx.g_queue[VN_REQ].u_queue.count_q == '0);
      assert (u_rx.g_queue[VN_RSP].u_queue.count_q == '0);
      assert (!u_tx.tail_pending_q);
    end
  end
  `undef BNC_FORMAL_FIFO

  // Check the sequence window: the receiver expects a number inside it, acks
  // the one before, and the return path holds an ack no newer than that
  always_comb begin
    if (started && rst_n) begin
      assert (9'(unacked) + u_tx.pending_q <= 9'(REPLAY_DEPTH));
      assert (seq_t'(expected - acked - 1'b1) <= unacked);
      assert (u_rx.ack_q == seq_t'(expected - 1'b1));
      if (tx_far_valid) assert (seq_t'(tx_far_ack - acked) <= seq_t'(expected - 1'b1 - acked));
      if (u_tx.replay_active_q) assert (seq_t'(next_seq - u_tx.replay_pointer_q) <= seq_t'(REPLAY_DEPTH));
      if (u_tx.replay_valid_q) begin
        assert (seq_t'(next_seq - u_tx.replay_seq_q - 1'b1) < seq_t'(REPLAY_DEPTH));
        assert (stored_copy_t'(u_tx.ram_rdata) == tagged_word(u_tx.replay_seq_q, u_tx.zero_crc));
      end
    end
  end

  // Check every stored flit that an ack or a replay can still reach
  always_comb begin
    if (started && rst_n) begin
      for (int k = 0; k < REPLAY_DEPTH; k++) begin
        seq_t seq;
        seq = acked + seq_t'(1 + k);
        if (seq_t'(k) < unacked) begin
          assert (stored_copy_t'(u_tx.u_replay.g_flops.memory_q[seq[$clog2(REPLAY_DEPTH)-1:0]]) ==
                  tagged_word(seq, u_tx.zero_crc));
        end
        seq = u_tx.replay_pointer_q + seq_t'(k);
        if (u_tx.replay_active_q && (seq_t'(k) < seq_t'(next_seq - u_tx.replay_pointer_q))) begin
          assert (stored_copy_t'(u_tx.u_replay.g_flops.memory_q[seq[$clog2(REPLAY_DEPTH)-1:0]]) ==
                  tagged_word(seq, u_tx.zero_crc));
        end
      end
    end
  end

  // Check the queued packets carry the tags that follow, from the source
  // queue through the flit queue to the receiver's network queue
  always_comb begin
    in_flight = TAG_W'(next_seq) + TAG_W'(u_tx.pending_q);
    if (started && rst_n) begin
      assert (u_tx.pending_q == 9'(desc_count));
      assert (pushed_q == in_flight + TAG_W'(source_count));
      if (source_count != '0) begin
        assert (u_tx.g_source[FwdSource].u_queue.head_data_q == tagged_pkt(in_flight));
      end
      if (source_count == 2'd2) begin
        assert (u_tx.g_source[FwdSource].u_queue.g_body.body_q[0] == tagged_pkt(in_flight + 1'b1));
      end
      if (desc_count != '0) begin
        assert (u_tx.u_desc.head_data_q == tagged_desc(TAG_W'(next_seq)));
      end
      if (desc_count == 2'd2) begin
        assert (u_tx.u_desc.g_body.body_q[0] == tagged_desc(TAG_W'(next_seq) + 1'b1));
      end
      assert (TAG_W'(expected) == taken_q + TAG_W'(queue_count) + TAG_W'(u_rx.acc_valid_q));
      if (queue_count != '0) begin
        assert (u_rx.g_queue[VN_FWD].u_queue.head_data_q[$bits(pkt_t)+5:6] == tagged_pkt(taken_q));
      end
      if (queue_count == 2'd2) begin
        assert (u_rx.g_queue[VN_FWD].u_queue.g_body.body_q[0][$bits(pkt_t)+5:6] ==
                tagged_pkt(taken_q + 1'b1));
      end
    end
  end

  // Check the credit counts: every FWD credit the receiver has freed and the
  // transmitter not yet spent stands for a free queue slot, and the offers on
  // the return path lie between what was spent and what was freed
  always_comb begin
    if (started && rst_n) begin
      assert (fab_credit_t'(fwd_open + fwd_owed) == fab_credit_t'(FWD_DEPTH));
      assert (fwd_open <= fab_credit_t'(FWD_DEPTH));
      assert (fab_credit_t'(u_tx.far_adv_q[VN_FWD] - u_tx.sent_q[VN_FWD]) <=
              fab_credit_t'(tx_far_credit[VN_FWD] - u_tx.sent_q[VN_FWD]));
      assert (fab_credit_t'(tx_far_credit[VN_FWD] - u_tx.sent_q[VN_FWD]) <= fwd_open);
      assert (u_tx.sent_q[VN_REQ] == '0 && u_tx.sent_q[VN_RSP] == '0);
      assert (u_rx.req_received_q == '0 && u_rx.rsp_received_q == '0);
      assert (u_rx.freed_q[VN_REQ] <= fab_credit_t'(2) && u_rx.freed_q[VN_RSP] <= fab_credit_t'(2));
      assert (u_rx.freed_q[VN_REQ] + u_rx.req_pending_q == fab_credit_t'(2));
      assert (u_rx.freed_q[VN_RSP] + u_rx.rsp_pending_q == fab_credit_t'(2));
      assert (u_tx.far_adv_q[VN_REQ] <= tx_far_credit[VN_REQ] && tx_far_credit[VN_REQ] <= u_rx.freed_q[VN_REQ]);
      assert (u_tx.far_adv_q[VN_RSP] <= tx_far_credit[VN_RSP] && tx_far_credit[VN_RSP] <= u_rx.freed_q[VN_RSP]);
    end
  end

  // Check the transmitter's credits never go below zero or above the
  // receiver's buffers. The count is taken modulo 256, so a negative count
  // shows as a large one.
  localparam int RxDepth[FAB_VNETS] = '{2, FWD_DEPTH, 2};

  always_comb begin
    if (started && rst_n) begin
      for (int v = 0; v < FAB_VNETS; v++) begin
        assert (int'(u_tx.available[v]) <= RxDepth[v]);
      end
    end
  end

`ifdef FORMAL_PROGRESS
  logic [1:0] faults_q;

  // Allow two channel faults in a run, which keeps the bounded run short
  always_ff @(posedge clk) begin
    if (!rst_n) faults_q <= '0;
    else if ((drop || flip || back_lost) && faults_q != 2'd3) faults_q <= faults_q + 1'b1;
  end

  always_comb if (faults_q == 2'd2) assume (!drop && !flip && !back_lost);

  // Check a packet is taken within the bound once the channel is clean and
  // the sink is ready
  always_ff @(posedge clk) begin
    if (!rst_n || open_count == '0 || head_pop[VN_FWD] || drop || flip || back_lost || !sink_ready) begin
      stalled_q <= '0;
    end else if (stalled_q != 8'hff) begin
      stalled_q <= stalled_q + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) assert (int'(stalled_q) < PROGRESS_BOUND);
  end
`endif

  // Reach a packet taken after a replay, two packets taken, and every FWD
  // credit spent after all were offered
  logic replayed_q;
  logic credit_full_q;
  logic credit_spent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_full_q  <= 1'b0;
      credit_spent_q <= 1'b0;
    end else begin
      if (int'(u_tx.available[VN_FWD]) == FWD_DEPTH) credit_full_q <= 1'b1;
      if (credit_full_q && u_tx.available[VN_FWD] == '0) credit_spent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) replayed_q <= 1'b0;
    else if (replay_start) replayed_q <= 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      cover (replayed_q && head_pop[VN_FWD]);
      cover (taken_q == TAG_W'(2));
      cover (credit_spent_q);
    end
  end
`endif

endmodule
