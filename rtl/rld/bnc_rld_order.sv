// Directory answer reorder buffer

module bnc_rld_order #(
    parameter  int unsigned SOURCES = 4,
    parameter  int unsigned SLOTS   = 12,
    parameter  int unsigned TAG_W   = 8,
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned SlotW   = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned CountW  = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Requests in client order
    input  logic             issue,
    input  logic [TAG_W-1:0] issue_tag,
    output logic [SlotW-1:0] issue_slot,
    output logic             room,

    // Answers from the banks, in any order across sources
    input logic [SOURCES-1:0]             answer_valid,
    input logic [SOURCES-1:0][ SlotW-1:0] answer_slot,
    input logic [SOURCES-1:0][DATA_W-1:0] answer_data,

    // Answers in client order
    output logic              out_valid,
    output logic [ SlotW-1:0] out_slot,
    output logic [ TAG_W-1:0] out_tag,
    output logic [DATA_W-1:0] out_data
);

  logic [ SlotW-1:0]             head_q;
  logic [ SlotW-1:0]             tail_q;
  logic [CountW-1:0]             count_q;
  logic [ SLOTS-1:0]             filled_q;
  logic [ SLOTS-1:0][ TAG_W-1:0] tag_q;
  logic [ SLOTS-1:0][DATA_W-1:0] data_q;
  logic                          arriving;
  logic [DATA_W-1:0]             arriving_data;
  logic                          pop;

  // Take the head's answer straight from its bank when it arrives, so an
  // answer that finds nothing ahead of it loses no cycle
  always_comb begin
    arriving      = 1'b0;
    arriving_data = '0;
    for (int source = 0; source < int'(SOURCES); source++) begin
      if (answer_valid[source] && answer_slot[source] == head_q) begin
        arriving      = 1'b1;
        arriving_data = arriving_data | answer_data[source];
      end
    end
  end

  assign pop        = filled_q[head_q] || arriving;
  assign out_valid  = pop;
  assign out_slot   = head_q;
  assign out_tag    = tag_q[head_q];
  assign out_data   = filled_q[head_q] ? data_q[head_q] : arriving_data;
  assign issue_slot = tail_q;
  assign room       = count_q != CountW'(SLOTS);

  // Advance the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      filled_q <= '0;
    end else begin
      count_q <= count_q + CountW'(issue) - CountW'(pop);
      if (issue) begin
        tail_q <= (tail_q == SlotW'(SLOTS - 1)) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == SlotW'(SLOTS - 1)) ? '0 : head_q + 1'b1;
      end
      for (int source = 0; source < int'(SOURCES); source++) begin
        if (answer_valid[source] && !(pop && answer_slot[source] == head_q)) begin
          filled_q[answer_slot[source]] <= 1'b1;
        end
      end
      if (pop) begin
        filled_q[head_q] <= 1'b0;
      end
    end
  end

  // Store tags and answers
  always_ff @(posedge clk) begin
    if (issue) begin
      tag_q[tail_q] <= issue_tag;
    end
    for (int source = 0; source < int'(SOURCES); source++) begin
      if (answer_valid[source]) begin
        data_q[answer_slot[source]] <= answer_data[source];
      end
    end
  end

endmodule
