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
    input logic req_pop,
    input logic req_done,

    // Write data buffers toward dispatch
    output logic wbuf_valid,
    output sla_wbuf_t wbuf_data,
    input logic wbuf_pop,

    // Poisoned line of a completion or snoop answer
    output logic data_poison,

    // Credits received and credits to return
    output sl_credit_t credit_in,
    output sl_credit_t credit_return,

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
    input lb_id_t ht_req_buffer,
    input logic ise_req_fire,
    // Only the low tag bits index the tables; the checker checks the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input sl_tag_t ise_req_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input lb_id_t ise_req_buffer,

    // Socket snoops toward the home tracker
    output logic snp_valid,
    input logic snp_ready,
    output sla_snp_t snp_data,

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
  localparam int DatCountW = $clog2(SLA_DAT_DEPTH + 1);
  localparam int OweW = 5;

  // Input flop
  logic rx_valid_q;
  sl_flit_t rx_flit_q;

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

  assign credit_in = rx_valid_q ? rx_flit_q.credit : '0;

  // Decode the four slots in parallel
  logic [SL_MSG_SLOTS-1:0] slot_req;
  logic [SL_MSG_SLOTS-1:0] slot_write;
  logic [SL_MSG_SLOTS-1:0] slot_snp;
  logic [SL_MSG_SLOTS-1:0] slot_ack;
  logic [SL_MSG_SLOTS-1:0] slot_defer;
  logic [SL_MSG_SLOTS-1:0] slot_cmp;
  logic [SL_MSG_SLOTS-1:0] slot_rsp;
  logic [SL_MSG_SLOTS-1:0][$bits(sla_req_t)-1:0] slot_req_data;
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
      slot_snp[slot] = present && channel == SL_CH_SNP;
      slot_ack[slot] = present && message.opcode == SL_COMP_ACK;
      slot_defer[slot] = present && message.opcode == SL_DEFER;
      slot_cmp[slot] = present && message.opcode == SL_CMP;
      slot_rsp[slot] = present && message.opcode inside {SL_RSP_I, SL_RSP_S};
      slot_req_data[slot] = sla_req_t'{
          opcode: message.opcode,
          tag: message.tag,
          addr: message.addr,
          info: message.info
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
      .WIDTH ($bits(sla_req_t)),
      .DEPTH (SLA_REQ_DEPTH),
      .PUSHES(SL_MSG_SLOTS)
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_req),
      .push_data(slot_req_data),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data (req_data),
      .count    (req_count)
  );

  // Order of the writes whose data is still to come
  logic order_valid;
  logic order_pop;
  logic [0:0] order_uc;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ReqCountW-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_sla_mq #(
      .WIDTH (1),
      .DEPTH (SLA_REQ_DEPTH),
      .PUSHES(SL_MSG_SLOTS)
  ) u_order_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_write),
      .push_data(slot_write_uc),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_uc),
      .count    (order_count)
  );

  // Snoop buffer toward the home tracker
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SnpCountW-1:0] snp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic snp_pop;

  assign snp_pop = snp_valid && snp_ready;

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

  // Data beat buffer
  logic dat_valid;
  logic dat_pop;
  // Valid is implied by the queue and a data error flag travels as poison
  /* verilator lint_off UNUSEDSIGNAL */
  sl_dat_t dat;
  /* verilator lint_on UNUSEDSIGNAL */
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic dat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // DAT credits bound the queue, so its fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DatCountW-1:0] dat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_fifo #(
      .WIDTH($bits(sl_dat_t)),
      .DEPTH(SLA_DAT_DEPTH)
  ) u_dat_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx_valid_q && rx_flit_q.dat.valid),
      .in_ready (dat_in_ready),
      .in_data  (rx_flit_q.dat),
      .out_valid(dat_valid),
      .out_ready(dat_pop),
      .out_data (dat),
      .count    (dat_count)
  );

  // Buffers named by the controller's requests and snoops, and which
  // requests are reads that the controller acknowledges
  lb_id_t [ SLA_HT_TAGS-1:0] ht_buffer_q;
  lb_id_t [SLA_ISE_TAGS-1:0] ise_buffer_q;
  logic   [ SLA_HT_TAGS-1:0] ht_acked_q;

  always_ff @(posedge clk) begin
    if (ht_req_fire) begin
      ht_buffer_q[ht_req_tag[SLA_HT_TAG_W-1:0]] <= ht_req_buffer;
      ht_acked_q[ht_req_tag[SLA_HT_TAG_W-1:0]]  <= sla_is_acked(ht_req_opcode);
    end
    if (ise_req_fire) begin
      ise_buffer_q[ise_req_tag[SLA_ISE_TAG_W-1:0]] <= ise_req_buffer;
    end
  end

  // Stock of write buffers, one queue per class (RRT, UC)
  logic [1:0] stock_valid;
  logic [1:0] stock_pop;
  lb_id_t [1:0] stock_id;
  logic [OweW-1:0] req_limit;
  logic [OweW-1:0] return_req;

  bnc_sla_stock #(
      .CountW(OweW)
  ) u_stock (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running),
      .slot_req     (slot_req),
      .slot_write   (slot_write),
      .slot_write_uc(slot_write_uc),
      .req_returned (return_req),
      .req_limit    (req_limit),
      .stock_valid  (stock_valid),
      .stock_pop    (stock_pop),
      .stock_id     (stock_id),
      .reserve_valid(reserve_valid),
      .reserve_class(reserve_class),
      .reserve_grant(reserve_grant),
      .alloc_valid  (alloc_valid),
      .alloc_class  (alloc_class),
      .alloc_grant  (alloc_grant),
      .alloc_id     (alloc_id)
  );

  // Drain data beats into the pool
  logic dat_write;
  logic dat_first;
  logic dat_last;
  logic [0:0] dat_class;
  lb_class_e write_class;
  logic dat_ok;
  logic wbuf_in_ready;
  logic ht_data_in_ready;
  logic ise_data_in_ready;
  lb_id_t current_id_q;
  lb_class_e current_class_q;
  logic poison_q;
  sla_rsp_t data_rsp;

  // A UcWr carries a single beat, so its beat 0 also ends the write
  assign dat_write = dat.opcode == SL_DAT_WR;
  assign dat_first = dat.beat == '0;
  assign dat_last = (dat.beat == BEAT_IDX_W'(BEATS_PER_LINE - 1)) || (dat_write && order_uc == 1'b1);
  assign dat_class = order_uc;
  assign write_class = (dat_class == 1'b1) ? LB_CLS_UC : LB_CLS_RRT;

  always_comb begin
    dat_ok = 1'b0;
    wr_id  = '0;
    case (dat.opcode)
      SL_DAT_WR: begin
        if (dat_first) begin
          dat_ok = order_valid && stock_valid[dat_class] && (!dat_last || wbuf_in_ready);
          wr_id  = stock_id[dat_class];
        end else begin
          dat_ok = wbuf_in_ready;
          wr_id  = current_id_q;
        end
      end
      SL_DAT_CMP: begin
        dat_ok = !dat_last || ht_data_in_ready;
        wr_id  = ht_buffer_q[dat.tag[SLA_HT_TAG_W-1:0]];
      end
      default: begin
        dat_ok = !dat_last || ise_data_in_ready;
        wr_id  = ise_buffer_q[dat.tag[SLA_ISE_TAG_W-1:0]];
      end
    endcase
  end

  assign wr_valid  = dat_valid && dat_ok;
  assign wr_beat   = dat.beat;
  assign wr_data   = dat.data;
  assign wr_poison = dat.poison;
  assign dat_pop   = wr_valid && wr_ready;
  assign order_pop = dat_pop && dat_write && dat_first;

  always_comb begin
    stock_pop = '0;
    stock_pop[dat_class] = order_pop;
  end

  always_ff @(posedge clk) begin
    if (dat_pop && !dat_last) begin
      current_id_q <= wr_id;
      current_class_q <= write_class;
      poison_q <= dat.poison;
    end
  end

  assign data_rsp = '{
          opcode:
          (
          dat.opcode == SL_DAT_CMP
          ) ?
          SL_CMP
          : (
          (dat.state == MESI_S) ? SL_RSP_S : SL_RSP_I
          ),
          tag: dat.tag,
          state: dat.state,
          has_data: 1'b1,
          poison: poison_q || dat.poison,
          buffer: wr_id
      };

  // Hand complete lines on
  logic wbuf_push;
  sla_wbuf_t wbuf_in;
  logic ht_data_push;
  logic ise_data_push;
  logic ht_data_valid;
  logic ht_data_pop;
  sla_rsp_t ht_data;
  logic ise_data_valid;
  logic ise_data_pop;
  sla_rsp_t ise_data;
  // These queues are pushed only when ready, so their fill levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ReqCountW-1:0] wbuf_count;
  logic [1:0] ht_data_count;
  logic [1:0] ise_data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wbuf_push = dat_pop && dat_last && dat_write;
  assign ht_data_push = dat_pop && dat_last && dat.opcode == SL_DAT_CMP;
  assign ise_data_push = dat_pop && dat_last && dat.opcode == SL_DAT_SNP;
  assign wbuf_in = '{
          id: wr_id,
          buffer_class: dat_first ? write_class : current_class_q,
          poison: (!dat_first && poison_q) || dat.poison
      };
  assign data_poison = (ht_data_push || ise_data_push) && (poison_q || dat.poison);

  bnc_fifo #(
      .WIDTH($bits(sla_wbuf_t)),
      .DEPTH(SLA_REQ_DEPTH)
  ) u_wbuf_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_push),
      .in_ready (wbuf_in_ready),
      .in_data  (wbuf_in),
      .out_valid(wbuf_valid),
      .out_ready(wbuf_pop),
      .out_data (wbuf_data),
      .count    (wbuf_count)
  );

  bnc_fifo #(
      .WIDTH($bits(sla_rsp_t)),
      .DEPTH(2)
  ) u_ht_data_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ht_data_push),
      .in_ready (ht_data_in_ready),
      .in_data  (data_rsp),
      .out_valid(ht_data_valid),
      .out_ready(ht_data_pop),
      .out_data (ht_data),
      .count    (ht_data_count)
  );

  bnc_fifo #(
      .WIDTH($bits(sla_rsp_t)),
      .DEPTH(2)
  ) u_ise_data_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ise_data_push),
      .in_ready (ise_data_in_ready),
      .in_data  (data_rsp),
      .out_valid(ise_data_valid),
      .out_ready(ise_data_pop),
      .out_data (ise_data),
      .count    (ise_data_count)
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

  // Socket completions of reads to acknowledge, Cmp messages and data lines
  always_comb begin
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      owe_valid[slot] = slot_cmp[slot] && ht_acked_q[rx_flit_q.msg[slot].tag[SLA_HT_TAG_W-1:0]];
      owe_tag[slot]   = rx_flit_q.msg[slot].tag;
    end
    owe_valid[SL_MSG_SLOTS] = ht_data_push && ht_acked_q[dat.tag[SLA_HT_TAG_W-1:0]];
    owe_tag[SL_MSG_SLOTS]   = dat.tag;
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

  // Offer credit only while running
  assign return_req = !running ? '0 : (owe_req_q > req_limit) ? req_limit : owe_req_q;
  assign return_snp = !running ? '0
      : (owe_snp_q > OweW'(SLA_MSG_CREDIT_MAX)) ? OweW'(SLA_MSG_CREDIT_MAX) : owe_snp_q;
  assign return_rsp = !running ? '0
      : (owe_rsp_q > OweW'(SLA_MSG_CREDIT_MAX)) ? OweW'(SLA_MSG_CREDIT_MAX) : owe_rsp_q;
  assign return_dat = !running ? '0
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
      owe_req_q <= owe_req_q + OweW'(req_done) - return_req;
      owe_snp_q <= owe_snp_q + OweW'(snp_pop) - return_snp;
      owe_rsp_q <= owe_rsp_q + rsp_freed - return_rsp;
      owe_dat_q <= owe_dat_q + OweW'(dat_pop) - return_dat;
    end
  end

endmodule
