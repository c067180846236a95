// Socket link agent checker

module bnc_sla_chk
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // Socket link
    input logic sl_rx_valid,
    // Only the completions of received flits are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input sl_flit_t sl_rx_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sl_tx_valid,
    input sl_flit_t sl_tx_flit,

    // Handshakes driven by the link agent
    input logic rrt_req_valid,
    input logic rrt_req_take,
    input logic [$bits(sla_disp_t)-1:0] rrt_req_payload,
    input logic ucm_req_valid,
    input logic ucm_req_ready,
    input logic [$bits(sl_op_e)+SL_TAG_W+PA_W+NODE_W+SL_INFO_W+1+LB_ID_W-1:0] ucm_req_payload,
    input logic snp_req_valid,
    input logic snp_req_ready,
    input sla_snp_t snp_req_payload,
    input logic ht_rsp_valid,
    input logic ht_rsp_ready,
    input sla_rsp_t ht_rsp_payload,
    input logic ise_rsp_valid,
    input logic ise_rsp_ready,
    input sla_rsp_t ise_rsp_payload,
    input logic wr_valid,
    input logic wr_ready,
    input lb_id_t wr_id,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input lb_id_t rd_req_id,

    // Handshakes driven toward the link agent
    input logic rrt_cmp_valid,
    input logic rrt_cmp_ready,
    input sla_cmp_t rrt_cmp_payload,
    input logic ucm_cmp_valid,
    input logic ucm_cmp_ready,
    input sla_cmp_t ucm_cmp_payload,
    input logic ht_req_valid,
    input logic ht_req_ready,
    input sla_ht_t ht_req_payload,
    input logic snp_rsp_valid,
    input logic snp_rsp_ready,
    input sla_ht_t snp_rsp_payload,
    input logic ise_req_valid,
    input logic ise_req_ready,
    input sla_snp_t ise_req_payload,
    input logic rd_rsp_valid,
    input logic rd_rsp_ready,

    // Credits on the transmit side
    input sla_credit_count_t credit_req,
    input sla_credit_count_t credit_snp,
    input sla_credit_count_t credit_rsp,
    input sla_credit_count_t credit_dat,
    input sl_credit_t credit_in,
    input sla_credit_count_t used_req,
    input sla_credit_count_t used_snp,
    input sla_credit_count_t used_rsp,
    input logic data_send,

    // Credits on the receive side
    input logic [4:0] owe_req,
    input logic [4:0] owe_snp,
    input logic [4:0] owe_rsp,
    input logic [4:0] owe_dat,

    // Queues guarded by credits
    input logic [$clog2(SLA_REQ_DEPTH+1)-1:0] req_count,
    input logic [SL_MSG_SLOTS-1:0] req_push,
    input logic [$clog2(SLA_SNP_DEPTH+1)-1:0] snp_count,
    input logic [SL_MSG_SLOTS-1:0] snp_push,
    input logic snp_arriving,
    input logic [$clog2(SLA_RSP_DEPTH+1)-1:0] ht_msg_count,
    input logic [SL_MSG_SLOTS-1:0] ht_msg_push,
    input logic [$clog2(SLA_RSP_DEPTH+1)-1:0] ise_msg_count,
    input logic [SL_MSG_SLOTS-1:0] ise_msg_push,
    input logic [$clog2(SLA_REQ_DEPTH+1)-1:0] order_count,
    input logic [SL_MSG_SLOTS-1:0] order_push,
    input logic dat_push,
    input logic dat_in_ready,
    input logic wbuf_push,
    input logic wbuf_in_ready,
    input logic first_push,
    input logic first_in_ready,
    input logic line_push,
    input logic line_in_ready,
    input logic werr_push,
    input logic werr_in_ready,
    input logic [2:0] disp_push,
    input logic [2:0] disp_in_ready,
    input logic beat_push,
    input logic beat_in_ready,
    input logic order_pop,
    input logic order_valid,
    input logic pending_push,
    input logic pending_in_ready,

    // Write buffer stock
    input logic [1:0] stock_push,
    input logic [1:0] stock_in_ready,
    input logic [1:0] stock_valid,
    input logic [1:0][$clog2(SLA_STOCK+1)-1:0] stock_count,
    input logic [4:0] req_held,
    input logic [1:0][4:0] write_waiting,
    input logic write_first_beat,
    input logic write_later_beat,
    input logic [0:0] write_class,
    input lb_class_e later_class,

    // Map pipeline
    input logic amap_result_valid,
    input logic map_stage2_valid,

    // CompAck table
    input logic cat_insert_valid,
    input logic cat_full,
    input logic [SL_MSG_SLOTS-1:0] ack_valid,
    input logic [SL_MSG_SLOTS-1:0] ack_hit,
    input logic [SLA_CAT_ENTRIES-1:0] cat_valid,
    input sl_tag_t [SLA_CAT_ENTRIES-1:0] cat_tag,
    input line_addr_t [SLA_CAT_ENTRIES-1:0] cat_line,
    input logic [SLA_CAT_ENTRIES-1:0] cat_clear,
    input sl_tag_t [SL_MSG_SLOTS-1:0] ack_tag,
    input logic [SLA_CAT_ENTRIES-1:0] cat_started,
    input logic [SLA_CAT_ENTRIES-1:0] cat_use_once,
    input logic ise_fire,
    input pa_t ise_addr,
    input logic snoop_placed,
    input line_addr_t snoop_placed_line,
    input logic [SLA_CAT_WAITS-1:0] cat_wait_valid,
    input line_addr_t [SLA_CAT_WAITS-1:0] cat_wait_line,
    input logic [SLA_CAT_WAITS-1:0] cat_wait_use_once,

    // Flit packer
    input logic [SLA_CANDIDATES-1:0] pack_wanted,
    input logic [SLA_CANDIDATES-1:0] pack_placed,
    input sl_chan_e [SLA_CANDIDATES-1:0] pack_channel,
    input sl_msg_t [SL_MSG_SLOTS-1:0] pack_slot,
    input logic [SLA_HT_TAGS-1:0] owed,
    input logic [SLA_HT_TAGS-1:0] held_groups,
    input logic held_ack_valid,
    input logic [SLA_HT_TAG_W-1:0] held_ack_index,
    input logic [$clog2(SLA_HT_TAGS+1)-1:0] owed_count,
    input logic ack_queue_ready,

    // Error reports waiting
    input logic [2:0] err_arrive,
    input logic [2:0] err_taken,
    input logic [2:0][15:0] err_count
);

  localparam int unsigned CreditMax = SLA_SOCKET_CREDIT_MAX;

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

  // A WbMtoI or Evict may take the RRT port from a read not yet taken
  sla_disp_t rrt_req_offer;

  assign rrt_req_offer = rrt_req_payload;

  rrt_req_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrt_req_valid && !rrt_req_take |=> rrt_req_valid && ($stable(rrt_req_payload)
      || ($past(sla_is_acked(rrt_req_offer.req.opcode))
      && rrt_req_offer.req.opcode inside {SL_WB_MTOI, SL_EVICT})));
  ucm_req_hold_a :
  assert property (hold_p(ucm_req_valid, ucm_req_ready, 512'(ucm_req_payload)));
  snp_req_hold_a :
  assert property (hold_p(snp_req_valid, snp_req_ready, 512'(snp_req_payload)));
  ht_rsp_hold_a :
  assert property (hold_p(ht_rsp_valid, ht_rsp_ready, 512'(ht_rsp_payload)));
  ise_rsp_hold_a :
  assert property (hold_p(ise_rsp_valid, ise_rsp_ready, 512'(ise_rsp_payload)));
  wr_hold_a :
  assert property (hold_p(wr_valid, wr_ready, 512'(wr_id)));
  rd_req_hold_a :
  assert property (hold_p(rd_req_valid, rd_req_ready, 512'(rd_req_id)));
  // An Inv that reaches the entry may turn the offered shared grant into a
  // use-once grant, so the state alone may drop from S to I
  function automatic sla_cmp_t cmp_with_state(input sla_cmp_t cmp, input mesi_e state);
    sla_cmp_t changed;
    changed = cmp;
    changed.state = state;
    return changed;
  endfunction

  rrt_cmp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrt_cmp_valid && !rrt_cmp_ready |=> rrt_cmp_valid && ($stable(rrt_cmp_payload)
      || ($past(rrt_cmp_payload.state) == MESI_S && rrt_cmp_payload.state == MESI_I
      && rrt_cmp_payload == cmp_with_state($past(rrt_cmp_payload), MESI_I))));
  ucm_cmp_hold_a :
  assert property (hold_p(ucm_cmp_valid, ucm_cmp_ready, 512'(ucm_cmp_payload)));
  ht_req_hold_a :
  assert property (hold_p(ht_req_valid, ht_req_ready, 512'(ht_req_payload)));
  snp_rsp_hold_a :
  assert property (hold_p(snp_rsp_valid, snp_rsp_ready, 512'(snp_rsp_payload)));
  ise_req_hold_a :
  assert property (hold_p(ise_req_valid, ise_req_ready, 512'(ise_req_payload)));
  rd_rsp_hold_a :
  assert property (hold_p(rd_rsp_valid, rd_rsp_ready, 512'(0)));

  rrt_req_known_a :
  assert property (known_p(rrt_req_valid, rrt_req_take));
  ucm_req_known_a :
  assert property (known_p(ucm_req_valid, ucm_req_ready));
  snp_req_known_a :
  assert property (known_p(snp_req_valid, snp_req_ready));
  ht_rsp_known_a :
  assert property (known_p(ht_rsp_valid, ht_rsp_ready));
  ise_rsp_known_a :
  assert property (known_p(ise_rsp_valid, ise_rsp_ready));
  wr_known_a :
  assert property (known_p(wr_valid, wr_ready));
  rd_req_known_a :
  assert property (known_p(rd_req_valid, rd_req_ready));
  rrt_cmp_known_a :
  assert property (known_p(rrt_cmp_valid, rrt_cmp_ready));
  ucm_cmp_known_a :
  assert property (known_p(ucm_cmp_valid, ucm_cmp_ready));
  ht_req_known_a :
  assert property (known_p(ht_req_valid, ht_req_ready));
  snp_rsp_known_a :
  assert property (known_p(snp_rsp_valid, snp_rsp_ready));
  ise_req_known_a :
  assert property (known_p(ise_req_valid, ise_req_ready));
  rd_rsp_known_a :
  assert property (known_p(rd_rsp_valid, rd_rsp_ready));
  tx_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sl_tx_valid));
  tx_flit_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) sl_tx_valid |-> !$isunknown(sl_tx_flit));

  // Nothing leaves during reset or on the first cycle after it
  tx_quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !sl_tx_valid);

  // No credit is offered before running
  no_early_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running |=> !sl_tx_valid || sl_tx_flit.credit == '0);

  // The socket's credits never go negative or past the counter
  req_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) used_req <= credit_req);
  snp_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) used_snp <= credit_snp);
  rsp_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) used_rsp <= credit_rsp);
  dat_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) data_send |-> credit_dat != '0);
  credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(credit_req) + int'(credit_in.req) <= int'(CreditMax)
      && int'(credit_snp) + int'(credit_in.snp) <= int'(CreditMax)
      && int'(credit_rsp) + int'(credit_in.rsp) <= int'(CreditMax)
      && int'(credit_dat) + int'(credit_in.dat) <= int'(CreditMax));

  // Credits owed to the socket stay within the buffers
  owe_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      owe_req <= 5'(SLA_REQ_DEPTH) && owe_snp <= 5'(SLA_SNP_DEPTH)
      && owe_rsp <= 5'(SLA_RSP_DEPTH) && owe_dat <= 5'(SLA_DAT_DEPTH));

  // The socket sends only against credits offered to it
  int held_req;
  int held_snp;
  int held_rsp;
  int held_dat;
  int sent_req;
  int sent_snp;
  int sent_rsp;

  always_comb begin
    sent_req = 0;
    sent_snp = 0;
    sent_rsp = 0;
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      if (sl_rx_valid && sl_rx_flit.msg[slot].valid) begin
        case (sl_chan_of(
            sl_rx_flit.msg[slot].opcode
        ))
          SL_CH_REQ: sent_req++;
          SL_CH_SNP: sent_snp++;
          default:   sent_rsp++;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_req <= 0;
      held_snp <= 0;
      held_rsp <= 0;
      held_dat <= 0;
    end else begin
      held_req <= held_req - sent_req + (sl_tx_valid ? int'(sl_tx_flit.credit.req) : 0);
      held_snp <= held_snp - sent_snp + (sl_tx_valid ? int'(sl_tx_flit.credit.snp) : 0);
      held_rsp <= held_rsp - sent_rsp + (sl_tx_valid ? int'(sl_tx_flit.credit.rsp) : 0);
      held_dat <= held_dat - ((sl_rx_valid && sl_rx_flit.dat.valid) ? 1 : 0)
          + (sl_tx_valid ? int'(sl_tx_flit.credit.dat) : 0);
    end
  end

  socket_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_req <= held_req && sent_snp <= held_snp && sent_rsp <= held_rsp
      && (!(sl_rx_valid && sl_rx_flit.dat.valid) || held_dat > 0));
  offer_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_req <= int'(SLA_REQ_DEPTH) && held_snp <= int'(SLA_SNP_DEPTH)
      && held_rsp <= int'(SLA_RSP_DEPTH) && held_dat <= int'(SLA_DAT_DEPTH));

  // Queues guarded by credits never overflow
  req_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(req_count) + $countones(
      req_push
  ) <= int'(SLA_REQ_DEPTH));
  snp_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(snp_count) + $countones(
      snp_push
  ) <= int'(SLA_SNP_DEPTH));
  // The home tracker hears of a snoop in the cycle it sits in the input flop
  snp_arriving_a :
  assert property (@(posedge clk) disable iff (!rst_n) snp_arriving == (snp_push != '0));

  ht_msg_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ht_msg_count) + $countones(
      ht_msg_push
  ) <= int'(SLA_RSP_DEPTH));
  ise_msg_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ise_msg_count) + $countones(
      ise_msg_push
  ) <= int'(SLA_RSP_DEPTH));
  order_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(order_count) + $countones(
      order_push
  ) <= int'(SLA_REQ_DEPTH));
  dat_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) dat_push |-> dat_in_ready);
  wbuf_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_push |-> wbuf_in_ready);
  first_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) first_push |-> first_in_ready);
  line_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> line_in_ready);
  werr_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) werr_push |-> werr_in_ready);
  disp_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) (disp_push & ~disp_in_ready) == '0);
  beat_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_in_ready);
  pending_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending_push |-> pending_in_ready);
  for (genvar cls = 0; cls < 2; cls++) begin : g_stock
    stock_queue_a :
    assert property (@(posedge clk) disable iff (!rst_n) stock_push[cls] |-> stock_in_ready[cls]);

    // Each stock covers every REQ credit the socket may hold and every write
    // still waiting for its first beat
    stock_cover_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(req_held) + int'(write_waiting[cls]) <= int'(stock_count[cls]));
    socket_cover_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_req + int'(write_waiting[cls]) <= int'(stock_count[cls]));
  end

  // The first beat of a write always finds its buffer, and a second beat
  // only ever follows a WbMtoI, because a UcWr carries one beat
  write_buffer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_first_beat |-> order_valid && stock_valid[write_class]);
  write_later_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_later_beat |-> later_class == LB_CLS_RRT);

  // Write data always finds its request
  write_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> order_valid);

  // The map answers each lookup two cycles later
  map_result_a :
  assert property (@(posedge clk) disable iff (!rst_n) amap_result_valid == map_stage2_valid);

  // CompAck table never overflows, and every CompAck finds its completion
  cat_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) cat_insert_valid |-> !cat_full);
  cat_ack_a :
  assert property (@(posedge clk) disable iff (!rst_n) (ack_valid & ~ack_hit) == '0);

  // Each tag is in the table at most once, so a CompAck clears one entry
  for (genvar slot = 0; slot < SL_MSG_SLOTS; slot++) begin : g_ack
    logic [SLA_CAT_ENTRIES-1:0] tag_match;

    always_comb begin
      for (int entry = 0; entry < SLA_CAT_ENTRIES; entry++) begin
        tag_match[entry] = cat_valid[entry] && cat_tag[entry] == ack_tag[slot];
      end
    end

    cat_unique_a :
    assert property (@(posedge clk) disable iff (!rst_n) ack_valid[slot] |-> $onehot0(tag_match));
  end
  cat_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      cat_clear
  ) <= $countones(
      ack_valid
  ));

  // No snoop leaves behind a completion of its line that has not been
  // acknowledged
  logic snoop_hits_sent;

  always_comb begin
    snoop_hits_sent = 1'b0;
    for (int entry = 0; entry < SLA_CAT_ENTRIES; entry++) begin
      if (cat_valid[entry] && cat_started[entry] && cat_line[entry] == snoop_placed_line) begin
        snoop_hits_sent = 1'b1;
      end
    end
  end

  snoop_after_ack_a :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_placed |-> !snoop_hits_sent);

  // A snoop is taken only while every completion of its line still queued
  // grants no copy, in the table and in the input queues
  line_addr_t snoop_line;
  logic snoop_hits_table;
  logic snoop_hits_queue;

  assign snoop_line = line_of(ise_addr);

  always_comb begin
    snoop_hits_table = 1'b0;
    for (int entry = 0; entry < SLA_CAT_ENTRIES; entry++) begin
      if (cat_valid[entry] && !cat_started[entry] && !cat_use_once[entry]
          && cat_line[entry] == snoop_line) begin
        snoop_hits_table = 1'b1;
      end
    end
    snoop_hits_queue = 1'b0;
    for (int index = 0; index < SLA_CAT_WAITS; index++) begin
      if (cat_wait_valid[index] && !cat_wait_use_once[index]
          && cat_wait_line[index] == snoop_line) begin
        snoop_hits_queue = 1'b1;
      end
    end
  end

  snoop_passes_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) ise_fire |-> !snoop_hits_table);

  snoop_after_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n) ise_fire |-> !snoop_hits_queue);

  // Age each CompAck owed to the socket, from the flit that brings the
  // completion to the flit that carries the CompAck, in cycles with RSP credit
  logic [SLA_HT_TAGS-1:0] read_out_q;
  logic [SLA_HT_TAGS-1:0] ack_due_q;
  int unsigned ack_age_q[SLA_HT_TAGS];
  int unsigned ack_age_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out_q <= '0;
      ack_due_q  <= '0;
      for (int tag = 0; tag < SLA_HT_TAGS; tag++) ack_age_q[tag] <= 0;
    end else begin
      logic [SLA_HT_TAGS-1:0] due;
      due = ack_due_q;

      // Age what is due
      for (int tag = 0; tag < SLA_HT_TAGS; tag++) begin
        if (due[tag] && credit_rsp != '0) ack_age_q[tag] <= ack_age_q[tag] + 1;
      end

      // Note the controller's reads as they leave, and their CompAcks
      if (sl_tx_valid) begin
        for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
          sl_msg_t message;
          message = sl_tx_flit.msg[slot];
          if (message.valid && int'(message.tag) < SLA_HT_TAGS) begin
            if (sl_chan_of(message.opcode) == SL_CH_REQ) begin
              read_out_q[message.tag[SLA_HT_TAG_W-1:0]] <= sla_is_acked(message.opcode);
            end
            if (message.opcode == SL_COMP_ACK) due[message.tag[SLA_HT_TAG_W-1:0]] = 1'b0;
          end
        end
      end

      // Start the count at a completion from the socket
      if (sl_rx_valid) begin
        for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
          sl_msg_t message;
          message = sl_rx_flit.msg[slot];
          if (message.valid && message.opcode == SL_CMP && int'(message.tag) < SLA_HT_TAGS
              && read_out_q[message.tag[SLA_HT_TAG_W-1:0]]) begin
            due[message.tag[SLA_HT_TAG_W-1:0]] = 1'b1;
            ack_age_q[message.tag[SLA_HT_TAG_W-1:0]] <= 0;
          end
        end
        if (sl_rx_flit.dat.valid && sl_rx_flit.dat.opcode == SL_DAT_CMP
            && sl_rx_flit.dat.beat == BEAT_IDX_W'(BEATS_PER_LINE - 1)
            && int'(sl_rx_flit.dat.tag) < SLA_HT_TAGS
            && read_out_q[sl_rx_flit.dat.tag[SLA_HT_TAG_W-1:0]]) begin
          due[sl_rx_flit.dat.tag[SLA_HT_TAG_W-1:0]] = 1'b1;
          ack_age_q[sl_rx_flit.dat.tag[SLA_HT_TAG_W-1:0]] <= 0;
        end
      end
      ack_due_q <= due;
    end
  end

  always_comb begin
    ack_age_max = 0;
    for (int tag = 0; tag < SLA_HT_TAGS; tag++) begin
      if (ack_due_q[tag] && ack_age_q[tag] > ack_age_max) ack_age_max = ack_age_q[tag];
    end
  end

  compack_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) ack_age_max <= SL_FIRST_RSP_BOUND);

  // The held CompAcks have left the owed tags, so no tag is sent twice, and
  // each stage holds a CompAck a cycle after the stage before it has one
  ack_held_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_ack_valid |-> !owed[held_ack_index] && !held_groups[held_ack_index]);
  group_held_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) (held_groups & owed) == '0);
  group_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) owed != '0 |=> held_groups != '0);
  ack_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) held_groups != '0 |=> held_ack_valid);

  // Holding back DAT credit keeps the owed CompAcks within the CompAck queue,
  // for a socket that completes reads with data as the interface requires
  ack_owed_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) owed_count <= SLA_ACK_DEPTH);
  ack_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) held_ack_valid |-> ack_queue_ready);

  // Slots fill from the first with no gap, one per placed candidate
  logic [SL_MSG_SLOTS-1:0] slot_used;
  int slot_count;
  int placed_count;

  always_comb begin
    for (int index = 0; index < SL_MSG_SLOTS; index++) begin
      slot_used[index] = pack_slot[index].valid;
    end
    slot_count   = $countones(slot_used);
    placed_count = $countones(pack_placed);
  end

  slot_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) slot_count == placed_count);
  slot_packed_a :
  assert property (@(posedge clk) disable iff (!rst_n) ((slot_used + 1'b1) & slot_used) == '0);
  placed_wanted_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pack_placed & ~pack_wanted) == '0);

  // A wanted candidate is left out only when the slots are full or its
  // channel has no credit left after this flit
  for (genvar index = 0; index < SLA_CANDIDATES; index++) begin : g_cand
    logic credit_left;

    always_comb begin
      case (pack_channel[index])
        SL_CH_REQ: credit_left = used_req < credit_req;
        SL_CH_SNP: credit_left = used_snp < credit_snp;
        default:   credit_left = used_rsp < credit_rsp;
      endcase
    end

    left_out_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        pack_wanted[index] && !pack_placed[index]
        |-> placed_count == SL_MSG_SLOTS || !credit_left);
  end

  // Every error is counted: none arrives on a full count
  for (genvar e = 0; e < 3; e++) begin : g_err
    err_not_lost_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        err_arrive[e] && !err_taken[e] |-> err_count[e] != '1);
  end

  // Tags of the controller's own transactions fit their tables
  ht_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ht_req_valid |-> int'(ht_req_payload.tag) < int'(SLA_HT_TAGS));
  ise_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ise_req_valid |-> ise_req_payload.tag[SL_TAG_W-1:SLA_ISE_TAG_W] == 4'b1000);

  // Count each stock with its reservations in flight
  for (genvar cls = 0; cls < 2; cls++) begin : g_stock_ahead
    stock_ahead_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(bnc_sla.u_rx.u_data.u_stock.stock_count[cls]) +
        int'(bnc_sla.u_rx.u_data.u_stock.reserved_q[cls]) +
        int'(bnc_sla.u_rx.u_data.u_stock.reserve_sent_valid &&
             bnc_sla.u_rx.u_data.u_stock.reserve_sent_uc == cls[0]) +
        int'(bnc_sla.u_rx.u_data.u_stock.reserve_answer_valid &&
             bnc_sla.u_rx.u_data.u_stock.reserve_answer_uc == cls[0]) <= SLA_STOCK);
  end

  // A tracker offers a completion that may carry data only while the data
  // queue has room, so such an offer waits only for room in the Cmp queue
  for (genvar source = 0; source < SLA_CMP_INPUTS; source++) begin : g_data_offer
    data_offer_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnc_sla.g_cmp_in[source].u_in.in_valid && bnc_sla.g_cmp_in[source].u_in.in_may_carry_data
        |-> bnc_sla.g_cmp_in[source].u_in.queue_ready[SLA_CMP_KIND_DATA])
    else $error("tracker %0d offers a completion with data against a full data queue", source);
  end

  // Every UcRd whose first response leaves was counted when it entered the map
  uc_first_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(bnc_sla.uc_first_owed_q)
      >= int'(bnc_sla.uc_first_leave) + int'(bnc_sla.uc_line_leave))
  else $error("an uncached read's first response left without being counted");

