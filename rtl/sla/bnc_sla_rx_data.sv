// Socket link receive data path

module bnc_sla_rx_data
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // Flit held in the input flop
    input logic flit_valid,
    input sl_dat_t flit_dat,
    input logic [SL_MSG_SLOTS-1:0] slot_req,
    input logic [SL_MSG_SLOTS-1:0] slot_write,
    input logic [SL_MSG_SLOTS-1:0][0:0] slot_write_uc,

    // REQ credits returned and the limit the stock allows
    input  logic [SLA_OWE_W-1:0] req_returned,
    output logic [SLA_OWE_W-1:0] req_limit,

    // Beat taken from the data buffer, which frees a DAT credit
    output logic dat_pop,

    // Buffers named by the controller's own requests and snoops
    input logic ht_req_fire,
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

    // Write data buffers toward dispatch
    output logic wbuf_valid,
    output sla_wbuf_t wbuf_data,
    input logic wbuf_pop,
    output logic wbuf_filled,

    // Complete lines toward the home tracker and the snoop engine
    output logic ht_data_valid,
    input logic ht_data_pop,
    output sla_rsp_t ht_data,
    output logic ise_data_valid,
    input logic ise_data_pop,
    output sla_rsp_t ise_data,

    // Socket data line completing one of the controller's own requests
    output logic ht_line_done,
    output sl_tag_t ht_line_tag,

    // Poisoned line of a completion or snoop answer, and its address
    output logic data_poison,
    output pa_t  data_poison_addr,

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
  localparam int DatCountW = $clog2(SLA_DAT_DEPTH + 1);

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

  // Data beat buffer
  logic dat_valid;
  // Valid is implied by the queue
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
      .in_valid (flit_valid && flit_dat.valid),
      .in_ready (dat_in_ready),
      .in_data  (flit_dat),
      .out_valid(dat_valid),
      .out_ready(dat_pop),
      .out_data (dat),
      .count    (dat_count)
  );

  // Buffers and lines named by the controller's requests and snoops
  lb_id_t     [ SLA_HT_TAGS-1:0] ht_buffer_q;
  lb_id_t     [SLA_ISE_TAGS-1:0] ise_buffer_q;
  line_addr_t [ SLA_HT_TAGS-1:0] ht_line_q;
  line_addr_t [SLA_ISE_TAGS-1:0] ise_line_q;

  always_ff @(posedge clk) begin
    if (ht_req_fire) begin
      ht_buffer_q[ht_req_tag[SLA_HT_TAG_W-1:0]] <= ht_req_buffer;
      ht_line_q[ht_req_tag[SLA_HT_TAG_W-1:0]]   <= line_of(ht_req_addr);
    end
    if (ise_req_fire) begin
      ise_buffer_q[ise_req_tag[SLA_ISE_TAG_W-1:0]] <= ise_req_buffer;
      ise_line_q[ise_req_tag[SLA_ISE_TAG_W-1:0]]   <= line_of(ise_req_addr);
    end
  end

  // Stock of write buffers, one queue per class (RRT, UC)
  logic   [1:0] stock_valid;
  logic   [1:0] stock_pop;
  lb_id_t [1:0] stock_id;

  bnc_sla_stock #(
      .CountW(SLA_OWE_W)
  ) u_stock (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running),
      .slot_req     (slot_req),
      .slot_write   (slot_write),
      .slot_write_uc(slot_write_uc),
      .req_returned (req_returned),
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
  logic dat_drop;
  logic wbuf_in_ready;
  logic ht_data_in_ready;
  logic ise_data_in_ready;
  lb_id_t current_id_q;
  lb_class_e current_class_q;
  logic poison_q;
  sla_rsp_t data_rsp;

  // A UcWr carries a single beat, so its beat 0 also ends the write, and so
  // does the socket's answer to a UcRd of the uncached target
  logic dat_word;

  assign dat_write = dat.opcode == SL_DAT_WR;
  assign dat_first = dat.beat == '0;
  assign dat_word = dat.opcode == SL_DAT_CMP && sla_is_uc_tag(dat.tag);
  assign dat_last = (dat.beat == BEAT_IDX_W'(BEATS_PER_LINE - 1)) || (dat_write && order_uc == 1'b1)
      || dat_word;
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

  // Drop the data of a snoop answer whose tag asks for it, without a pool write
  assign dat_drop  = dat.opcode == SL_DAT_SNP && dat.tag[SL_SNOOP_DROP_BIT];
  assign wr_valid  = dat_valid && dat_ok && !dat_drop;
  assign wr_beat   = dat.beat;
  assign wr_data   = dat.data;
  assign wr_poison = dat.poison || dat.error;
  assign dat_pop   = dat_valid && dat_ok && (wr_ready || dat_drop);
  assign order_pop = dat_pop && dat_write && dat_first;

  always_comb begin
    stock_pop = '0;
    stock_pop[dat_class] = order_pop;
  end

  always_ff @(posedge clk) begin
    if (dat_pop && !dat_last) begin
      current_id_q <= wr_id;
      current_class_q <= write_class;
      poison_q <= dat.poison || dat.error;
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
          poison: (!dat_first && poison_q) || dat.poison || dat.error,
          buffer: wr_id
      };

  // Hand complete lines on
  logic wbuf_push;
  sla_wbuf_t wbuf_in;
  logic ht_data_push;
  logic ise_data_push;
  // These queues are pushed only when ready, so their fill levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ReqCountW-1:0] wbuf_count;
  logic [1:0] ht_data_count;
  logic [1:0] ise_data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wbuf_push = dat_pop && dat_last && dat_write;
  assign wbuf_filled = wbuf_push;
  assign ht_data_push = dat_pop && dat_last && dat.opcode == SL_DAT_CMP;
  assign ise_data_push = dat_pop && dat_last && dat.opcode == SL_DAT_SNP;
  assign wbuf_in = '{
          id: wr_id,
          buffer_class: dat_first ? write_class : current_class_q,
          poison: (!dat_first && poison_q) || dat.poison || dat.error
      };
  assign data_poison = (ht_data_push || ise_data_push) && ((!dat_first && poison_q) || dat.poison || dat.error);
  assign data_poison_addr = pa_of(
      ht_data_push ? ht_line_q[dat.tag[SLA_HT_TAG_W-1:0]] : ise_line_q[dat.tag[SLA_ISE_TAG_W-1:0]]
  );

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

  // Owe the CompAck when the completion's last beat arrives rather than when
  // it leaves the queue, because a write beat ahead of it may wait there for
  // its write buffer queue without bound
  assign ht_line_done = flit_valid && flit_dat.valid && flit_dat.opcode == SL_DAT_CMP
      && flit_dat.beat == BEAT_IDX_W'(BEATS_PER_LINE - 1);
  assign ht_line_tag = flit_dat.tag;

endmodule
