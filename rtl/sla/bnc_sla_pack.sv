// Socket link flit packer

module bnc_sla_pack
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Credits from the receive side
    input sl_credit_t credit_in,
    input sl_credit_t credit_return,

    // Socket completions to acknowledge
    input logic [SL_MSG_SLOTS:0] owe_valid,
    input sl_tag_t [SL_MSG_SLOTS:0] owe_tag,
    output logic [SLA_HT_TAGS-1:0] owed,

    // Message candidates
    input logic ht_want,
    input sl_msg_t ht_msg,
    input logic answer_want,
    input sl_msg_t answer_msg,
    input logic snoop_want,
    input sl_msg_t snoop_msg,
    input logic first_want,
    input sl_msg_t first_msg,
    input sla_age_t first_age,
    input logic cmp_want,
    input sl_msg_t cmp_msg,
    input sla_age_t cmp_age,
    input sla_source_e cmp_source,
    output logic [SLA_CANDIDATES-1:0] placed,

    // Age of an RSP message owed now, and the CompAcks owed past their limit
    output sla_age_t rsp_age,
    output logic ack_backlog,

    // Data beat
    input logic beat_valid,
    input sl_dat_t beat_slot,
    input logic beat_last,
    input sla_source_e beat_source,
    output logic data_send,
    output logic data_pair,

    // Completions that have left
    output logic rrt_sent,
    output sl_tag_t rrt_sent_tag,
    output logic ucm_sent,
    output sl_tag_t ucm_sent_tag,

    // Socket link, controller to socket
    output logic sl_tx_valid,
    output sl_flit_t sl_tx_flit
);

  localparam int unsigned SlotCountW = $clog2(SL_MSG_SLOTS + 1);

  // Count the socket's credits
  sla_credit_count_t credit_req_q;
  sla_credit_count_t credit_snp_q;
  sla_credit_count_t credit_rsp_q;
  sla_credit_count_t credit_dat_q;
  sla_credit_count_t used_req;
  sla_credit_count_t used_snp;
  sla_credit_count_t used_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_req_q <= '0;
      credit_snp_q <= '0;
      credit_rsp_q <= '0;
      credit_dat_q <= '0;
    end else begin
      credit_req_q <= credit_req_q + SLA_CREDIT_W'(credit_in.req) - used_req;
      credit_snp_q <= credit_snp_q + SLA_CREDIT_W'(credit_in.snp) - used_snp;
      credit_rsp_q <= credit_rsp_q + SLA_CREDIT_W'(credit_in.rsp) - used_rsp;
      credit_dat_q <= credit_dat_q + SLA_CREDIT_W'(credit_in.dat) - SLA_CREDIT_W'(data_send);
    end
  end

  // Count the edges at which the controller holds RSP credit, the clock by
  // which RSP messages are aged
  sla_age_t age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (credit_rsp_q != '0) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign rsp_age = age_q;

  // Hold the next CompAck in a register, fed by one held tag per group of
  // eight owed tags. Each stage searches only a short vector of registers,
  // because one search over every owed tag took more than the cycle. A
  // held tag leaves the owed vector, so neither search needs a mask.
  localparam int unsigned AckGroupW = 8;
  localparam int unsigned AckGroups = (SLA_HT_TAGS + AckGroupW - 1) / AckGroupW;
  localparam int unsigned AckGroupIndexW = $clog2(AckGroups);
  localparam int unsigned AckSlotW = $clog2(AckGroupW);
  localparam int unsigned AckPadW = AckGroups * AckGroupW;

  logic [SLA_HT_TAGS-1:0] owed_q;
  logic [AckGroups-1:0] group_valid_q;
  logic [AckGroups-1:0][AckSlotW-1:0] group_slot_q;
  logic [AckGroups-1:0] group_load;
  logic [AckGroups-1:0][AckGroupW-1:0] group_found_onehot;
  logic [AckGroups-1:0][AckSlotW-1:0] group_found_slot;
  logic [AckGroups-1:0] group_found;
  logic [AckPadW-1:0] owed_padded;
  logic [AckPadW-1:0] group_taken;
  logic [AckPadW-1:0] group_held;
  logic ack_valid_q;
  logic [SLA_HT_TAG_W-1:0] ack_index_q;
  logic [SLA_HT_TAGS-1:0] ack_onehot;
  logic ack_take;
  logic ack_load;
  logic ack_found;
  logic [AckGroups-1:0] ack_group_onehot;
  logic [AckGroupIndexW-1:0] ack_group;
  logic [AckSlotW-1:0] ack_slot;

  assign owed_padded = AckPadW'(owed_q);

  // Search each group of owed tags
  for (genvar group = 0; group < AckGroups; group++) begin : g_ack_group
    bnc_ffs #(
        .N(AckGroupW)
    ) u_owed (
        .request(owed_padded[group*AckGroupW+:AckGroupW]),
        .found  (group_found[group]),
        .onehot (group_found_onehot[group]),
        .index  (group_found_slot[group])
    );

    assign group_taken[group*AckGroupW+:AckGroupW] =
        group_load[group] ? group_found_onehot[group] : '0;
    assign group_held[group*AckGroupW+:AckGroupW] =
        group_valid_q[group] ? (AckGroupW'(1) << group_slot_q[group]) : '0;
  end

  // Search the held tags of the groups
  bnc_ffs #(
      .N(AckGroups)
  ) u_group (
      .request(group_valid_q),
      .found  (ack_found),
      .onehot (ack_group_onehot),
      .index  (ack_group)
  );

  always_comb begin
    ack_slot = '0;
    for (int group = 0; group < AckGroups; group++) begin
      ack_slot = ack_slot | (ack_group_onehot[group] ? group_slot_q[group] : '0);
    end
  end

  // Queue the held CompAck with its age. A tag leaves the held register only
  // into the queue, which sends CompAcks in the order they were queued.
  logic ack_queue_ready;
  logic ack_head_valid;
  logic [SLA_HT_TAG_W-1:0] ack_head_index;
  sla_age_t ack_head_age;
  // Pushes wait for ready, so the fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SLA_ACK_DEPTH+1)-1:0] ack_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLA_HT_TAGS-1:0] queued_q;

  assign ack_take = ack_valid_q && ack_queue_ready;

  bnc_fifo #(
      .WIDTH(SLA_HT_TAG_W + SLA_AGE_W),
      .DEPTH(SLA_ACK_DEPTH)
  ) u_ack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_valid_q),
      .in_ready (ack_queue_ready),
      .in_data  ({ack_index_q, age_q}),
      .out_valid(ack_head_valid),
      .out_ready(placed[SLA_CAND_ACK]),
      .out_data ({ack_head_index, ack_head_age}),
      .count    (ack_queue_count)
  );

  // Report the held and queued tags as owed too
  assign ack_onehot = ack_valid_q ? (SLA_HT_TAGS'(1) << ack_index_q) : '0;
  assign owed = owed_q | SLA_HT_TAGS'(group_held) | ack_onehot | queued_q;

  // Count the CompAcks owed, wherever they wait
  localparam int unsigned OwedCountW = $clog2(SLA_HT_TAGS + 1);
  logic [OwedCountW-1:0] owed_count_q;
  logic [OwedCountW-1:0] owe_arrivals;

  always_comb begin
    owe_arrivals = '0;
    for (int port = 0; port <= SL_MSG_SLOTS; port++) begin
      owe_arrivals = owe_arrivals + OwedCountW'(owe_valid[port]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_count_q <= '0;
      queued_q     <= '0;
    end else begin
      owed_count_q <= owed_count_q + owe_arrivals - OwedCountW'(placed[SLA_CAND_ACK]);
      if (placed[SLA_CAND_ACK]) begin
        queued_q[ack_head_index] <= 1'b0;
      end
      if (ack_take) begin
        queued_q[ack_index_q] <= 1'b1;
      end
    end
  end

  assign ack_backlog = owed_count_q >= OwedCountW'(SLA_ACK_OWED_MAX);

  // Send one beat when the socket has data credit
  sl_dat_t data_slot;

  assign data_send = beat_valid && credit_dat_q != '0;
  assign data_pair = credit_dat_q > SLA_CREDIT_W'(1);
  assign data_slot = data_send ? beat_slot : '0;

  // The sent pulse of one source carries one tag a cycle
  logic cmp_blocked;

  assign cmp_blocked = data_send && beat_last && beat_source != SLA_SRC_NONE
      && beat_source == cmp_source;

  // Build one message per candidate
  sl_msg_t [SLA_CANDIDATES-1:0] candidate;
  logic [SLA_CANDIDATES-1:0] wanted;
  sl_chan_e [SLA_CANDIDATES-1:0] channel;

  always_comb begin
    candidate = '0;
    candidate[SLA_CAND_HT] = ht_msg;
    candidate[SLA_CAND_ANSWER] = answer_msg;
    candidate[SLA_CAND_SNOOP] = snoop_msg;
    candidate[SLA_CAND_FIRST] = first_msg;
    candidate[SLA_CAND_CMP] = cmp_msg;
    candidate[SLA_CAND_ACK] = '{
        valid: 1'b1,
        opcode: SL_COMP_ACK,
        tag: sl_tag_t'(ack_head_index),
        addr: '0,
        state: MESI_I,
        info: '0,
        error: 1'b0
    };
    wanted = '0;
    wanted[SLA_CAND_HT] = ht_want;
    wanted[SLA_CAND_ANSWER] = answer_want;
    wanted[SLA_CAND_SNOOP] = snoop_want;
    wanted[SLA_CAND_FIRST] = first_want;
    wanted[SLA_CAND_CMP] = cmp_want && !cmp_blocked;
    wanted[SLA_CAND_ACK] = ack_head_valid;
    for (int index = 0; index < SLA_CANDIDATES; index++) begin
      channel[index] = sl_chan_of(candidate[index].opcode);
    end
  end

  // Rank Defer, Cmp and CompAck, which share the RSP credits, oldest first,
  // so that the RSP messages ahead of one are those owed before it. Equal
  // ages go in the order Defer, Cmp, CompAck. A snoop answer is placed last
  // on RSP, because it has only the completion bound to meet.
  localparam int unsigned LeadRank = 2;

  logic first_before_cmp;
  logic first_before_ack;
  logic cmp_before_ack;
  sla_cand_e [SLA_CANDIDATES-1:0] order;

  // Compare ages modulo the counter, and let a wanted candidate pass one that
  // is not wanted
  function automatic logic goes_before(input logic want_a, input sla_age_t age_a,
                                       input logic want_b, input sla_age_t age_b);
    sla_age_t gap;
    gap = age_b - age_a;
    return want_a && (!want_b || !gap[SLA_AGE_W-1]);
  endfunction

  assign first_before_cmp = goes_before(wanted[SLA_CAND_FIRST], first_age,
                                        wanted[SLA_CAND_CMP], cmp_age);
  assign first_before_ack = goes_before(wanted[SLA_CAND_FIRST], first_age,
                                        wanted[SLA_CAND_ACK], ack_head_age);
  assign cmp_before_ack = goes_before(wanted[SLA_CAND_CMP], cmp_age,
                                      wanted[SLA_CAND_ACK], ack_head_age);

  // Order the three by their pairwise ranks. A set of ranks that contradicts
  // itself, possible only for ages that wrapped, takes the order of equal ages.
  always_comb begin
    order[0] = SLA_CAND_HT;
    order[1] = SLA_CAND_SNOOP;
    order[SLA_CANDIDATES-1] = SLA_CAND_ANSWER;
    case ({first_before_cmp, first_before_ack, cmp_before_ack})
      3'b110: begin
        order[LeadRank]   = SLA_CAND_FIRST;
        order[LeadRank+1] = SLA_CAND_ACK;
        order[LeadRank+2] = SLA_CAND_CMP;
      end
      3'b011: begin
        order[LeadRank]   = SLA_CAND_CMP;
        order[LeadRank+1] = SLA_CAND_FIRST;
        order[LeadRank+2] = SLA_CAND_ACK;
      end
      3'b001: begin
        order[LeadRank]   = SLA_CAND_CMP;
        order[LeadRank+1] = SLA_CAND_ACK;
        order[LeadRank+2] = SLA_CAND_FIRST;
      end
      3'b100: begin
        order[LeadRank]   = SLA_CAND_ACK;
        order[LeadRank+1] = SLA_CAND_FIRST;
        order[LeadRank+2] = SLA_CAND_CMP;
      end
      3'b000: begin
        order[LeadRank]   = SLA_CAND_ACK;
        order[LeadRank+1] = SLA_CAND_CMP;
        order[LeadRank+2] = SLA_CAND_FIRST;
      end
      default: begin
        order[LeadRank]   = SLA_CAND_FIRST;
        order[LeadRank+1] = SLA_CAND_CMP;
        order[LeadRank+2] = SLA_CAND_ACK;
      end
    endcase
  end

  // Fill the slots in candidate order within the socket's credits. Each
  // rank counts the wanted candidates ahead of it in parallel, instead of
  // walking the ranks one after another.
  sl_msg_t [SLA_CANDIDATES-1:0] ranked;
  logic [SLA_CANDIDATES-1:0] ranked_want;
  sl_chan_e [SLA_CANDIDATES-1:0] ranked_channel;
  logic [SLA_CANDIDATES-1:0] fits;
  logic [SLA_CANDIDATES-1:0] take;
  logic [SLA_CANDIDATES-1:0][SlotCountW-1:0] position;
  sl_msg_t [SL_MSG_SLOTS-1:0] slot;

  // Order the candidates by rank
  always_comb begin
    for (int rank = 0; rank < SLA_CANDIDATES; rank++) begin
      ranked[rank] = candidate[order[rank]];
      ranked_want[rank] = wanted[order[rank]];
      ranked_channel[rank] = channel[order[rank]];
    end
  end

  // Count the wanted candidates of the same channel ahead of each rank
  always_comb begin
    for (int rank = 0; rank < SLA_CANDIDATES; rank++) begin
      sla_credit_count_t ahead;
      ahead = '0;
      for (int earlier = 0; earlier < rank; earlier++) begin
        ahead = ahead + SLA_CREDIT_W'(ranked_want[earlier]
            && ranked_channel[earlier] == ranked_channel[rank]);
      end
      case (ranked_channel[rank])
        SL_CH_REQ: fits[rank] = ranked_want[rank] && ahead < credit_req_q;
        SL_CH_SNP: fits[rank] = ranked_want[rank] && ahead < credit_snp_q;
        default:   fits[rank] = ranked_want[rank] && ahead < credit_rsp_q;
      endcase
    end
  end

  // Count the fitting candidates ahead of each rank to give its slot
  always_comb begin
    for (int rank = 0; rank < SLA_CANDIDATES; rank++) begin
      position[rank] = '0;
      for (int earlier = 0; earlier < rank; earlier++) begin
        position[rank] = position[rank] + SlotCountW'(fits[earlier]);
      end
      take[rank] = fits[rank] && position[rank] < SlotCountW'(SL_MSG_SLOTS);
    end
  end

  // Steer each placed candidate to its slot
  always_comb begin
    slot = '0;
    for (int index = 0; index < SL_MSG_SLOTS; index++) begin
      for (int rank = 0; rank < SLA_CANDIDATES; rank++) begin
        if (take[rank] && position[rank] == SlotCountW'(index)) begin
          slot[index] = slot[index] | ranked[rank];
        end
      end
    end
  end

  // Report the placed candidates and the credits they use
  always_comb begin
    placed   = '0;
    used_req = '0;
    used_snp = '0;
    used_rsp = '0;
    for (int rank = 0; rank < SLA_CANDIDATES; rank++) begin
      placed[order[rank]] = take[rank];
      case (ranked_channel[rank])
        SL_CH_REQ: used_req = used_req + SLA_CREDIT_W'(take[rank]);
        SL_CH_SNP: used_snp = used_snp + SLA_CREDIT_W'(take[rank]);
        default:   used_rsp = used_rsp + SLA_CREDIT_W'(take[rank]);
      endcase
    end
  end

  // Track CompAcks owed to the socket, and refill each held one once it moves on
  assign ack_load = !ack_valid_q || ack_take;
  assign group_load = ~group_valid_q | ({AckGroups{ack_load}} & ack_group_onehot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q        <= '0;
      group_valid_q <= '0;
      ack_valid_q   <= 1'b0;
      ack_index_q   <= '0;
    end else begin
      logic [SLA_HT_TAGS-1:0] next;
      if (ack_load) begin
        ack_valid_q <= ack_found;
        ack_index_q <= SLA_HT_TAG_W'({ack_group, ack_slot});
      end
      for (int group = 0; group < AckGroups; group++) begin
        if (group_load[group]) begin
          group_valid_q[group] <= group_found[group];
        end
      end
      next = owed_q & ~SLA_HT_TAGS'(group_taken);
      for (int port = 0; port <= SL_MSG_SLOTS; port++) begin
        if (owe_valid[port]) begin
          next[owe_tag[port][SLA_HT_TAG_W-1:0]] = 1'b1;
        end
      end
      owed_q <= next;
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < AckGroups; group++) begin
      if (group_load[group]) begin
        group_slot_q[group] <= group_found_slot[group];
      end
    end
  end

  // Output flop, with the sent pulses of the completions in it
  sl_flit_t flit_next;
  logic sent_rrt_next;
  logic sent_ucm_next;
  sl_tag_t sent_rrt_tag_next;
  sl_tag_t sent_ucm_tag_next;
  logic tx_valid_q;
  sl_flit_t tx_flit_q;
  logic rrt_sent_q;
  logic ucm_sent_q;
  sl_tag_t rrt_sent_tag_q;
  sl_tag_t ucm_sent_tag_q;

  always_comb begin
    flit_next = '{msg: slot, dat: data_slot, credit: credit_return};
    sent_rrt_next = 1'b0;
    sent_ucm_next = 1'b0;
    sent_rrt_tag_next = beat_slot.tag;
    sent_ucm_tag_next = beat_slot.tag;
    if (data_send && beat_last) begin
      sent_rrt_next = beat_source == SLA_SRC_RRT;
      sent_ucm_next = beat_source == SLA_SRC_UCM;
    end
    if (placed[SLA_CAND_CMP]) begin
      if (cmp_source == SLA_SRC_RRT) begin
        sent_rrt_next = 1'b1;
        sent_rrt_tag_next = cmp_msg.tag;
      end
      if (cmp_source == SLA_SRC_UCM) begin
        sent_ucm_next = 1'b1;
        sent_ucm_tag_next = cmp_msg.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
      tx_flit_q  <= '0;
      rrt_sent_q <= 1'b0;
      ucm_sent_q <= 1'b0;
    end else begin
      tx_valid_q <= (|placed) || data_send || (credit_return != '0);
      tx_flit_q  <= flit_next;
      rrt_sent_q <= sent_rrt_next;
      ucm_sent_q <= sent_ucm_next;
    end
  end

  always_ff @(posedge clk) begin
    rrt_sent_tag_q <= sent_rrt_tag_next;
    ucm_sent_tag_q <= sent_ucm_tag_next;
  end

  assign sl_tx_valid = tx_valid_q;
  assign sl_tx_flit = tx_flit_q;
  assign rrt_sent = rrt_sent_q;
  assign rrt_sent_tag = rrt_sent_tag_q;
  assign ucm_sent = ucm_sent_q;
  assign ucm_sent_tag = ucm_sent_tag_q;

endmodule
