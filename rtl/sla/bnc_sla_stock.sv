// Socket write buffer stock

module bnc_sla_stock
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
#(
    parameter int CountW = 5
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Requests decoded this cycle, and the writes among them by class
    input logic [SL_MSG_SLOTS-1:0] slot_req,
    input logic [SL_MSG_SLOTS-1:0] slot_write,
    input logic [SL_MSG_SLOTS-1:0][0:0] slot_write_uc,

    // REQ credits returned this cycle, and the most that may be returned
    input  logic [CountW-1:0] req_returned,
    output logic [CountW-1:0] req_limit,

    // Buffers for the first beat of each write, per class (RRT, UC)
    output logic   [1:0] stock_valid,
    input  logic   [1:0] stock_pop,
    output lb_id_t [1:0] stock_id,

    // Pool reservation and allocation
    output logic reserve_valid,
    output lb_class_e reserve_class,
    input logic reserve_grant,
    output logic alloc_valid,
    output lb_class_e alloc_class,
    input logic alloc_grant,
    input lb_id_t alloc_id
);

  localparam int StockCountW = $clog2(SLA_STOCK + 1);

  // One queue of allocated buffers per class
  logic [1:0] stock_push;
  logic [1:0][StockCountW-1:0] stock_count;
  logic [1:0][StockCountW-1:0] reserved_q;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] stock_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] want_reserve;
  logic [1:0] want_alloc;
  logic reserve_pick;
  logic reserve_sent_valid;
  logic reserve_sent_uc;
  logic reserve_answer_valid;
  logic reserve_answer_uc;
  logic reserve_answer_grant;
  logic alloc_pick;
  logic turn_q;

  for (genvar cls = 0; cls < 2; cls++) begin : g_stock
    assign stock_push[cls] = alloc_valid && alloc_grant && alloc_pick == cls[0];

    bnc_fifo #(
        .WIDTH(LB_ID_W),
        .DEPTH(SLA_STOCK)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (stock_push[cls]),
        .in_ready (stock_in_ready[cls]),
        .in_data  (alloc_id),
        .out_valid(stock_valid[cls]),
        .out_ready(stock_pop[cls]),
        .out_data (stock_id[cls]),
        .count    (stock_count[cls])
    );

    assign want_reserve[cls] = running && (StockCountW'(stock_count[cls] + reserved_q[cls]) +
        StockCountW'(reserve_sent_valid && reserve_sent_uc == cls[0]) +
        StockCountW'(reserve_answer_valid && reserve_answer_uc == cls[0]) < StockCountW'(SLA_STOCK));
    assign want_alloc[cls] = reserved_q[cls] != '0;
  end

  // Refill the stock, taking turns between the classes
  assign reserve_pick = want_reserve[1] && (!want_reserve[0] || turn_q);
  assign alloc_pick   = want_alloc[1] && (!want_alloc[0] || turn_q);
  bnc_lbp_reserve #(
      .TAG_W(1)
  ) u_reserve (
      .clk          (clk),
      .rst_n        (rst_n),
      .ask_valid    (|want_reserve),
      .ask_class    (reserve_pick ? LB_CLS_UC : LB_CLS_RRT),
      .ask_tag      (reserve_pick),
      .sent_valid   (reserve_sent_valid),
      .sent_tag     (reserve_sent_uc),
      .answer_valid (reserve_answer_valid),
      .answer_tag   (reserve_answer_uc),
      .answer_grant (reserve_answer_grant),
      .reserve_valid(reserve_valid),
      .reserve_class(reserve_class),
      .reserve_grant(reserve_grant)
  );

  assign alloc_valid = |want_alloc;
  assign alloc_class = alloc_pick ? LB_CLS_UC : LB_CLS_RRT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
      turn_q <= 1'b0;
    end else begin
      turn_q <= !turn_q;
      for (int cls = 0; cls < 2; cls++) begin
        reserved_q[cls] <= reserved_q[cls]
            + StockCountW'(reserve_answer_grant && reserve_answer_uc == cls[0])
            - StockCountW'(alloc_valid && alloc_grant && alloc_pick == cls[0]);
      end
    end
  end

  // Count REQ credits that the socket holds unused, and writes whose first
  // beat has not yet taken its buffer
  logic [CountW-1:0] held_q;
  logic [CountW-1:0] arrived;
  logic [1:0][CountW-1:0] waiting_q;
  logic [1:0][CountW-1:0] waiting_new;
  logic [1:0][CountW-1:0] room;
  logic [CountW-1:0] room_min;

  always_comb begin
    arrived = '0;
    waiting_new = '0;
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      arrived = arrived + CountW'(slot_req[slot]);
      waiting_new[slot_write_uc[slot]] = waiting_new[slot_write_uc[slot]]
          + CountW'(slot_write[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      waiting_q <= '0;
    end else begin
      held_q <= held_q + req_returned - arrived;
      for (int cls = 0; cls < 2; cls++) begin
        waiting_q[cls] <= waiting_q[cls] + waiting_new[cls] - CountW'(stock_pop[cls]);
      end
    end
  end

  // Any REQ credit can bring a write of either class. Return a credit only
  // while each stock covers every such credit and every write still waiting
  // for its first beat, so write data never waits for a buffer and never
  // holds up the data of other transactions queued behind it.
  always_comb begin
    for (int cls = 0; cls < 2; cls++) begin
      room[cls] = CountW'(stock_count[cls]) - held_q - waiting_q[cls];
    end
    room_min  = (room[0] < room[1]) ? room[0] : room[1];
    req_limit = (room_min < CountW'(SLA_MSG_CREDIT_MAX)) ? room_min : CountW'(SLA_MSG_CREDIT_MAX);
  end

endmodule
