// Uncached path checker

module bnc_ucm_chk
  import bnc_pkg::*;
  import bnc_ucm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Handshakes driven by the unit
    input logic cmp_valid,
    input logic cmp_ready,
    input logic [$bits(ucm_cmp_t)-1:0] cmp_payload,
    input sl_tag_t cmp_tag,
    input logic fab_req_valid,
    input logic fab_req_ready,
    input pkt_t fab_req_pkt,
    input logic fab_rsp_valid,
    input logic fab_rsp_ready,
    input pkt_t fab_rsp_pkt,
    input logic sock_req_valid,
    input logic sock_req_ready,
    input logic [$bits(sl_op_e)+SL_TAG_W+PA_W+SL_INFO_W+1+LB_ID_W-1:0] sock_req_payload,
    input logic lb_reserve_valid,
    input logic lb_alloc_valid,
    input logic lb_free_valid,
    input logic lb_cancel_valid,

    // Handshakes driven toward the unit
    input logic req_valid,
    input logic req_ready,
    input logic req_has_data,
    input sl_tag_t req_tag,
    input node_t req_home,
    input logic fab_rsp_in_valid,
    input logic fab_rsp_in_ready,
    input logic fab_req_in_valid,
    input logic fab_req_in_ready,
    input logic sock_rsp_valid,
    input sl_tag_t sock_rsp_tag,

    // Source state
    input logic free_found,
    input logic [UCM_SOURCE_ENTRIES-1:0] data_match,
    input logic [1:0] source_ended,
    input logic intake,
    input logic [UCM_SOURCE_IDX_W-1:0] intake_index,
    input logic send_fire,
    input logic fail_go,
    input logic [UCM_SOURCE_IDX_W-1:0] act_index,
    input node_t act_dest,
    input logic [UCM_SOURCE_ENTRIES-1:0] src_valid,
    input logic [UCM_SOURCE_ENTRIES-1:0] src_sent,
    input ucm_source_entry_t [UCM_SOURCE_ENTRIES-1:0] src_entry,
    input logic [MAX_NODES-1:0] silent,
    input logic rsp_match,
    input logic rsp_late,

    // Target state
    input logic tgt_in_valid,
    input logic tgt_s1_valid,
    input logic tgt_s2_valid,
    input logic tgt_queue_ready,
    input logic [2:0] tgt_queue_count,
    input logic [UCM_TARGET_ENTRIES-1:0] tgt_valid,
    input logic [UCM_TARGET_ENTRIES-1:0] tgt_done,
    input ucm_target_req_t [UCM_TARGET_ENTRIES-1:0] tgt_entry
);

  // Handshakes hold valid and payload until taken, and are never unknown
  property hold_p(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  property known_p(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {valid, ready}
    );
  endproperty

  cmp_hold_a :
  assert property (hold_p(cmp_valid, cmp_ready, 512'(cmp_payload)));
  fab_req_hold_a :
  assert property (hold_p(fab_req_valid, fab_req_ready, 512'(fab_req_pkt)));
  fab_rsp_hold_a :
  assert property (hold_p(fab_rsp_valid, fab_rsp_ready, 512'(fab_rsp_pkt)));
  sock_req_hold_a :
  assert property (hold_p(sock_req_valid, sock_req_ready, 512'(sock_req_payload)));

  cmp_known_a :
  assert property (known_p(cmp_valid, cmp_ready));
  fab_req_known_a :
  assert property (known_p(fab_req_valid, fab_req_ready));
  fab_rsp_known_a :
  assert property (known_p(fab_rsp_valid, fab_rsp_ready));
  sock_req_known_a :
  assert property (known_p(sock_req_valid, sock_req_ready));
  req_known_a :
  assert property (known_p(req_valid, req_ready));
  fab_rsp_in_known_a :
  assert property (known_p(fab_rsp_in_valid, fab_rsp_in_ready));
  fab_req_in_known_a :
  assert property (known_p(fab_req_in_valid, fab_req_in_ready));
  pool_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lb_reserve_valid, lb_alloc_valid, lb_free_valid, lb_cancel_valid}
  ));

  // Number the operations of each destination as they arrive, and check
  // that each is sent or failed in that order
  logic [MAX_NODES-1:0][15:0] arrived_q;
  logic [MAX_NODES-1:0][15:0] performed_q;
  logic [UCM_SOURCE_ENTRIES-1:0][15:0] number_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q   <= '0;
      performed_q <= '0;
    end else begin
      if (intake) begin
        arrived_q[req_home] <= arrived_q[req_home] + 1'b1;
        number_q[intake_index] <= arrived_q[req_home];
      end
      if (send_fire || fail_go) begin
        performed_q[act_dest] <= performed_q[act_dest] + 1'b1;
      end
    end
  end

  source_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_fire || fail_go |-> number_q[act_index] == performed_q[act_dest]);

  // The link agent hands on an operation only against a REQ credit that an
  // entry gave back, so an entry is always free, and every entry that ends
  // is reported once
  int unsigned held;

  always_comb begin
    held = 0;
    for (int e = 0; e < UCM_SOURCE_ENTRIES; e++) held += int'(src_valid[e]);
  end

  entry_for_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_has_data |-> free_found);

  // A buffer is offered only for a UcWr held without one
  buffer_for_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_has_data |-> $onehot(data_match));
  freed_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> held == $past(
      held
  ) + int'($past(
      intake
  )) - int'($past(
      source_ended
  )));

  // At most one operation is sent to each destination, and none to a silent one
  logic [UCM_SOURCE_ENTRIES-1:0][UCM_SOURCE_ENTRIES-1:0] same_sent;
  int unsigned reads_sent;

  always_comb begin
    reads_sent = 0;
    for (int e = 0; e < UCM_SOURCE_ENTRIES; e++) begin
      if (src_valid[e] && src_sent[e] && src_entry[e].kind == UCM_READ) reads_sent++;
      for (int j = 0; j < UCM_SOURCE_ENTRIES; j++) begin
        same_sent[e][j] = e != j && src_valid[e] && src_sent[e] && src_valid[j] && src_sent[j]
            && src_entry[e].dest == src_entry[j].dest;
      end
    end
  end

  one_per_destination_a :
  assert property (@(posedge clk) disable iff (!rst_n) same_sent == '0);
  not_to_silent_a :
  assert property (@(posedge clk) disable iff (!rst_n) send_fire |-> !silent[act_dest]);
  read_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) reads_sent <= UCM_SOURCE_READS);
  packet_destination_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fab_req_valid |-> fab_req_pkt.hdr.dst == act_dest);

  // Every answer belongs to a sent operation or to a silent destination
  answer_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) fab_rsp_in_valid |-> rsp_match || rsp_late);

  // Each socket operation gets exactly one completion
  logic [(1<<SL_TAG_W)-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (cmp_valid && cmp_ready) owed_q[cmp_tag] <= 1'b0;
      if (req_valid && req_ready && !req_has_data) owed_q[req_tag] <= 1'b1;
    end
  end

  tag_fresh_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready && !req_has_data |-> !owed_q[req_tag]);
  completion_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid && cmp_ready |-> owed_q[cmp_tag]);

  // The target's socket answers only what it was asked, and one read is
  // open at a time
  logic [SL_TAG_W-1:0] rsp_offset;
  int unsigned tgt_reads;

  assign rsp_offset = sock_rsp_tag - SL_TAG_W'(UCM_TAG_BASE);

  always_comb begin
    tgt_reads = 0;
    for (int e = 0; e < UCM_TARGET_ENTRIES; e++) begin
      if (tgt_valid[e] && tgt_entry[e].kind == UCM_READ) tgt_reads++;
    end
  end

  socket_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sock_rsp_valid |-> rsp_offset < UCM_TARGET_ENTRIES
          && tgt_valid[rsp_offset[UCM_TARGET_IDX_W-1:0]]
          && !tgt_done[rsp_offset[UCM_TARGET_IDX_W-1:0]]);
  target_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_reads <= 1);

  // A request in the intake register or a map stage always has its place in
  // the target queue, so none is dropped at the queue
  localparam int unsigned TargetQueueDepth = 4;

  target_stage_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(tgt_queue_count) + int'(tgt_in_valid) + int'(tgt_s1_valid) + int'(tgt_s2_valid)
          <= TargetQueueDepth);
  target_queue_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) tgt_s2_valid |-> tgt_queue_ready);

  // Hold one reservation request per side at a time
  reserve_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ucm.u_reserve.sent_valid && bnc_ucm.u_reserve.answer_valid |->
      bnc_ucm.u_reserve.sent_tag != bnc_ucm.u_reserve.answer_tag);

  // A completion with data or an error is loaded only while the link agent
  // reports room for it
  cmp_data_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(bnc_ucm.u_src.out_load && (bnc_ucm.u_src.cmp_go || bnc_ucm.u_src.post_head_valid))
      && (bnc_ucm.cmp.has_data || bnc_ucm.cmp.error) |-> $past(bnc_ucm.cmp.data_room));

