// Home tracker stream queues

module bnc_sla_stream
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Home tracker requests and snoop answers
    input logic req_valid,
    output logic req_ready,
    input sla_ht_t req_data,
    input logic answer_valid,
    output logic answer_ready,
    input sla_ht_t answer_data,

    // Requests in order
    output logic req_head_valid,
    output sla_ht_t req_head,
    input logic req_pop,

    // Oldest answer that no earlier writeback of its line holds back
    output logic answer_head_valid,
    output sla_ht_t answer_head,
    input logic answer_pop
);

  localparam int unsigned Depth = SLA_HT_DEPTH;
  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Answers = SLA_ANSWER_DEPTH;
  localparam int unsigned AnswerIndexW = (Answers > 1) ? $clog2(Answers) : 1;
  localparam int unsigned AnswerCountW = $clog2(Answers + 1);
  localparam int unsigned ReqCountW = $clog2(Depth + 1);

  // Requests keep their order in a FIFO
  logic req_push;
  logic req_take;
  // Pushes wait for ready, so the fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ReqCountW-1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_push = req_valid && req_ready;
  assign req_take = req_head_valid && req_pop;

  bnc_fifo #(
      .WIDTH($bits(sla_ht_t)),
      .DEPTH(Depth)
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (req_ready),
      .in_data  (req_data),
      .out_valid(req_head_valid),
      .out_ready(req_pop),
      .out_data (req_head),
      .count    (req_count)
  );

  // Note the writebacks among the queued requests, kept in step with the FIFO
  logic [Depth-1:0] wb_valid_q;
  line_addr_t [Depth-1:0] wb_line_q;
  logic [IndexW-1:0] wr_index_q;
  logic [IndexW-1:0] rd_index_q;
  logic [Depth-1:0] wb_leave;
  logic req_is_wb;

  assign req_is_wb = req_data.opcode inside {SL_WB_MTOI, SL_WB_MTOS};
  assign wb_leave = req_take ? (Depth'(1) << rd_index_q) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= '0;
      wr_index_q <= '0;
      rd_index_q <= '0;
    end else begin
      logic [Depth-1:0] next;
      next = wb_valid_q & ~wb_leave;
      if (req_push) begin
        next[wr_index_q] = req_is_wb;
        wr_index_q <= (wr_index_q == IndexW'(Depth - 1)) ? '0 : wr_index_q + 1'b1;
      end
      if (req_take) begin
        rd_index_q <= (rd_index_q == IndexW'(Depth - 1)) ? '0 : rd_index_q + 1'b1;
      end
      wb_valid_q <= next;
    end
  end

  always_ff @(posedge clk) begin
    if (req_push) begin
      wb_line_q[wr_index_q] <= line_of(req_data.addr);
    end
  end

  // An answer waits for every writeback of its line given before it. A
  // request taken in the same cycle counts as the earlier one.
  logic [Depth-1:0] arrive_wait;
  line_addr_t answer_line;

  assign answer_line = line_of(answer_data.addr);

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      arrive_wait[entry] = wb_valid_q[entry] && !wb_leave[entry]
          && wb_line_q[entry] == answer_line;
    end
    if (req_push && req_is_wb && line_of(req_data.addr) == answer_line) begin
      arrive_wait[wr_index_q] = 1'b1;
    end
  end

  // Answers sit oldest first in slots that close up as one leaves
  logic [Answers-1:0] slot_valid_q;
  sla_ht_t [Answers-1:0] slot_data_q;
  logic [Answers-1:0][Depth-1:0] slot_wait_q;
  logic [AnswerCountW-1:0] slot_count_q;
  logic [Answers-1:0] slot_free_to_go;
  logic pick_found;
  logic [Answers-1:0] pick_onehot;
  logic [AnswerIndexW-1:0] pick_index;
  logic answer_push;
  logic answer_take;

  assign answer_ready = slot_count_q < AnswerCountW'(Answers);
  assign answer_push  = answer_valid && answer_ready;

  always_comb begin
    for (int slot = 0; slot < Answers; slot++) begin
      slot_free_to_go[slot] = slot_valid_q[slot] && slot_wait_q[slot] == '0;
    end
  end

  bnc_ffs #(
      .N(Answers)
  ) u_answer_pick (
      .request(slot_free_to_go),
      .found  (pick_found),
      .onehot (pick_onehot),
      .index  (pick_index)
  );

  always_comb begin
    answer_head = '0;
    for (int slot = 0; slot < Answers; slot++) begin
      answer_head = answer_head | (pick_onehot[slot] ? slot_data_q[slot] : '0);
    end
  end

  assign answer_head_valid = pick_found;
  assign answer_take = pick_found && answer_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_wait_q  <= '0;
      slot_count_q <= '0;
    end else begin
      logic [Answers-1:0] valid_next;
      logic [Answers-1:0][Depth-1:0] wait_next;
      logic [AnswerCountW-1:0] count_next;

      // Close the gap left by the answer that leaves
      for (int slot = 0; slot < Answers; slot++) begin
        if (answer_take && AnswerIndexW'(slot) >= pick_index) begin
          valid_next[slot] = (slot + 1 < Answers) ? slot_valid_q[(slot+1)%Answers] : 1'b0;
          wait_next[slot]  = (slot + 1 < Answers) ? slot_wait_q[(slot+1)%Answers] : '0;
        end else begin
          valid_next[slot] = slot_valid_q[slot];
          wait_next[slot]  = slot_wait_q[slot];
        end
        wait_next[slot] = wait_next[slot] & ~wb_leave;
      end
      count_next = slot_count_q - AnswerCountW'(answer_take);

      // Add the new answer behind the others
      if (answer_push) begin
        valid_next[count_next[AnswerIndexW-1:0]] = 1'b1;
        wait_next[count_next[AnswerIndexW-1:0]]  = arrive_wait;
        count_next = count_next + 1'b1;
      end

      slot_valid_q <= valid_next;
      slot_wait_q  <= wait_next;
      slot_count_q <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    logic [AnswerCountW-1:0] write_slot;
    write_slot = slot_count_q - AnswerCountW'(answer_take);
    for (int slot = 0; slot < Answers; slot++) begin
      if (answer_push && AnswerCountW'(slot) == write_slot) begin
        slot_data_q[slot] <= answer_data;
      end else if (answer_take && AnswerIndexW'(slot) >= pick_index && slot + 1 < Answers) begin
        slot_data_q[slot] <= slot_data_q[(slot+1)%Answers];
      end
    end
  end

endmodule
