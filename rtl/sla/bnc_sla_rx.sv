// Socket link receive side

module bnc_sla_rx
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // Socket link, socket to controller
    input logic sl_rx_valid,
    input sl_flit_t sl_rx_flit,

    // Requests toward the address map
    output logic req_valid,
    output sla_req_t req_data,
    output sla_age_t req_age,
    input logic req_pop,
    // Request buffers freed in the cycle
    input logic [2:0] req_done,

    // Write data buffers toward dispatch
    output logic wbuf_valid,
    output sla_wbuf_t wbuf_data,
    input logic wbuf_pop,
    output logic wbuf_filled,

    // Poisoned line of a completion or snoop answer, and its address
    output logic data_poison,
    output pa_t  data_poison_addr,

    // Credits received and credits to return, the age of RSP messages now,
    // and the DAT credit held back while many CompAcks are owed
    output sl_credit_t credit_in,
    output sl_credit_t credit_return,
    input sla_age_t rsp_age,
    input logic ack_backlog,

    // CompAcks from the socket
    output logic [SL_MSG_SLOTS-1:0] ack_valid,
    output sl_tag_t [SL_MSG_SLOTS-1:0] ack_tag,

    // Socket completions that the controller must acknowledge
    output logic [SL_MSG_SLOTS:0] owe_valid,
    output sl_tag_t [SL_MSG_SLOTS:0] owe_tag,

    // Buffers named by the controller's own requests and snoops
    input logic ht_req_fire,
    input sl_op_e ht_req_opcode,
    // Only the low tag bits index the tables; the checker checks the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input sl_tag_t ht_req_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input pa_t ht_req_addr,
    input lb_id_t ht_req_buffer,
    input logic ise_req_fire,
    // Only the low tag bits index the tables; the checker checks the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input sl_tag_t ise_req_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input pa_t ise_req_addr,
    input lb_id_t ise_req_buffer,

    // Socket snoops toward the home tracker
    output logic snp_valid,
    input logic snp_ready,
    output sla_snp_t snp_data,
    output logic snp_arriving,
    input logic snp_answered,

    // Socket responses toward the home tracker and the snoop engine
    output logic ht_rsp_valid,
    input logic ht_rsp_ready,
    output sla_rsp_t ht_rsp,
    output logic ise_rsp_valid,
    input logic ise_rsp_ready,
    output sla_rsp_t ise_rsp,

    // Pool write port
    output logic wr_valid,
    input logic wr_ready,
    output lb_id_t wr_id,
    output logic [BEAT_IDX_W-1:0] wr_beat,
    output beat_t wr_data,
    output logic wr_poison,

    // Writeback takers leaving dispatch, and those the RRT took
    input logic [1:0] token_done,
    input logic token_handed,
    bnc_wb_token_if.agent token,

    // Pool reservation and allocation
    output logic reserve_valid,
    output lb_class_e reserve_class,
    input logic reserve_grant,
    output logic alloc_valid,
    output lb_class_e alloc_class,
    input logic alloc_grant,
    input lb_id_t alloc_id
);

  localparam int ReqCountW = $clog2(SLA_REQ_DEPTH + 1);
  localparam int SnpCountW = $clog2(SLA_SNP_DEPTH + 1);
  localparam int RspCountW = $clog2(SLA_RSP_DEPTH + 1);
  localparam int OweW = SLA_OWE_W;

  // Input flop
  logic rx_valid_q;
  // Credit returns are counted from the port, not from here
  /* verilator lint_off UNUSEDSIGNAL */
  sl_flit_t rx_flit_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= sl_rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sl_rx_valid) begin
      rx_flit_q <= sl_rx_flit;
    end
  end

  // Count returned credits straight from the port, a cycle ahead of the
  // input flop. At one RSP credit each message ahead then costs two credited
  // edges instead of three.
  assign credit_in = sl_rx_valid ? sl_rx_flit.credit : '0;

  // Decode the four slots in parallel
  logic [SL_MSG_SLOTS-1:0] slot_req;
  logic [SL_MSG_SLOTS-1:0] slot_write;
  logic [SL_MSG_SLOTS-1:0] slot_token;
  logic [SL_MSG_SLOTS-1:0] slot_snp;
  logic [SL_MSG_SLOTS-1:0] slot_ack;
  logic [SL_MSG_SLOTS-1:0] slot_defer;
  logic [SL_MSG_SLOTS-1:0] slot_cmp;
  logic [SL_MSG_SLOTS-1:0] slot_rsp;
  logic [SL_MSG_SLOTS-1:0][$bits(sla_req_t)+SLA_AGE_W-1:0] slot_req_data;
  logic [SL_MSG_SLOTS-1:0][0:0] slot_write_uc;
  logic [SL_MSG_SLOTS-1:0][$bits(sla_snp_t)-1:0] slot_snp_data;
  logic [SL_MSG_SLOTS-1:0][$bits(sla_rsp_t)-1:0] slot_rsp_data;

  always_comb begin
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      // The error flag of a socket Cmp has no field toward the home tracker
      /* verilator lint_off UNUSEDSIGNAL */
      sl_msg_t message;
      /* verilator lint_on UNUSEDSIGNAL */
      logic present;
      sl_chan_e channel;
      message = rx_flit_q.msg[slot];
      present = rx_valid_q && message.valid;
      channel = sl_chan_of(message.opcode);
      slot_req[slot] = present && channel == SL_CH_REQ;
      slot_write[slot] = slot_req[slot] && sla_is_write(message.opcode);
      slot_token[slot] = slot_req[slot] && sl_takes_wb_token(message.opcode);
      slot_snp[slot] = present && channel == SL_CH_SNP;
      slot_ack[slot] = present && message.opcode == SL_COMP_ACK;
      slot_defer[slot] = present && message.opcode == SL_DEFER;
      slot_cmp[slot] = present && message.opcode == SL_CMP;
      slot_rsp[slot] = present && message.opcode inside {SL_RSP_I, SL_RSP_S};
      slot_req_data[slot] = {
        sla_req_t'{opcode: message.opcode, tag: message.tag, addr: message.addr, info: message.info},
        rsp_age
      };
      slot_write_uc[slot] = message.opcode == SL_UC_WR;
      slot_snp_data[slot] = sla_snp_t'{
          opcode: message.opcode,
          tag: message.tag,
          addr: message.addr
      };
      slot_rsp_data[slot] = sla_rsp_t'{
          opcode: message.opcode,
          tag: message.tag,
          state: message.state,
          has_data: 1'b0,
          poison: 1'b0,
          buffer: '0
      };
    end
  end

  assign ack_valid = slot_ack;

  // Tell the home tracker of a socket snoop a cycle before it is queued,
  // because a write that the tracker offers in that cycle would pass it.
  // The flag is decoded from the port into a flop of its own, so the
  // tracker's write block starts from a register.
  logic snp_arriving_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_arriving_q <= 1'b0;
    end else begin
      logic any_snoop;
      any_snoop = 1'b0;
      for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
        any_snoop = any_snoop || (sl_rx_flit.msg[slot].valid
            && sl_chan_of(sl_rx_flit.msg[slot].opcode) == SL_CH_SNP);
      end
      snp_arriving_q <= sl_rx_valid && any_snoop;
    end
  end

  assign snp_arriving = snp_arriving_q;

  always_comb begin
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      ack_tag[slot] = rx_flit_q.msg[slot].tag;
    end
  end

  // Request buffer, drained into the map one per cycle
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ReqCountW-1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_sla_mq #(
      .WIDTH ($bits(sla_req_t) + SLA_AGE_W),
      .DEPTH (SLA_REQ_DEPTH),
      .PUSHES(SL_MSG_SLOTS)
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_req),
      .push_data(slot_req_data),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data ({req_data, req_age}),
      .count    (req_count)
  );


  // Snoop buffer toward the home tracker
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SnpCountW-1:0] snp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_sla_mq #(
      .WIDTH ($bits(sla_snp_t)),
      .DEPTH (SLA_SNP_DEPTH),
      .PUSHES(SL_MSG_SLOTS)
  ) u_snp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_snp),
      .push_data(slot_snp_data),
      .out_valid(snp_valid),
      .out_ready(snp_ready),
      .out_data (snp_data),
      .count    (snp_count)
  );

  // Response buffers, one for each initiator
  logic ht_msg_valid;
  logic ht_msg_pop;
  sla_rsp_t ht_msg;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RspCountW-1:0] ht_msg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ise_msg_valid;
  logic ise_msg_pop;
  sla_rsp_t ise_msg;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RspCountW-1:0] ise_msg_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_sla_mq #(
      .WIDTH ($bits(sla_rsp_t)),
      .DEPTH (SLA_RSP_DEPTH),
      .PUSHES(SL_MSG_SLOTS)
  ) u_ht_msg_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_cmp),
      .push_data(slot_rsp_data),
      .out_valid(ht_msg_valid),
      .out_ready(ht_msg_pop),
      .out_data (ht_msg),
      .count    (ht_msg_count)
  );

  bnc_sla_mq #(
      .WIDTH ($bits(sla_rsp_t)),
      .DEPTH (SLA_RSP_DEPTH),
      .PUSHES(SL_MSG_SLOTS)
  ) u_ise_msg_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_rsp),
      .push_data(slot_rsp_data),
      .out_valid(ise_msg_valid),
      .out_ready(ise_msg_pop),
      .out_data (ise_msg),
      .count    (ise_msg_count)
  );


  // Data beats, write buffers and the lines for the initiators
  logic [OweW-1:0] req_limit;
  logic [OweW-1:0] return_req;
  logic dat_pop;
  logic ht_data_valid;
  logic ht_data_pop;
  sla_rsp_t ht_data;
  logic ise_data_valid;
  logic ise_data_pop;
  sla_rsp_t ise_data;
  logic ht_line_done;
  sl_tag_t ht_line_tag;

  bnc_sla_rx_data u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .running         (running),
      .flit_valid      (rx_valid_q),
      .flit_dat        (rx_flit_q.dat),
      .slot_req        (slot_req),
      .slot_write      (slot_write),
      .slot_write_uc   (slot_write_uc),
      .req_returned    (return_req),
      .req_limit       (req_limit),
      .dat_pop         (dat_pop),
      .ht_req_fire     (ht_req_fire),
      .ht_req_tag      (ht_req_tag),
      .ht_req_addr     (ht_req_addr),
      .ht_req_buffer   (ht_req_buffer),
      .ise_req_fire    (ise_req_fire),
      .ise_req_tag     (ise_req_tag),
      .ise_req_addr    (ise_req_addr),
      .ise_req_buffer  (ise_req_buffer),
      .wbuf_valid      (wbuf_valid),
      .wbuf_data       (wbuf_data),
      .wbuf_pop        (wbuf_pop),
      .wbuf_filled     (wbuf_filled),
      .ht_data_valid   (ht_data_valid),
      .ht_data_pop     (ht_data_pop),
      .ht_data         (ht_data),
      .ise_data_valid  (ise_data_valid),
      .ise_data_pop    (ise_data_pop),
      .ise_data        (ise_data),
      .ht_line_done    (ht_line_done),
      .ht_line_tag     (ht_line_tag),
      .data_poison     (data_poison),
      .data_poison_addr(data_poison_addr),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_id           (wr_id),
      .wr_beat         (wr_beat),
      .wr_data         (wr_data),
      .wr_poison       (wr_poison),
      .reserve_valid   (reserve_valid),
      .reserve_class   (reserve_class),
      .reserve_grant   (reserve_grant),
      .alloc_valid     (alloc_valid),
      .alloc_class     (alloc_class),
      .alloc_grant     (alloc_grant),
      .alloc_id        (alloc_id)
  );

  // Merge message and data responses per initiator
  // Only the data-side grant bit steers the merge
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] ht_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  // The one-hot grant is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [0:0] ht_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] ise_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  // The one-hot grant is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [0:0] ise_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_rr_arb #(
      .N(2)
  ) u_ht_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({ht_data_valid, ht_msg_valid}),
      .accept     (ht_rsp_valid && ht_rsp_ready),
      .grant      (ht_grant),
      .grant_index(ht_grant_index)
  );

  bnc_rr_arb #(
      .N(2)
  ) u_ise_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({ise_data_valid, ise_msg_valid}),
      .accept     (ise_rsp_valid && ise_rsp_ready),
      .grant      (ise_grant),
      .grant_index(ise_grant_index)
  );

  // Keep the offered response until it is taken
  logic ht_hold_q;
  logic ht_held_data_q;
  logic ise_hold_q;
  logic ise_held_data_q;
  logic ht_pick_data;
  logic ise_pick_data;

  assign ht_pick_data  = ht_hold_q ? ht_held_data_q : ht_grant[1];
  assign ise_pick_data = ise_hold_q ? ise_held_data_q : ise_grant[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ht_hold_q  <= 1'b0;
      ise_hold_q <= 1'b0;
    end else begin
      ht_hold_q  <= ht_rsp_valid && !ht_rsp_ready;
      ise_hold_q <= ise_rsp_valid && !ise_rsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    ht_held_data_q  <= ht_pick_data;
    ise_held_data_q <= ise_pick_data;
  end

  assign ht_rsp_valid = ht_msg_valid || ht_data_valid;
  assign ht_rsp = ht_pick_data ? ht_data : ht_msg;
  assign ht_msg_pop = ht_rsp_ready && ht_msg_valid && !ht_pick_data;
  assign ht_data_pop = ht_rsp_ready && ht_data_valid && ht_pick_data;
  assign ise_rsp_valid = ise_msg_valid || ise_data_valid;
  assign ise_rsp = ise_pick_data ? ise_data : ise_msg;
  assign ise_msg_pop = ise_rsp_ready && ise_msg_valid && !ise_pick_data;
  assign ise_data_pop = ise_rsp_ready && ise_data_valid && ise_pick_data;


  // Note which of the controller's requests are reads, by tag
  logic [SLA_HT_TAGS-1:0] ht_acked_q;

  always_ff @(posedge clk) begin
    if (ht_req_fire) begin
      ht_acked_q[ht_req_tag[SLA_HT_TAG_W-1:0]] <= sla_is_acked(ht_req_opcode);
    end
  end

  // Socket completions of reads to acknowledge, Cmp messages and data lines
  always_comb begin
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      owe_valid[slot] = slot_cmp[slot] && ht_acked_q[rx_flit_q.msg[slot].tag[SLA_HT_TAG_W-1:0]];
      owe_tag[slot]   = rx_flit_q.msg[slot].tag;
    end
    owe_valid[SL_MSG_SLOTS] = ht_line_done && ht_acked_q[ht_line_tag[SLA_HT_TAG_W-1:0]];
    owe_tag[SL_MSG_SLOTS]   = ht_line_tag;
  end

  // Count receive buffers freed and return them as credits
  logic [OweW-1:0] owe_req_q;
  logic [OweW-1:0] owe_snp_q;
  logic [OweW-1:0] owe_rsp_q;
  logic [OweW-1:0] owe_dat_q;
  logic [OweW-1:0] rsp_freed;
  logic [OweW-1:0] return_snp;
  logic [OweW-1:0] return_rsp;
  logic [OweW-1:0] return_dat;

  always_comb begin
    rsp_freed = OweW'(ht_msg_pop) + OweW'(ise_msg_pop);
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      rsp_freed = rsp_freed + OweW'(slot_ack[slot] || slot_defer[slot]);
    end
  end

  // Count the token takers that left dispatch a cycle late. They leave on
  // the RRT's readies, and the token sums behind them would otherwise end a
  // path that starts in the RRT. Dispatch registers its REQ credits itself.
  logic [1:0] token_done_q;
  logic token_handed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_done_q   <= '0;
      token_handed_q <= 1'b0;
    end else begin
      token_done_q   <= token_done;
      token_handed_q <= token_handed;
    end
  end

  // Reserve writeback tokens for REQ credit
  logic [OweW-1:0] token_limit;
  logic [OweW-1:0] req_cap;
  logic [OweW-1:0] owe_req_next;

  assign owe_req_next = owe_req_q + OweW'(req_done) - return_req;

  bnc_sla_token #(
      .CountW(OweW)
  ) u_token (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running),
      .slot_req     (slot_req),
      .slot_token   (slot_token),
      .token_done   (token_done_q),
      .token_handed (token_handed_q),
      .req_owed     (owe_req_q),
      .req_owed_next(owe_req_next),
      .req_returned (return_req),
      .req_limit    (token_limit),
      .token        (token)
  );

  // Offer credit only while running
  assign req_cap = (token_limit < req_limit) ? token_limit : req_limit;
  assign return_req = !running ? '0 : (owe_req_q > req_cap) ? req_cap : owe_req_q;
  assign return_snp = !running ? '0
      : (owe_snp_q > OweW'(SLA_MSG_CREDIT_MAX)) ? OweW'(SLA_MSG_CREDIT_MAX) : owe_snp_q;
  assign return_rsp = !running ? '0
      : (owe_rsp_q > OweW'(SLA_MSG_CREDIT_MAX)) ? OweW'(SLA_MSG_CREDIT_MAX) : owe_rsp_q;
  assign return_dat = (!running || ack_backlog) ? '0
      : (owe_dat_q > OweW'(SLA_DAT_CREDIT_MAX)) ? OweW'(SLA_DAT_CREDIT_MAX) : owe_dat_q;

  assign credit_return = '{
          req: SL_MSG_CREDIT_W'(return_req),
          snp: SL_MSG_CREDIT_W'(return_snp),
          rsp: SL_MSG_CREDIT_W'(return_rsp),
          dat: SL_DAT_CREDIT_W'(return_dat)
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owe_req_q <= OweW'(SLA_REQ_DEPTH);
      owe_snp_q <= OweW'(SLA_SNP_DEPTH);
      owe_rsp_q <= OweW'(SLA_RSP_DEPTH);
      owe_dat_q <= OweW'(SLA_DAT_DEPTH);
    end else begin
      owe_req_q <= owe_req_next;
      owe_snp_q <= owe_snp_q + OweW'(snp_answered) - return_snp;
      owe_rsp_q <= owe_rsp_q + rsp_freed - return_rsp;
      owe_dat_q <= owe_dat_q + OweW'(dat_pop) - return_dat;
    end
  end

endmodule
