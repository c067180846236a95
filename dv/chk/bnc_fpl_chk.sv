// Packet layer checker

module bnc_fpl_chk
  import bnc_pkg::*;
#(
    parameter int REPLAY_DEPTH = 32,
    parameter int SPARES = 8,
    localparam int SOURCES = 6,
    localparam int OUTPUTS = 6,
    localparam int PORTS = FAB_PORTS,
    localparam int IndexW = $clog2(SOURCES),
    localparam int WindowW = FAB_SEQ_W + 1,
    localparam int StockW = $clog2(LB_FPL_STOCK + 1) + 1,
    localparam int SpareCountW = $clog2(SPARES + 1),
    localparam int ErrSources = 6,
    localparam int ErrCountW = 16,
    parameter int STAGE_DEPTH = 64,
    localparam int StagePtrW = $clog2(STAGE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Unit ports
    input logic [   SOURCES-1:0]                src_valid,
    input logic [   SOURCES-1:0]                src_ready,
    input pkt_t [   SOURCES-1:0]                src_pkt,
    input logic [   OUTPUTS-1:0]                out_valid,
    input logic [   OUTPUTS-1:0]                out_ready,
    input pkt_t [   OUTPUTS-1:0]                out_pkt,
    input logic                                 alloc_valid,
    input logic [     PORTS-1:0]                spare_push,
    input logic [    StockW-1:0]                stock_ht,
    input logic [    StockW-1:0]                stock_uc,
    input logic                                 err_valid,
    input logic [ErrSources-1:0]                err_arrive,
    input logic [ErrSources-1:0]                err_taken,
    input logic [ErrSources-1:0][ErrCountW-1:0] err_count,
    input logic [           3:0]                replay_pending,
    input logic [     PORTS-1:0]                replay_start,
    input logic [     PORTS-1:0]                fab_tx_valid,

    // Transmitters
    input logic      [PORTS-1:0][  SOURCES-1:0]                   tx_head_valid,
    input logic      [PORTS-1:0][  SOURCES-1:0]                   tx_eligible,
    input logic      [PORTS-1:0]                                  tx_pick,
    input logic      [PORTS-1:0][   IndexW-1:0]                   tx_grant_index,
    input logic      [PORTS-1:0]                                  tx_pick_data,
    input logic      [PORTS-1:0][FAB_VNETS-1:0][FAB_CREDIT_W-1:0] tx_available,
    input logic      [PORTS-1:0][FAB_VNETS-1:0][FAB_CREDIT_W-1:0] tx_sent,
    input logic      [PORTS-1:0]                                  tx_far_valid,
    input logic      [PORTS-1:0][FAB_VNETS-1:0][FAB_CREDIT_W-1:0] tx_far_credit,
    input logic      [PORTS-1:0][FAB_SEQ_W-1:0]                   tx_unacked,
    input logic      [PORTS-1:0][  WindowW-1:0]                   tx_pending,
    input logic      [PORTS-1:0]                                  tx_new_flit,
    input logic      [PORTS-1:0][FAB_SEQ_W-1:0]                   tx_next_seq,
    input logic      [PORTS-1:0]                                  tx_replay_valid,
    input logic      [PORTS-1:0][FAB_SEQ_W-1:0]                   tx_replay_seq,
    input logic      [PORTS-1:0]                                  tx_desc_push,
    input logic      [PORTS-1:0]                                  tx_desc_ready,
    input logic      [PORTS-1:0]                                  tx_read_push,
    input logic      [PORTS-1:0]                                  tx_read_ready,
    input fab_flit_t [PORTS-1:0]                                  tx_out_flit,
    input logic      [PORTS-1:0]                                  tx_out_valid,

    // Receivers
    input logic       [PORTS-1:0]                   rx_accept,
    input flit_type_e [PORTS-1:0]                   rx_ftype,
    input logic       [PORTS-1:0][   FAB_VNETS-1:0] rx_queue_push,
    input logic       [PORTS-1:0][   FAB_VNETS-1:0] rx_queue_ready,
    input logic       [PORTS-1:0][   FAB_VNETS-1:0] rx_head_valid,
    input logic       [PORTS-1:0][   FAB_VNETS-1:0] rx_head_pop,
    input logic       [PORTS-1:0]                   rx_check_valid,
    input logic       [PORTS-1:0][       CRC_W-1:0] rx_crc_calc,
    input logic       [PORTS-1:0][       CRC_W-1:0] rx_crc_field,
    input logic       [PORTS-1:0][   FAB_SEQ_W-1:0] rx_seq,
    input logic       [PORTS-1:0][   FAB_SEQ_W-1:0] rx_expected,
    input logic       [PORTS-1:0]                   rx_stage_write,
    input logic       [PORTS-1:0][   StagePtrW-1:0] rx_stage_used,
    input logic       [PORTS-1:0]                   rx_out_push,
    input logic       [PORTS-1:0]                   rx_out_ready,
    input logic       [PORTS-1:0]                   rx_id_push,
    input logic       [PORTS-1:0]                   rx_id_ready,
    input logic       [PORTS-1:0]                   rx_spare_take,
    input logic       [PORTS-1:0][ SpareCountW-1:0] rx_spare_count,
    input logic       [PORTS-1:0][FAB_CREDIT_W-1:0] rx_buffers_needed,
    input logic       [PORTS-1:0]                   rx_error,
    input logic       [PORTS-1:0]                   rx_episode,
    input logic       [PORTS-1:0]                   rx_nak,

    // Buffer release and reservation cancel
    input logic   [PORTS-1:0] read_done,
    input lb_id_t [PORTS-1:0] read_id,
    input logic   [PORTS-1:0] free_push,
    input logic   [PORTS-1:0] free_ready,
    input logic               free_valid,
    input lb_id_t             free_id,
    input logic               cancel_valid
);

  localparam vnet_e SourceVnet[SOURCES] = '{VN_REQ, VN_REQ, VN_FWD, VN_RSP, VN_RSP, VN_RSP};

  function automatic logic [SOURCES-1:0] request_sources();
    logic [SOURCES-1:0] sources;
    for (int source = 0; source < SOURCES; source++) begin
      sources[source] = SourceVnet[source] == VN_REQ;
    end
    return sources;
  endfunction

  localparam logic [SOURCES-1:0] RequestSources = request_sources();
  localparam vnet_e OutputVnet[OUTPUTS] = '{VN_REQ, VN_REQ, VN_FWD, VN_RSP, VN_RSP, VN_RSP};

  // Consumer of a packet, by the dispatch table
  function automatic int unsigned consumer(input fab_op_e opcode, input logic to_home);
    case (opcode)
      F_RD_SHARED, F_RD_OWN, F_UPGRADE, F_PUTM: return 0;
      F_UC_RD, F_UC_WR, F_INT_MSG: return 1;
      F_FWD_RD_SHARED, F_FWD_RD_OWN, F_INV: return 2;
      default: return to_home ? 3 : (opcode inside {F_UC_DATA, F_UC_ACK, F_UC_ERR}) ? 4 : 5;
    endcase
  endfunction

  // Nothing moves in reset once a reset edge has been seen, since state
  // before the first edge is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  reset_quiet_a :
  assert property (@(posedge clk) reset_seen && !rst_n && $past(
      !rst_n
  ) |-> (src_ready == '0) && (out_valid == '0) && (fab_tx_valid == '0) && !alloc_valid);

  // No flit before running
  idle_until_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(running) |-> fab_tx_valid == '0);

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    // Sources hold an offered packet, of their own network
    source_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_valid[s] && !src_ready[s] |=> src_valid[s] && $stable(
        src_pkt[s]
    ));
    source_vnet_a :
    assert property (@(posedge clk) disable iff (!rst_n) src_valid[s] |-> (vnet_of(
        src_pkt[s].hdr.opcode
    ) == SourceVnet[s]) && (src_pkt[s].has_data == fab_has_data(
        src_pkt[s].hdr.opcode
    )));
  end

  // Only a packet with data can release its buffer
  for (genvar s = 0; s < SOURCES; s++) begin : g_release
    release_with_data_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        src_valid[s] |-> !src_pkt[s].release_buffer || src_pkt[s].has_data);
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
    // Offered packets hold until taken and reach their consumer
    output_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[o] && !out_ready[o] |=> out_valid[o] && $stable(
        out_pkt[o]
    ));
    output_consumer_a :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[o] |-> (consumer(
        out_pkt[o].hdr.opcode, out_pkt[o].hdr.to_home
    ) == o) && (vnet_of(
        out_pkt[o].hdr.opcode
    ) == OutputVnet[o]) && (out_pkt[o].has_data == fab_has_data(
        out_pkt[o].hdr.opcode
    )));
  end

  // The pool may be slow to refill, which only holds credits back
  spare_one_port_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(spare_push));
  no_cancel_a :
  assert property (@(posedge clk) disable iff (!rst_n) !cancel_valid);
  stock_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stock_ht <= StockW'(LB_FPL_STOCK)) && (stock_uc <= StockW'(LB_FPL_STOCK)));
  err_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(err_valid));

  // Every error is counted: none arrives on a full count
  for (genvar e = 0; e < ErrSources; e++) begin : g_err
    err_not_lost_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        err_arrive[e] && !err_taken[e] |-> err_count[e] != '1);
  end

  // Every replay is counted: the carried count never wraps
  replay_not_lost_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(replay_pending) + $countones(
      replay_start
  ) <= 15);
  replay_both_c :
  cover property (@(posedge clk) disable iff (!rst_n) replay_start == '1);

  // Sent buffers: the count of unread packets of every buffer never wraps,
  // and a buffer is freed only once none of its packets is unread
  int unread_q[LB_MAX_ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (unread_q[b]) unread_q[b] <= 0;
    end else begin
      for (int b = 0; b < LB_MAX_ENTRIES; b++) begin
        int count;
        count = unread_q[b];
        for (int source = 0; source < SOURCES; source++) begin
          if (src_valid[source] && src_ready[source] && src_pkt[source].has_data &&
              (src_pkt[source].buffer == lb_id_t'(b))) begin
            count++;
          end
        end
        for (int p = 0; p < PORTS; p++) begin
          if (read_done[p] && (read_id[p] == lb_id_t'(b))) count--;
        end
        unread_q[b] <= count;
      end
    end
  end

  for (genvar b = 0; b < LB_MAX_ENTRIES; b++) begin : g_buffer
    unread_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) (unread_q[b] >= 0) && (unread_q[b] <= 3));
  end

  free_after_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> unread_q[free_id] == 0);
  for (genvar p = 0; p < PORTS; p++) begin : g_free
    free_room_a :
    assert property (@(posedge clk) disable iff (!rst_n) free_push[p] |-> free_ready[p]);
  end
  release_free_c :
  cover property (@(posedge clk) disable iff (!rst_n) free_valid);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    fab_flit_t                    shadow      [1 << FAB_SEQ_W];
    logic      [FAB_CREDIT_W-1:0] pick_size;
    vnet_e                        pick_vnet;
    logic                         in_packet_q;

    assign pick_size = tx_pick_data[p] ? FAB_CREDIT_W'(2) : FAB_CREDIT_W'(1);
    assign pick_vnet = SourceVnet[tx_grant_index[p]];

    // Count the far end's credit and the first sends apart from the transmitter
    logic [FAB_VNETS-1:0][FAB_CREDIT_W-1:0] far_count_q;
    logic [FAB_VNETS-1:0][FAB_CREDIT_W-1:0] spent_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        far_count_q <= '0;
        spent_q     <= '0;
      end else begin
        if (tx_far_valid[p]) far_count_q <= tx_far_credit[p];
        if (tx_pick[p]) spent_q[pick_vnet] <= spent_q[pick_vnet] + pick_size;
      end
    end

    // Credits: a pick has them, none is ever overdrawn, replays take none.
    // The difference is taken modulo 256 and may have its top bit set after
    // a reset of the controller alone, because the far end keeps its count.
    pick_has_credit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_pick[p] |-> tx_available[p][pick_vnet] >= pick_size);
    for (genvar v = 0; v < FAB_VNETS; v++) begin : g_vnet
      credit_count_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_available[p][v] == FAB_CREDIT_W'(far_count_q[v] - spent_q[v]));
      credit_not_overdrawn_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_pick[p] && (pick_vnet == vnet_e'(v)) |->
          FAB_CREDIT_W'(far_count_q[v] - spent_q[v]) >= pick_size);
      credit_first_send_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(tx_pick[p] && pick_vnet == vnet_e'(v)) |=> $stable(
          tx_sent[p][v]
      ));
    end

    // Requests never hold the port from forwards and responses
    req_never_blocks_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        |(tx_eligible[p] & ~RequestSources) |-> tx_pick[p] && !RequestSources[tx_grant_index[p]]);
    pick_only_eligible_a :
    assert property (@(posedge clk) disable iff (!rst_n) tx_pick[p] |-> tx_eligible[p][tx_grant_index[p]]);
    idle_source_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tx_eligible[p] & ~tx_head_valid[p]) == '0);

    // Replay buffer occupancy, including flits picked but not yet numbered
    replay_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        WindowW'(tx_unacked[p]) + tx_pending[p] <= WindowW'(REPLAY_DEPTH));

    // Sequence numbers: new flits in order, replays inside the window
    sequence_step_a :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> tx_next_seq[p] == $past(
        tx_next_seq[p]
    ) + FAB_SEQ_W'($past(
        tx_new_flit[p]
    )));
    replay_in_window_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_replay_valid[p] |-> FAB_SEQ_W'(tx_next_seq[p] - tx_replay_seq[p] - 1'b1) < FAB_SEQ_W'(REPLAY_DEPTH));

    // Replayed flits equal the first send except for ack, nak, credits and CRC
    always_ff @(posedge clk) begin
      if (tx_out_valid[p] && (tx_out_flit[p].sb.ftype != FT_IDLE) && $past(tx_new_flit[p])) begin
        shadow[tx_out_flit[p].sb.seq] <= tx_out_flit[p];
      end
    end

    replay_equal_a :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        tx_replay_valid[p]
    ) && tx_out_valid[p] |-> (tx_out_flit[p].payload == shadow[tx_out_flit[p].sb.seq].payload) &&
        (tx_out_flit[p].sb.hdr == shadow[tx_out_flit[p].sb.seq].sb.hdr) &&
        (tx_out_flit[p].sb.ftype == shadow[tx_out_flit[p].sb.seq].sb.ftype) &&
        (tx_out_flit[p].sb.vnet == shadow[tx_out_flit[p].sb.seq].sb.vnet) &&
        (tx_out_flit[p].sb.poison == shadow[tx_out_flit[p].sb.seq].sb.poison));

    // Internal queues never overflow
    desc_room_a :
    assert property (@(posedge clk) disable iff (!rst_n) tx_desc_push[p] |-> tx_desc_ready[p]);
    read_room_a :
    assert property (@(posedge clk) disable iff (!rst_n) tx_read_push[p] |-> tx_read_ready[p]);
    stage_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_stage_write[p] |-> rx_stage_used[p] < StagePtrW'(STAGE_DEPTH));
    out_room_a :
    assert property (@(posedge clk) disable iff (!rst_n) rx_out_push[p] |-> rx_out_ready[p]);
    id_room_a :
    assert property (@(posedge clk) disable iff (!rst_n) rx_id_push[p] |-> rx_id_ready[p]);

    // A good flit with the expected sequence number is never refused
    in_order_accepted_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_check_valid[p] && (rx_crc_calc[p] == rx_crc_field[p]) && (rx_ftype[p] != FT_IDLE) &&
        (rx_seq[p] == rx_expected[p]) |-> rx_accept[p] && !rx_error[p]);
    stage_busy_c :
    cover property (@(posedge clk) disable iff (!rst_n) rx_stage_used[p] >= StagePtrW'(16));
    for (genvar v = 0; v < FAB_VNETS; v++) begin : g_queue
      // The far end keeps to the credits
      queue_room_a :
      assert property (@(posedge clk) disable iff (!rst_n) rx_queue_push[p][v] |-> rx_queue_ready[p][v]);
      pop_valid_a :
      assert property (@(posedge clk) disable iff (!rst_n) rx_head_pop[p][v] |-> rx_head_valid[p][v]);
    end

    // Data packets arrive whole
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_packet_q <= 1'b0;
      end else if (rx_accept[p]) begin
        in_packet_q <= rx_ftype[p] == FT_DHEAD;
      end
    end

    framing_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_accept[p] |-> (rx_ftype[p] == FT_DTAIL) == in_packet_q);
    // A held buffer stands behind every data packet the credits allow
    spare_covers_credit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_buffers_needed[p] <= FAB_CREDIT_W'(rx_spare_count[p]));
    spare_on_head_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_spare_take[p] |-> rx_spare_count[p] != '0);
    spare_empty_c :
    cover property (@(posedge clk) disable iff (!rst_n) rx_spare_count[p] == '0);

    // One nak per error episode
    nak_on_episode_a :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        rx_nak[p]
    ) |-> $past(
        rx_error[p] && !rx_episode[p]
    ));

    // Cover the cases the tests must reach
    credit_zero_c :
    cover property (@(posedge clk) disable iff (!rst_n) tx_head_valid[p][0] && (tx_available[p][VN_REQ] == '0));
    replay_full_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        (WindowW'(tx_unacked[p]) == WindowW'(REPLAY_DEPTH)) && rx_error[p]);
    replay_c :
    cover property (@(posedge clk) disable iff (!rst_n) tx_replay_valid[p]);
  end

  // Count each stock with its reservations in flight
  stock_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_fpl.u_pool.ahead_ht) <= LB_FPL_STOCK && int'(bnc_fpl.u_pool.ahead_uc) <= LB_FPL_STOCK);

  // Count the PutMs that wait for the HT with the PutM stock
  putm_share_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_fpl.u_pool.ahead_ht) + int'(bnc_fpl.u_pool.putm_wait_q) <= LB_FPL_STOCK);

