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
    input logic cmp_want,
    input sl_msg_t cmp_msg,
    input sla_source_e cmp_source,
    output logic [SLA_CANDIDATES-1:0] placed,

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

  // Report the held tags as owed too
  assign ack_onehot = ack_valid_q ? (SLA_HT_TAGS'(1) << ack_index_q) : '0;
  assign owed = owed_q | SLA_HT_TAGS'(group_held) | ack_onehot;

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
        tag: sl_tag_t'(ack_index_q),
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
    wanted[SLA_CAND_ACK] = ack_valid_q;
    for (int index = 0; index < SLA_CANDIDATES; index++) begin
      channel[index] = sl_chan_of(candidate[index].opcode);
    end
  end

  // Rotate Defer, Cmp and CompAck, which share the RSP credits, so that
  // none of them starves. The leader keeps its rank until it is placed or
  // has nothing to send, so a credit pattern that repeats cannot skip it.
  // Place a snoop answer last on RSP. It has only the completion bound to
  // meet, while Defer, Cmp and CompAck have SL_FIRST_RSP_BOUND.
  localparam int unsigned LeadRank = 2;

  logic [1:0] rotate_q;
  logic rotate;
  sla_cand_e [SLA_CANDIDATES-1:0] order;

  always_comb begin
    order[0] = SLA_CAND_HT;
    order[1] = SLA_CAND_SNOOP;
    order[SLA_CANDIDATES-1] = SLA_CAND_ANSWER;
    case (rotate_q)
      2'd1: begin
        order[LeadRank]   = SLA_CAND_CMP;
        order[LeadRank+1] = SLA_CAND_ACK;
        order[LeadRank+2] = SLA_CAND_FIRST;
      end
      2'd2: begin
        order[LeadRank]   = SLA_CAND_ACK;
        order[LeadRank+1] = SLA_CAND_FIRST;
        order[LeadRank+2] = SLA_CAND_CMP;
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
  assign ack_take = placed[SLA_CAND_ACK];
  assign ack_load = !ack_valid_q || ack_take;
  assign group_load = ~group_valid_q | ({AckGroups{ack_load}} & ack_group_onehot);
  assign rotate   = take[LeadRank] || !ranked_want[LeadRank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q        <= '0;
      group_valid_q <= '0;
      rotate_q      <= '0;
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
      if (rotate) begin
        rotate_q <= (rotate_q == 2'd2) ? 2'd0 : rotate_q + 2'd1;
      end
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
