// Incoming snoop engine checker

module bnc_ise_chk
  import bnc_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int unsigned Entries = 16;

  // Job and probe result codes of the engine
  localparam int JobFwdOwn = 1;
  localparam int JobInv = 2;
  localparam int ResultMiss = 0;

  // Engine states read by the checks
  localparam int Mark = 1;
  localparam int MarkWait = 2;
  localparam int Unmark = 15;
  localparam int DirWait = 19;

  // Track, per entry, the directory mark answer, a probe miss, the answer to
  // the unmark that ends the job and the first response sent
  logic       [Entries-1:0] marked_q;
  logic       [Entries-1:0] probe_missed_q;
  logic       [Entries-1:0] dir_done_q;
  logic       [Entries-1:0] responded_q;
  // Jobs between their mark and their unmark or first response
  logic       [Entries-1:0] holds_mark_q;
  line_addr_t               job_line       [Entries];

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    logic answered;
    logic sends;
    logic marks;
    logic unmarks;
    logic line_held;

    assign answered = bnc_ise.u_arb.rr_answer && (int'(bnc_ise.u_arb.rr_idx) == e);
    assign sends = bnc_ise.send_fire && bnc_ise.send_onehot[e];
    assign marks = bnc_ise.entry_bus.rld_fire[e] && (int'(bnc_ise.state_q[e]) == Mark);
    assign unmarks = bnc_ise.entry_bus.rld_fire[e] && (int'(bnc_ise.state_q[e]) == Unmark);
    assign job_line[e] = line_of(bnc_ise.hdr_q[e].addr);

    always_ff @(posedge clk) begin
      if (!rst_n || !bnc_ise.valid_q[e] || unmarks || sends) begin
        holds_mark_q[e] <= 1'b0;
      end else if (marks) begin
        holds_mark_q[e] <= 1'b1;
      end
    end

    // Find another job of this entry's line that holds the mark
    always_comb begin
      line_held = 1'b0;
      for (int other = 0; other < Entries; other++) begin
        if ((other != e) && holds_mark_q[other] && bnc_ise.valid_q[other] &&
            (job_line[other] == job_line[e])) begin
          line_held = 1'b1;
        end
      end
    end

    // The mark is one bit per way, so one job of a line at a time may hold
    // it. A parked job hands it to the job of its released forward.
    a_one_mark_holder :
    assert property (@(posedge clk) disable iff (!rst_n) marks || unmarks |-> !line_held);

    always_ff @(posedge clk) begin
      if (!rst_n || !bnc_ise.valid_q[e]) begin
        marked_q[e]       <= 1'b0;
        probe_missed_q[e] <= 1'b0;
        dir_done_q[e]     <= 1'b0;
        responded_q[e]    <= 1'b0;
      end else begin
        if (answered && (int'(bnc_ise.state_q[e]) == MarkWait)) begin
          marked_q[e] <= 1'b1;
        end
        if (answered && (int'(bnc_ise.state_q[e]) == DirWait)) begin
          dir_done_q[e] <= 1'b1;
        end
        if (sends) begin
          responded_q[e] <= 1'b1;
        end
        if (bnc_ise.probe.result_valid && (int'(bnc_ise.probe_owner_q) == e) &&
            (int'(bnc_ise.probe.result) == ResultMiss)) begin
          probe_missed_q[e] <= 1'b1;
        end
      end
    end

    // A forward snoops the socket only after its mark and a probe miss, so
    // writeback and recall entries are always matched first
    a_forward_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_ise.u_arb.snoop_fire && (int'(bnc_ise.u_arb.snoop_sel) == e) &&
        (int'(bnc_ise.job_q[e]) <= JobFwdOwn)
        |-> marked_q[e] && probe_missed_q[e]);

    // A job whose mark hit has written the directory and had its unmark
    // answered before any response leaves, and touches the directory no
    // more, because the responses let the line be granted again
    a_dir_before_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        sends && bnc_ise.rld_hit_q[e] |-> dir_done_q[e]);

    a_no_dir_after_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_ise.entry_bus.rld_fire[e] |-> !responded_q[e]);

    // A snoop answered with data writes only a buffer of the entry's own,
    // except an Inv's, whose tag asks for the data to be dropped
    a_snoop_buffer_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_ise.u_arb.snoop_fire && (int'(bnc_ise.u_arb.snoop_sel) == e) &&
        (int'(bnc_ise.job_q[e]) <= JobFwdOwn)
        |-> bnc_ise.buf_own_q[e] && !bnc_ise.sock.req_tag[SL_SNOOP_DROP_BIT]);

    a_inv_snoop_drops :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_ise.u_arb.snoop_fire && (int'(bnc_ise.u_arb.snoop_sel) == e) &&
        (int'(bnc_ise.job_q[e]) == JobInv)
        |-> bnc_ise.sock.req_tag[SL_SNOOP_DROP_BIT]);

    // A lent buffer carries at most two unread packets
    a_unread_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bnc_ise.unread_q[e] <= 2'd2);

    // An Inv snoops only after its mark
    a_inv_marked :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_ise.u_arb.snoop_fire && (int'(bnc_ise.u_arb.snoop_sel) == e) && (int'(bnc_ise.job_q[e]) == JobInv)
        |-> marked_q[e]);
  end

  // Handshakes hold until taken
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.fab_rsp_out.valid && !bnc_ise.fab_rsp_out.ready
      |=> bnc_ise.fab_rsp_out.valid && $stable(
      bnc_ise.fab_rsp_out.pkt
  ));

  a_snoop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.sock.req_valid && !bnc_ise.sock.req_ready
      |=> bnc_ise.sock.req_valid && $stable(
      bnc_ise.sock.req_tag
  ));

  a_probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.probe.probe_valid && !bnc_ise.probe.probe_ready
      |=> bnc_ise.probe.probe_valid && $stable(
      bnc_ise.probe.probe_hdr
  ));

  a_recall_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.recall.rsp_valid && !bnc_ise.recall.rsp_ready
      |=> bnc_ise.recall.rsp_valid && $stable(
      bnc_ise.recall.rsp_tag
  ));

  // One probe at a time, answered in order
  a_one_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.probe_busy_q |-> !bnc_ise.probe.probe_valid);

  // A CompAck query in its register, and its answer, belong to an entry
  // that waits for that answer
  localparam int CatWait = 7;

  a_cat_query_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.u_arb.cat_query_q
      |-> bnc_ise.valid_q[bnc_ise.u_arb.cat_sent_q]
          && int'(bnc_ise.state_q[bnc_ise.u_arb.cat_sent_q]) == CatWait
          && bnc_ise.u_arb.cat_line_q == line_of(
      bnc_ise.hdr_q[bnc_ise.u_arb.cat_sent_q].addr
  ));

  a_cat_answer_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.cat.result_valid
      |-> bnc_ise.valid_q[bnc_ise.u_arb.cat_owner_q]
          && int'(bnc_ise.state_q[bnc_ise.u_arb.cat_owner_q]) == CatWait);

  // One query open at a time
  a_cat_one_query :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.u_arb.cat_query_q |=> !bnc_ise.u_arb.cat_query_q);

  // Nothing is accepted in reset
  a_no_accept_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !bnc_ise.fab_fwd.ready && !bnc_ise.recall.req_ready && !bnc_ise.probe.release_ready);

  // A registered free flag always has an entry for the pick to find
  a_ready_finds_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!bnc_ise.ready_found_q || bnc_ise.free_found) &&
      (!bnc_ise.ready_any_found_q || bnc_ise.free_any_found));

  // Hold one reservation request per entry at a time
  a_reserve_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnc_ise.u_arb.reserve_sent_valid && bnc_ise.u_arb.reserve_answer_valid |->
      bnc_ise.u_arb.reserve_sent_idx != bnc_ise.u_arb.reserve_answer_idx);

endmodule

bind bnc_ise bnc_ise_chk u_bnc_ise_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