endmodule

bind bnc_fpl bnc_fpl_chk #(
    .REPLAY_DEPTH(REPLAY_DEPTH),
    .SPARES(SPARES)
) u_bnc_fpl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .running(cfg.running),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .src_pkt(src_pkt),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_pkt(out_pkt),
    .alloc_valid(lb.alloc_valid),
    .spare_push(u_pool.spare_push),
    .stock_ht(u_pool.stock_ht_q),
    .stock_uc(u_pool.stock_uc_q),
    .err_valid(err.err_valid),
    .err_arrive(u_status.err_arrive),
    .err_taken(u_status.err_pick ? u_status.err_grant : '0),
    .err_count(u_status.err_count_q),
    .replay_pending(u_status.replay_pending_q),
    .replay_start(status_bus.replay_start),
    .fab_tx_valid(tx_valid),
    .tx_head_valid({g_port[1].u_tx.head_valid, g_port[0].u_tx.head_valid}),
    .tx_eligible({g_port[1].u_tx.eligible, g_port[0].u_tx.eligible}),
    .tx_pick({g_port[1].u_tx.pick, g_port[0].u_tx.pick}),
    .tx_grant_index({g_port[1].u_tx.grant_index, g_port[0].u_tx.grant_index}),
    .tx_pick_data({g_port[1].u_tx.pick_pkt.has_data, g_port[0].u_tx.pick_pkt.has_data}),
    .tx_available({g_port[1].u_tx.available, g_port[0].u_tx.available}),
    .tx_sent({g_port[1].u_tx.sent_q, g_port[0].u_tx.sent_q}),
    .tx_far_valid({g_port[1].u_tx.far_valid, g_port[0].u_tx.far_valid}),
    .tx_far_credit({g_port[1].u_tx.far_credit, g_port[0].u_tx.far_credit}),
    .tx_unacked({g_port[1].u_tx.unacked, g_port[0].u_tx.unacked}),
    .tx_pending({g_port[1].u_tx.pending_q, g_port[0].u_tx.pending_q}),
    .tx_new_flit({g_port[1].u_tx.new_flit, g_port[0].u_tx.new_flit}),
    .tx_next_seq({g_port[1].u_tx.next_seq_q, g_port[0].u_tx.next_seq_q}),
    .tx_replay_valid({g_port[1].u_tx.replay_valid_q, g_port[0].u_tx.replay_valid_q}),
    .tx_replay_seq({g_port[1].u_tx.replay_seq_q, g_port[0].u_tx.replay_seq_q}),
    .tx_desc_push({g_port[1].u_tx.desc_push, g_port[0].u_tx.desc_push}),
    .tx_desc_ready({g_port[1].u_tx.desc_ready, g_port[0].u_tx.desc_ready}),
    .tx_read_push({g_port[1].u_tx.read_push, g_port[0].u_tx.read_push}),
    .tx_read_ready({g_port[1].u_tx.read_ready, g_port[0].u_tx.read_ready}),
    .tx_out_flit(tx_flit),
    .tx_out_valid(tx_valid),
    .rx_accept({g_port[1].u_rx.accept, g_port[0].u_rx.accept}),
    .rx_ftype({g_port[1].u_rx.side.ftype, g_port[0].u_rx.side.ftype}),
    .rx_queue_push({g_port[1].u_rx.queue_push, g_port[0].u_rx.queue_push}),
    .rx_queue_ready({g_port[1].u_rx.queue_ready, g_port[0].u_rx.queue_ready}),
    .rx_head_valid(head_valid),
    .rx_head_pop(head_pop),
    .rx_check_valid({g_port[1].u_rx.crc_valid_q, g_port[0].u_rx.crc_valid_q}),
    .rx_crc_calc({g_port[1].u_rx.crc_calc_q, g_port[0].u_rx.crc_calc_q}),
    .rx_crc_field({g_port[1].u_rx.crc_flit_q.sb.crc, g_port[0].u_rx.crc_flit_q.sb.crc}),
    .rx_seq({g_port[1].u_rx.crc_flit_q.sb.seq, g_port[0].u_rx.crc_flit_q.sb.seq}),
    .rx_expected({g_port[1].u_rx.expected_q, g_port[0].u_rx.expected_q}),
    .rx_stage_write({g_port[1].u_rx.u_stage.stage_write, g_port[0].u_rx.u_stage.stage_write}),
    .rx_stage_used({
      g_port[1].u_rx.u_stage.stage_wptr_q - g_port[1].u_rx.u_stage.stage_rptr_q,
      g_port[0].u_rx.u_stage.stage_wptr_q - g_port[0].u_rx.u_stage.stage_rptr_q
    }),
    .rx_out_push({g_port[1].u_rx.u_stage.out_push, g_port[0].u_rx.u_stage.out_push}),
    .rx_out_ready({g_port[1].u_rx.u_stage.out_ready, g_port[0].u_rx.u_stage.out_ready}),
    .rx_id_push({g_port[1].u_rx.u_stage.id_push, g_port[0].u_rx.u_stage.id_push}),
    .rx_id_ready({g_port[1].u_rx.u_stage.id_ready, g_port[0].u_rx.u_stage.id_ready}),
    .rx_spare_take(pool_bus.spare_take),
    .rx_spare_count(pool_bus.spare_count),
    .rx_buffers_needed({g_port[1].u_rx.buffers_needed, g_port[0].u_rx.buffers_needed}),
    .rx_error({g_port[1].u_rx.error, g_port[0].u_rx.error}),
    .rx_episode({g_port[1].u_rx.episode_q, g_port[0].u_rx.episode_q}),
    .rx_nak({g_port[1].u_rx.nak_q, g_port[0].u_rx.nak_q}),
    .read_done(pool_bus.read_done),
    .read_id(pool_bus.read_id),
    .free_push(u_pool.free_push),
    .free_ready(u_pool.free_ready),
    .free_valid(lb.free_valid),
    .free_id(lb.free_id),
    .cancel_valid(lb.cancel_valid)
);
