// Socket link credit proof wrapper

module bnc_sla_credit_formal
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
#(
    parameter int unsigned SOCKET_CREDITS = 64
) (
    input logic clk,
    input logic rst_n,

    // Socket credit offers and buffer frees
    input sl_credit_t credit_in,
    input logic [3:0] socket_free,

    // Packer inputs
    input sl_credit_t                   credit_return,
    input logic        [SL_MSG_SLOTS:0] owe_valid,
    input sl_tag_t     [SL_MSG_SLOTS:0] owe_tag,
    input logic                         ht_want,
    input sl_msg_t                      ht_msg,
    input logic                         answer_want,
    input sl_msg_t                      answer_msg,
    input logic                         snoop_want,
    input sl_msg_t                      snoop_msg,
    input logic                         first_want,
    input sl_msg_t                      first_msg,
    input sla_age_t                     first_age,
    input logic                         cmp_want,
    input sl_msg_t                      cmp_msg,
    input sla_age_t                     cmp_age,
    input sla_source_e                  cmp_source,
    input logic                         beat_valid,
    input sl_dat_t                      beat_slot,
    input logic                         beat_last,
    input sla_source_e                  beat_source
);

  localparam int unsigned Channels = 4;
  localparam int unsigned CountW = $clog2(SOCKET_CREDITS + 1);

  logic [SLA_HT_TAGS-1:0] owed;
  logic [SLA_CANDIDATES-1:0] placed;
  // Ages and the CompAck limit play no part in the credit counts
  /* verilator lint_off UNUSEDSIGNAL */
  sla_age_t rsp_age;
  logic ack_backlog;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_send;
  logic data_pair;
  logic rrt_sent;
  sl_tag_t rrt_sent_tag;
  logic ucm_sent;
  sl_tag_t ucm_sent_tag;
  logic sl_tx_valid;
  sl_flit_t sl_tx_flit;

  bnc_sla_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_in    (credit_in),
      .credit_return(credit_return),
      .owe_valid    (owe_valid),
      .owe_tag      (owe_tag),
      .owed         (owed),
      .ht_want      (ht_want),
      .ht_msg       (ht_msg),
      .answer_want  (answer_want),
      .answer_msg   (answer_msg),
      .snoop_want   (snoop_want),
      .snoop_msg    (snoop_msg),
      .first_want   (first_want),
      .first_msg    (first_msg),
      .first_age    (first_age),
      .cmp_want     (cmp_want),
      .cmp_msg      (cmp_msg),
      .cmp_age      (cmp_age),
      .cmp_source   (cmp_source),
      .placed       (placed),
      .rsp_age      (rsp_age),
      .ack_backlog  (ack_backlog),
      .beat_valid   (beat_valid),
      .beat_slot    (beat_slot),
      .beat_last    (beat_last),
      .beat_source  (beat_source),
      .data_send    (data_send),
      .data_pair    (data_pair),
      .rrt_sent     (rrt_sent),
      .rrt_sent_tag (rrt_sent_tag),
      .ucm_sent     (ucm_sent),
      .ucm_sent_tag (ucm_sent_tag),
      .sl_tx_valid  (sl_tx_valid),
      .sl_tx_flit   (sl_tx_flit)
  );

`ifdef FORMAL
  logic started;

  // Start in reset, with one reset only
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);
  always_comb if (started) assume (rst_n);

  // Keep owed tags within the table, and mark every offered message valid
  always_comb begin
    assume (!ht_want || ht_msg.valid);
    assume (!answer_want || answer_msg.valid);
    assume (!snoop_want || snoop_msg.valid);
    assume (!first_want || first_msg.valid);
    assume (!cmp_want || cmp_msg.valid);
    assume (!beat_valid || beat_slot.valid);
    for (int slot = 0; slot <= SL_MSG_SLOTS; slot++) begin
      if (owe_valid[slot]) assume (int'(owe_tag[slot]) < SLA_HT_TAGS);
    end
  end

  // Socket buffers per channel (REQ, SNP, RSP, DAT): offered to the
  // controller, holding a received message or beat, or not yet offered
  logic [Channels-1:0][CountW-1:0] unoffered_q;
  logic [Channels-1:0][CountW-1:0] busy_q;
  logic [Channels-1:0][3:0] offer;
  logic [Channels-1:0][3:0] arrive;

  assign offer[0] = 4'(credit_in.req);
  assign offer[1] = 4'(credit_in.snp);
  assign offer[2] = 4'(credit_in.rsp);
  assign offer[3] = 4'(credit_in.dat);

  // Count the messages and beats of the flit on its way to the socket
  always_comb begin
    arrive = '0;
    if (sl_tx_valid) begin
      for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
        if (sl_tx_flit.msg[slot].valid) begin
          arrive[sl_chan_of(sl_tx_flit.msg[slot].opcode)] += 4'd1;
        end
      end
      if (sl_tx_flit.dat.valid) arrive[3] += 4'd1;
    end
  end

  // Offer only buffers not yet offered, and nothing in reset
  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      if (!rst_n) assume (offer[channel] == '0);
      assume (CountW'(offer[channel]) <= unoffered_q[channel]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < Channels; channel++) begin
        unoffered_q[channel] <= CountW'(SOCKET_CREDITS);
        busy_q[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < Channels; channel++) begin
        automatic int freed = (socket_free[channel] && busy_q[channel] != '0) ? 1 : 0;
        unoffered_q[channel] <= CountW'(int'(unoffered_q[channel]) - int'(offer[channel]) + freed);
        busy_q[channel] <= CountW'(int'(busy_q[channel]) + int'(arrive[channel]) - freed);
      end
    end
  end

  // Check the controller's counts against the socket's buffers. Every
  // buffer is either counted by the controller, taken by the flit on the
  // link, holding a message or not yet offered, so a count is never
  // negative nor above the buffers.
  int counted[Channels];

  assign counted[0] = int'(u_pack.credit_req_q);
  assign counted[1] = int'(u_pack.credit_snp_q);
  assign counted[2] = int'(u_pack.credit_rsp_q);
  assign counted[3] = int'(u_pack.credit_dat_q);

  always_comb begin
    if (started && rst_n) begin
      for (int channel = 0; channel < Channels; channel++) begin
        assert (counted[channel] + int'(arrive[channel]) + int'(busy_q[channel]) + int'(unoffered_q[channel]) ==
                SOCKET_CREDITS);
        assert (counted[channel] <= SOCKET_CREDITS);
      end
    end
  end

  // Reach the REQ count at every buffer but one, and a REQ message taken by
  // the socket
  always_comb begin
    if (started && rst_n) begin
      cover (counted[0] == SOCKET_CREDITS - 1);
      cover (busy_q[0] != '0);
    end
  end
`endif

endmodule