endmodule

bind bnc_sla bnc_sla_chk u_bnc_sla_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .running          (cfg.running),
    .sl_rx_valid      (sl_rx_valid),
    .sl_rx_flit       (sl_rx_flit),
    .sl_tx_valid      (sl_tx_valid),
    .sl_tx_flit       (sl_tx_flit),
    .rrt_req_valid    (rrt_req.valid),
    .rrt_req_take     (rrt_take),
    .rrt_req_payload  (u_req.rrt_head),
    .ucm_req_valid    (ucm_req.valid),
    .ucm_req_ready    (ucm_req.ready),
    .ucm_req_payload  ({
      ucm_req.opcode,
      ucm_req.tag,
      ucm_req.addr,
      ucm_req.home,
      ucm_req.info,
      ucm_req.has_data,
      ucm_req.buffer
    }),
    .snp_req_valid    (sock_snp.req_valid),
    .snp_req_ready    (sock_snp.req_ready),
    .snp_req_payload  (snp_data),
    .ht_rsp_valid     (stream_rsp_valid),
    .ht_rsp_ready     (stream_rsp_ready),
    .ht_rsp_payload   (ht_rsp),
    .ise_rsp_valid    (ise_sock.rsp_valid),
    .ise_rsp_ready    (ise_sock.rsp_ready),
    .ise_rsp_payload  (ise_rsp),
    .wr_valid         (lb_wr.valid),
    .wr_ready         (lb_wr.ready),
    .wr_id            (lb_wr.id),
    .rd_req_valid     (lb_rd.req_valid),
    .rd_req_ready     (lb_rd.req_ready),
    .rd_req_id        (lb_rd.req_id),
    .rrt_cmp_valid    (rrt_cmp.valid),
    .rrt_cmp_ready    (rrt_cmp.ready),
    .rrt_cmp_payload  (rrt_data),
    .ucm_cmp_valid    (ucm_cmp.valid),
    .ucm_cmp_ready    (ucm_cmp.ready),
    .ucm_cmp_payload  (ucm_data),
    .ht_req_valid     (stream_req_valid),
    .ht_req_ready     (stream_req_ready),
    .ht_req_payload   (ht_req),
    .snp_rsp_valid    (sock_snp.rsp_valid),
    .snp_rsp_ready    (sock_snp.rsp_ready),
    .snp_rsp_payload  (ht_answer),
    .ise_req_valid    (ise_sock.req_valid),
    .ise_req_ready    (ise_sock.req_ready),
    .ise_req_payload  (ise_req),
    .rd_rsp_valid     (lb_rd.rsp_valid),
    .rd_rsp_ready     (lb_rd.rsp_ready),
    .credit_req       (u_tx.u_pack.credit_req_q),
    .credit_snp       (u_tx.u_pack.credit_snp_q),
    .credit_rsp       (u_tx.u_pack.credit_rsp_q),
    .credit_dat       (u_tx.u_pack.credit_dat_q),
    .credit_in        (credit_in),
    .used_req         (u_tx.u_pack.used_req),
    .used_snp         (u_tx.u_pack.used_snp),
    .used_rsp         (u_tx.u_pack.used_rsp),
    .data_send        (u_tx.data_send),
    .owe_req          (u_rx.owe_req_q),
    .owe_snp          (u_rx.owe_snp_q),
    .owe_rsp          (u_rx.owe_rsp_q),
    .owe_dat          (u_rx.owe_dat_q),
    .req_count        (u_rx.req_count),
    .req_push         (u_rx.slot_req),
    .snp_count        (u_rx.snp_count),
    .snp_push         (u_rx.slot_snp),
    .snp_arriving     (u_rx.snp_arriving),
    .ht_msg_count     (u_rx.ht_msg_count),
    .ht_msg_push      (u_rx.slot_cmp),
    .ise_msg_count    (u_rx.ise_msg_count),
    .ise_msg_push     (u_rx.slot_rsp),
    .order_count      (u_rx.u_data.order_count),
    .order_push       (u_rx.slot_write),
    .dat_push         (u_rx.rx_valid_q && u_rx.rx_flit_q.dat.valid),
    .dat_in_ready     (u_rx.u_data.dat_in_ready),
    .wbuf_push        (u_rx.u_data.wbuf_push),
    .wbuf_in_ready    (u_rx.u_data.wbuf_in_ready),
    .first_push       (u_req.first_push),
    .first_in_ready   (u_req.first_in_ready),
    .line_push        (u_req.line_push),
    .line_in_ready    (u_req.line_in_ready),
    .werr_push        (u_req.werr_push),
    .werr_in_ready    (u_req.werr_in_ready),
    .disp_push        (u_req.lane_push),
    .disp_in_ready    (u_req.lane_in_ready),
    .beat_push        (u_tx.u_beat.beat_push),
    .beat_in_ready    (u_tx.u_beat.beat_in_ready),
    .order_pop        (u_rx.u_data.order_pop),
    .order_valid      (u_rx.u_data.order_valid),
    .pending_push     (u_tx.u_beat.issue),
    .pending_in_ready (u_tx.u_beat.pending_in_ready),
    .stock_push       (u_rx.u_data.u_stock.stock_push),
    .stock_in_ready   (u_rx.u_data.u_stock.stock_in_ready),
    .stock_valid      (u_rx.u_data.stock_valid),
    .stock_count      (u_rx.u_data.u_stock.stock_count),
    .req_held         (u_rx.u_data.u_stock.held_q),
    .write_waiting    (u_rx.u_data.u_stock.waiting_q),
    .write_first_beat (u_rx.u_data.dat_valid && u_rx.u_data.dat_write && u_rx.u_data.dat_first),
    .write_later_beat (u_rx.u_data.dat_valid && u_rx.u_data.dat_write && !u_rx.u_data.dat_first),
    .write_class      (u_rx.u_data.dat_class),
    .later_class      (u_rx.u_data.current_class_q),
    .amap_result_valid(amap.result_valid),
    .map_stage2_valid (u_req.s2_valid_q),
    .cat_insert_valid (cat_insert_valid),
    .cat_full         (cat_full),
    .ack_valid        (ack_valid),
    .ack_hit          (ack_hit),
    .cat_valid        (u_cat.valid_q),
    .cat_tag          (u_cat.tag_q),
    .cat_line         (u_cat.line_q),
    .cat_clear        (u_cat.clear),
    .ack_tag          (ack_tag),
    .cat_started      (u_cat.started_q),
    .cat_use_once     (u_cat.use_once_q),
    .ise_fire         (ise_req_fire),
    .ise_addr         (ise_sock.req_addr),
    .snoop_placed     (u_tx.snoop_pop),
    .snoop_placed_line(u_tx.cat_snoop_line),
    .cat_wait_valid   (cat_wait_valid),
    .cat_wait_line    (cat_wait_line),
    .cat_wait_use_once(cat_wait_use_once),
    .pack_wanted      (u_tx.u_pack.wanted),
    .pack_placed      (u_tx.u_pack.placed),
    .pack_channel     (u_tx.u_pack.channel),
    .pack_slot        (u_tx.u_pack.slot),
    .owed             (u_tx.u_pack.owed_q),
    .held_groups      (u_tx.u_pack.group_held[SLA_HT_TAGS-1:0]),
    .held_ack_valid   (u_tx.u_pack.ack_valid_q),
    .held_ack_index   (u_tx.u_pack.ack_index_q),
    .owed_count       (u_tx.u_pack.owed_count_q),
    .ack_queue_ready  (u_tx.u_pack.ack_queue_ready),
    .err_arrive       (u_req.err_arrive),
    .err_taken        (u_req.err_pick ? u_req.err_grant : '0),
    .err_count        (u_req.err_count_q)
);
