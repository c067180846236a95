// Tracker completion input

module bnc_sla_cmp_in
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Completion offered by one tracker
    input logic in_valid,
    output logic in_ready,
    input sla_cmp_in_t in_entry,
    input logic in_may_carry_data,
    output logic data_room,
    input sla_age_t rsp_age,

    // Snoop engine query on behalf of an Inv
    input logic inv_query,
    input line_addr_t inv_line,

    // Queue heads, by kind
    output logic [SLA_CMP_KINDS-1:0] head_valid,
    input logic [SLA_CMP_KINDS-1:0] head_ready,
    output sla_cmp_in_t [SLA_CMP_KINDS-1:0] head,
    output sla_age_t [SLA_CMP_KINDS-1:0] head_age,
    output logic [SLA_CMP_KINDS-1:0] head_use_once,

    // Lines of reads queued or offered, for the CompAck table
    output logic [SLA_CMP_IN_WAITS-1:0] wait_valid,
    output line_addr_t [SLA_CMP_IN_WAITS-1:0] wait_line,
    output logic [SLA_CMP_IN_WAITS-1:0] wait_owned,
    output logic [SLA_CMP_IN_WAITS-1:0] wait_use_once
);

  localparam int CountW = $clog2(SLA_CMP_IN_DATA_DEPTH + 1);

  logic [SLA_CMP_KINDS-1:0] queue_ready;
  logic [CountW-1:0] data_count;
  line_addr_t arrive_line;
  logic arrive_acked;
  logic arrive_owned;
  logic arrive_use_once;

  // Take a Cmp whenever its own queue has room. A completion that may carry
  // data also needs room in the data queue, and the check uses the offered
  // flags rather than the data decision, which waits for a tag lookup.
  assign in_ready = queue_ready[SLA_CMP_KIND_MSG]
      && (queue_ready[SLA_CMP_KIND_DATA] || !in_may_carry_data);

  // Count an offer that may carry data as queued, taken or not, and keep a
  // place for the offer that the tracker loads while the flag is a cycle old
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_room <= 1'b0;
    end else begin
      data_room <= ((CountW + 1)'(data_count)
          + (CountW + 1)'(in_valid && in_may_carry_data)) < (CountW + 1)'(SLA_CMP_IN_DATA_DEPTH - 1);
    end
  end

  // Age a completion from the cycle its tracker first offered it. An offer
  // can wait for room here while younger Defers and CompAcks take their ages,
  // and an age taken at the hand-over would let all of them pass it.
  logic offer_waiting_q;
  sla_age_t offer_age_q;
  sla_age_t arrive_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_waiting_q <= 1'b0;
    end else begin
      offer_waiting_q <= in_valid && !in_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!offer_waiting_q) offer_age_q <= rsp_age;
  end

  assign arrive_age = offer_waiting_q ? offer_age_q : rsp_age;

  assign arrive_line = line_of(in_entry.addr);
  assign arrive_acked = in_entry.cmp.ack;
  assign arrive_owned = in_entry.cmp.state == MESI_M;
  assign arrive_use_once = in_entry.cmp.state == MESI_I
      || (inv_query && !arrive_owned && arrive_line == inv_line);

  for (genvar kind = 0; kind < SLA_CMP_KINDS; kind++) begin : g_kind
    localparam int Depth = (kind == SLA_CMP_KIND_DATA) ? SLA_CMP_IN_DATA_DEPTH : SLA_CMP_IN_DEPTH;
    localparam int FirstWait = (kind == SLA_CMP_KIND_DATA) ? SLA_CMP_IN_DEPTH : 0;
    localparam int SlotW = $clog2(Depth);
    logic mine;
    logic push;
    logic pop;
    // Only the data queue's fill level is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(Depth+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Depth-1:0] line_valid_q;
    line_addr_t [Depth-1:0] line_q;
    logic [Depth-1:0] owned_q;
    logic [Depth-1:0] use_once_q;
    logic [SlotW-1:0] write_slot_q;
    logic [SlotW-1:0] read_slot_q;

    assign mine = in_entry.cmp.data == (kind == SLA_CMP_KIND_DATA);
    assign push = in_valid && in_ready && mine;
    assign pop  = head_valid[kind] && head_ready[kind];

    // Queue each completion with its age
    bnc_fifo #(
        .WIDTH($bits(sla_cmp_in_t) + SLA_AGE_W),
        .DEPTH(Depth)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (queue_ready[kind]),
        .in_data  ({in_entry, arrive_age}),
        .out_valid(head_valid[kind]),
        .out_ready(head_ready[kind]),
        .out_data ({head[kind], head_age[kind]}),
        .count    (count)
    );

    if (kind == SLA_CMP_KIND_DATA) begin : g_count
      assign data_count = CountW'(count);
    end

    // Shadow the queued lines of reads, because a completion the tracker has
    // handed over must keep its line busy for the snoop engine until it is in
    // the table. An Inv for the line marks a shared grant use-once instead.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_valid_q <= '0;
        use_once_q   <= '0;
        write_slot_q <= '0;
        read_slot_q  <= '0;
      end else begin
        for (int slot = 0; slot < Depth; slot++) begin
          if (inv_query && line_valid_q[slot] && !owned_q[slot] && line_q[slot] == inv_line) begin
            use_once_q[slot] <= 1'b1;
          end
        end
        if (pop) begin
          line_valid_q[read_slot_q] <= 1'b0;
          read_slot_q <= read_slot_q + 1'b1;
        end
        if (push) begin
          line_valid_q[write_slot_q] <= arrive_acked;
          use_once_q[write_slot_q] <= arrive_use_once;
          write_slot_q <= write_slot_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        line_q[write_slot_q]  <= arrive_line;
        owned_q[write_slot_q] <= arrive_owned;
      end
    end

    assign head_use_once[kind] = line_valid_q[read_slot_q] && use_once_q[read_slot_q];

    for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
      assign wait_valid[FirstWait+slot] = line_valid_q[slot];
      assign wait_line[FirstWait+slot] = line_q[slot];
      assign wait_owned[FirstWait+slot] = owned_q[slot];
      assign wait_use_once[FirstWait+slot] = use_once_q[slot];
    end
  end

  // Report the offered line too, taken or not, because the tracker may hand
  // it over after a snoop engine query
  assign wait_valid[SLA_CMP_IN_WAITS-1] = in_valid && arrive_acked;
  assign wait_line[SLA_CMP_IN_WAITS-1] = arrive_line;
  assign wait_owned[SLA_CMP_IN_WAITS-1] = arrive_owned;
  assign wait_use_once[SLA_CMP_IN_WAITS-1] = arrive_use_once;

endmodule