endmodule

bind bnc_ucm bnc_ucm_chk u_bnc_ucm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_valid(cmp.valid),
    .cmp_ready(cmp.ready),
    .cmp_payload(u_src.out_q),
    .cmp_tag(cmp.tag),
    .fab_req_valid(fab_req.valid),
    .fab_req_ready(fab_req.ready),
    .fab_req_pkt(fab_req.pkt),
    .fab_rsp_valid(fab_rsp.valid),
    .fab_rsp_ready(fab_rsp.ready),
    .fab_rsp_pkt(fab_rsp.pkt),
    .sock_req_valid(sock.req_valid),
    .sock_req_ready(sock.req_ready),
    .sock_req_payload({
      sock.req_opcode,
      sock.req_tag,
      sock.req_addr,
      sock.req_info,
      sock.req_has_data,
      sock.req_buffer
    }),
    .lb_reserve_valid(lb.reserve_valid),
    .lb_alloc_valid(lb.alloc_valid),
    .lb_free_valid(lb.free_valid),
    .lb_cancel_valid(lb.cancel_valid),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req_has_data(req.has_data),
    .req_tag(req.tag),
    .req_home(req.home),
    .fab_rsp_in_valid(fab_rsp_in.valid),
    .fab_rsp_in_ready(fab_rsp_in.ready),
    .fab_req_in_valid(fab_req_in.valid),
    .fab_req_in_ready(fab_req_in.ready),
    .sock_rsp_valid(sock.rsp_valid),
    .sock_rsp_tag(sock.rsp_tag),
    .free_found(u_src.free_found),
    .data_match(u_src.data_match),
    .source_ended(u_src.ended),
    .intake(u_src.intake),
    .intake_index(u_src.free_index),
    .send_fire(u_src.send_fire),
    .fail_go(u_src.fail_go),
    .act_index(u_src.act_index_q),
    .act_dest(u_src.act_entry.dest),
    .src_valid(u_src.valid_q),
    .src_sent(u_src.sent_q),
    .src_entry(u_src.entry_q),
    .silent(u_src.silent_q),
    .rsp_match(u_src.rsp_match),
    .rsp_late(u_src.rsp_late),
    .tgt_in_valid(u_tgt.in_valid_q),
    .tgt_s1_valid(u_tgt.s1_valid_q),
    .tgt_s2_valid(u_tgt.s2_valid_q),
    .tgt_queue_ready(u_tgt.queue_in_ready),
    .tgt_queue_count(u_tgt.queue_count),
    .tgt_valid(u_tgt.table_valid_q),
    .tgt_done(u_tgt.table_done_q),
    .tgt_entry(u_tgt.table_q)
);
