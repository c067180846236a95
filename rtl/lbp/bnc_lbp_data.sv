// Line buffer storage banks and ports

module bnc_lbp_data
  import bnc_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned WRITERS = 3,
    parameter int unsigned READERS = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [WRITERS-1:0] wr_valid,
    output logic [WRITERS-1:0] wr_ready,
    input lb_id_t [WRITERS-1:0] wr_id,
    input logic [WRITERS-1:0][BEAT_IDX_W-1:0] wr_beat,
    input beat_t [WRITERS-1:0] wr_data,
    input logic [WRITERS-1:0] wr_poison,

    input logic [READERS-1:0] rd_req_valid,
    output logic [READERS-1:0] rd_req_ready,
    input lb_id_t [READERS-1:0] rd_req_id,
    input logic [READERS-1:0][BEAT_IDX_W-1:0] rd_req_beat,
    output logic [READERS-1:0] rd_rsp_valid,
    input logic [READERS-1:0] rd_rsp_ready,
    output beat_t [READERS-1:0] rd_rsp_data,
    output logic [READERS-1:0] rd_rsp_poison
);

  // Two buffers' beats side by side fill eight banks
  localparam int unsigned BANK_ID_BITS = 2;
  localparam int unsigned BANKS = (1 << BANK_ID_BITS) * BEATS_PER_LINE;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = ENTRIES / (1 << BANK_ID_BITS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ID_W = $clog2(ENTRIES);
  localparam int unsigned PORTS = WRITERS + READERS;
  localparam int unsigned PORT_W = $clog2(PORTS);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ID_W+BEAT_IDX_W-1:0] slot_t;

  // Each helper takes only its own bits of the buffer ID, and a small pool
  // uses fewer ID bits than the type holds
  // verilator lint_off UNUSEDSIGNAL
  function automatic bank_t bank_of(input lb_id_t id, input logic [BEAT_IDX_W-1:0] beat);
    return {id[BANK_ID_BITS-1:0], beat};
  endfunction

  function automatic row_t row_of(input lb_id_t id);
    return id[ID_W-1:BANK_ID_BITS];
  endfunction

  function automatic slot_t slot_of(input lb_id_t id, input logic [BEAT_IDX_W-1:0] beat);
    return {id[ID_W-1:0], beat};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Write queues keep their entries visible for the read-after-write check
  logic [WRITERS-1:0][QUEUE_DEPTH-1:0] wq_valid;
  lb_id_t [WRITERS-1:0][QUEUE_DEPTH-1:0] wq_id;
  logic [WRITERS-1:0][QUEUE_DEPTH-1:0][BEAT_IDX_W-1:0] wq_beat;
  beat_t [WRITERS-1:0][QUEUE_DEPTH-1:0] wq_data;
  logic [WRITERS-1:0][QUEUE_DEPTH-1:0] wq_poison;
  logic [WRITERS-1:0] wq_pop;

  // Read request queues
  logic [READERS-1:0][QUEUE_DEPTH-1:0] rq_valid;
  lb_id_t [READERS-1:0][QUEUE_DEPTH-1:0] rq_id;
  logic [READERS-1:0][QUEUE_DEPTH-1:0][BEAT_IDX_W-1:0] rq_beat;
  logic [READERS-1:0] rq_pop;

  // Leave the reset gate of the readies to the pool's port
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      wr_ready[w] = !wq_valid[w][QUEUE_DEPTH-1];
    end
    for (int r = 0; r < READERS; r++) begin
      rd_req_ready[r] = !rq_valid[r][QUEUE_DEPTH-1];
    end
  end

  // Shift on pop, append at the first free slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_valid <= '0;
      rq_valid <= '0;
    end else begin
      for (int w = 0; w < WRITERS; w++) begin
        logic [QUEUE_DEPTH-1:0] valid_next;
        valid_next = wq_valid[w];
        if (wq_pop[w]) begin
          valid_next = valid_next >> 1;
        end
        if (wr_valid[w] && wr_ready[w]) begin
          valid_next = (valid_next << 1) | QUEUE_DEPTH'(1);
        end
        wq_valid[w] <= valid_next;
      end
      for (int r = 0; r < READERS; r++) begin
        logic [QUEUE_DEPTH-1:0] valid_next;
        valid_next = rq_valid[r];
        if (rq_pop[r]) begin
          valid_next = valid_next >> 1;
        end
        if (rd_req_valid[r] && rd_req_ready[r]) begin
          valid_next = (valid_next << 1) | QUEUE_DEPTH'(1);
        end
        rq_valid[r] <= valid_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      int fill;
      fill = 0;
      for (int s = 0; s < QUEUE_DEPTH; s++) begin
        fill += int'(wq_valid[w][s]);
      end
      if (wq_pop[w]) begin
        for (int s = 0; s < QUEUE_DEPTH - 1; s++) begin
          wq_id[w][s] <= wq_id[w][s+1];
          wq_beat[w][s] <= wq_beat[w][s+1];
          wq_data[w][s] <= wq_data[w][s+1];
          wq_poison[w][s] <= wq_poison[w][s+1];
        end
        fill -= 1;
      end
      if (wr_valid[w] && wr_ready[w]) begin
        wq_id[w][fill] <= wr_id[w];
        wq_beat[w][fill] <= wr_beat[w];
        wq_data[w][fill] <= wr_data[w];
        wq_poison[w][fill] <= wr_poison[w];
      end
    end
    for (int r = 0; r < READERS; r++) begin
      int fill;
      fill = 0;
      for (int s = 0; s < QUEUE_DEPTH; s++) begin
        fill += int'(rq_valid[r][s]);
      end
      if (rq_pop[r]) begin
        for (int s = 0; s < QUEUE_DEPTH - 1; s++) begin
          rq_id[r][s] <= rq_id[r][s+1];
          rq_beat[r][s] <= rq_beat[r][s+1];
        end
        fill -= 1;
      end
      if (rd_req_valid[r] && rd_req_ready[r]) begin
        rq_id[r][fill] <= rd_req_id[r];
        rq_beat[r][fill] <= rd_req_beat[r];
      end
    end
  end

  // Reads wait for queued writes to the same beat and for response space
  logic [READERS-1:0] read_blocked;
  logic [READERS-1:0][RSP_COUNT_W-1:0] rsp_count;
  logic [READERS-1:0][1:0] inflight;

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      read_blocked[r] = (RSP_COUNT_W'(rsp_count[r]) + RSP_COUNT_W'(inflight[r]))
                        >= RSP_COUNT_W'(RSP_DEPTH);
      for (int w = 0; w < WRITERS; w++) begin
        for (int s = 0; s < QUEUE_DEPTH; s++) begin
          if (wq_valid[w][s]
              && (slot_of(wq_id[w][s], wq_beat[w][s]) == slot_of(rq_id[r][0], rq_beat[r][0])))
          begin
            read_blocked[r] = 1'b1;
          end
        end
      end
    end
  end

  // Arbitrate every bank among the port heads that target it
  logic [BANKS-1:0][PORTS-1:0] bank_request;
  logic [BANKS-1:0][PORTS-1:0] bank_grant;
  logic [BANKS-1:0][PORT_W-1:0] bank_grant_index;

  always_comb begin
    bank_request = '0;
    for (int w = 0; w < WRITERS; w++) begin
      if (wq_valid[w][0]) begin
        bank_request[bank_of(wq_id[w][0], wq_beat[w][0])][w] = 1'b1;
      end
    end
    for (int r = 0; r < READERS; r++) begin
      if (rq_valid[r][0] && !read_blocked[r]) begin
        bank_request[bank_of(rq_id[r][0], rq_beat[r][0])][WRITERS+r] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_arb
    bnc_rr_arb #(
        .N(PORTS)
    ) u_bank_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(bank_request[b]),
        .accept(|bank_request[b]),
        .grant(bank_grant[b]),
        .grant_index(bank_grant_index[b])
    );
  end

  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      wq_pop[w] = wq_valid[w][0] && bank_grant[bank_of(wq_id[w][0], wq_beat[w][0])][w];
    end
    for (int r = 0; r < READERS; r++) begin
      rq_pop[r] = rq_valid[r][0] && !read_blocked[r]
                  && bank_grant[bank_of(rq_id[r][0], rq_beat[r][0])][WRITERS+r];
    end
  end

  // Drive the banks
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  row_t [BANKS-1:0] bank_addr;
  beat_t [BANKS-1:0] bank_wdata;
  beat_t [BANKS-1:0] bank_rdata;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      int p;
      p = int'(bank_grant_index[b]);
      bank_en[b] = |bank_grant[b];
      bank_we[b] = (p < WRITERS);
      bank_addr[b] = (p < WRITERS) ? row_of(wq_id[p][0])
                                   : row_of(rq_id[p-WRITERS][0]);
      bank_wdata[b] = (p < WRITERS) ? wq_data[p][0] : '0;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bnc_sp_ram #(
        .DEPTH(ROWS),
        .WIDTH(BEAT_W)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .en(bank_en[b]),
        .we(bank_we[b]),
        .addr(bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // Poison bits live in flops beside the banks
  logic [ENTRIES-1:0][BEATS_PER_LINE-1:0] poison_bits;

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      if (wq_pop[w]) begin
        poison_bits[wq_id[w][0][ID_W-1:0]][wq_beat[w][0]] <= wq_poison[w][0];
      end
    end
  end

  // Follow each read through the RAM and the output register
  logic [READERS-1:0] ram_valid;
  bank_t [READERS-1:0] ram_bank;
  logic [READERS-1:0] ram_poison;
  logic [READERS-1:0] out_valid;
  beat_t [READERS-1:0] out_data;
  logic [READERS-1:0] out_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_valid <= '0;
      out_valid <= '0;
    end else begin
      ram_valid <= rq_pop;
      out_valid <= ram_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < READERS; r++) begin
      ram_bank[r] <= bank_of(rq_id[r][0], rq_beat[r][0]);
      ram_poison[r] <= poison_bits[rq_id[r][0][ID_W-1:0]][rq_beat[r][0]];
      out_data[r] <= bank_rdata[ram_bank[r]];
      out_poison[r] <= ram_poison[r];
    end
  end

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      inflight[r] = 2'(ram_valid[r]) + 2'(out_valid[r]);
    end
  end

  // Response queues
  for (genvar r = 0; r < READERS; r++) begin : g_rsp
    // Reads issue only with room reserved, so the queue never refuses
    // verilator lint_off UNUSEDSIGNAL
    logic rsp_in_ready;
    // verilator lint_on UNUSEDSIGNAL

    bnc_fifo #(
        .WIDTH(BEAT_W + 1),
        .DEPTH(RSP_DEPTH)
    ) u_rsp_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(out_valid[r]),
        .in_ready(rsp_in_ready),
        .in_data({out_poison[r], out_data[r]}),
        .out_valid(rd_rsp_valid[r]),
        .out_ready(rd_rsp_ready[r]),
        .out_data({rd_rsp_poison[r], rd_rsp_data[r]}),
        .count(rsp_count[r])
    );
  end

endmodule
