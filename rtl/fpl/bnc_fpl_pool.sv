// Packet layer pool client

module bnc_fpl_pool
  import bnc_pkg::*;
#(
    parameter int SPARES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    bnc_fpl_pool_if.pool pool_bus,

    bnc_lb_ctl_if.client      lb,
    bnc_read_done_if.reporter ise_read
);

  localparam int PORTS = FAB_PORTS;
  localparam int SOURCES = 6;
  localparam int StockW = $clog2(LB_FPL_STOCK + 1) + 1;

  // -------------------------------------------------------------------------
  // Buffers held for received data
  // -------------------------------------------------------------------------

  // Each port keeps a few allocated buffers, and its receiver offers credit
  // on the data networks only against them. The pool learns a buffer's class
  // when it is freed, so the class given here is never used.
  logic [PORTS-1:0] spare_room;
  logic [PORTS-1:0] spare_push;
  logic             spare_port;
  logic             spare_priority_q;

  assign spare_port = (spare_room == 2'b11) ?
      ((pool_bus.spare_count[0] == pool_bus.spare_count[1]) ? spare_priority_q :
       (pool_bus.spare_count[1] < pool_bus.spare_count[0])) :
      spare_room[1];
  assign lb.alloc_valid = running && (|spare_room);
  assign lb.alloc_class = LB_CLS_RRT;

  always_comb begin
    spare_push = '0;
    spare_push[spare_port] = lb.alloc_valid && lb.alloc_grant;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_priority_q <= 1'b0;
    end else if (spare_push != '0) begin
      spare_priority_q <= !spare_port;
    end
  end

  // The credit rule keeps a buffer here for every data head, and
  // bnc_fpl_chk asserts it, so the valid outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS-1:0] spare_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < PORTS; p++) begin : g_spare
    bnc_fifo #(
        .WIDTH($bits(lb_id_t)),
        .DEPTH(SPARES)
    ) u_spares (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (spare_push[p]),
        .in_ready (spare_room[p]),
        .in_data  (lb.alloc_id),
        .out_valid(spare_valid[p]),
        .out_ready(pool_bus.spare_take[p]),
        .out_data (pool_bus.spare_id[p]),
        .count    (pool_bus.spare_count[p])
    );
  end

  // -------------------------------------------------------------------------
  // Pool reservations held for requests with data
  // -------------------------------------------------------------------------

  // A request with data (PutM, UcWr) may arrive in any advertised request credit
  // pair, so one reservation in each of the two classes stands behind every pair.
  // The PutM stock is refilled only while the stock and the PutMs not yet
  // taken by the HT stay within LB_FPL_STOCK, because a PutM keeps its HT
  // buffer while it waits and the HT counts the PutMs it holds against the
  // rest of its class.
  logic [StockW-1:0] stock_ht_q;
  logic [StockW-1:0] putm_wait_q;
  logic              putm_taken_q;
  logic              ht_wants;
  logic              uc_wants;
  logic [StockW-1:0] stock_uc_q;
  logic [StockW-1:0] stock_min;
  logic [StockW-1:0] ahead_ht;
  logic [StockW-1:0] ahead_uc;
  logic              reserve_ht;
  logic              reserve_sent_valid;
  logic              reserve_sent_ht;
  logic              reserve_answer_valid;
  logic              reserve_answer_ht;
  logic              reserve_answer_grant;
  logic [StockW+1:0] window_total;
  logic [StockW+1:0] window_limit;

  // Count each stock with its reservations at the pool or answered now
  assign ahead_ht = stock_ht_q + StockW'(reserve_sent_valid && reserve_sent_ht) +
      StockW'(reserve_answer_valid && reserve_answer_ht);
  assign ahead_uc = stock_uc_q + StockW'(reserve_sent_valid && !reserve_sent_ht) +
      StockW'(reserve_answer_valid && !reserve_answer_ht);

  assign stock_min = (stock_ht_q < stock_uc_q) ? stock_ht_q : stock_uc_q;
  assign ht_wants = (StockW + 1)'(ahead_ht) + (StockW + 1)'(putm_wait_q) <
                    (StockW + 1)'(LB_FPL_STOCK);
  assign uc_wants = ahead_uc < StockW'(LB_FPL_STOCK);
  assign reserve_ht = ht_wants && (!uc_wants || ahead_ht <= ahead_uc);

  bnc_lbp_reserve #(
      .TAG_W(1)
  ) u_reserve (
      .clk(clk),
      .rst_n(rst_n),
      .ask_valid(running && (ht_wants || uc_wants)),
      .ask_class(reserve_ht ? LB_CLS_HT : LB_CLS_UC_TGT),
      .ask_tag(reserve_ht),
      .sent_valid(reserve_sent_valid),
      .sent_tag(reserve_sent_ht),
      .answer_valid(reserve_answer_valid),
      .answer_tag(reserve_answer_ht),
      .answer_grant(reserve_answer_grant),
      .reserve_valid(lb.reserve_valid),
      .reserve_class(lb.reserve_class),
      .reserve_grant(lb.reserve_grant)
  );

  assign window_total = (StockW + 2)'(pool_bus.req_window[0]) + (StockW + 2)'(pool_bus.req_window[1]);
  assign window_limit = (StockW + 2)'({stock_min, 1'b0});

  // Release at most one request credit per port and cycle
  always_comb begin
    pool_bus.req_release = '0;
    if (pool_bus.req_release_want[0] && (window_total + 1'b1 <= window_limit)) begin
      pool_bus.req_release[0] = 1'b1;
    end
    if (pool_bus.req_release_want[1] &&
        (window_total + (StockW + 2)'(pool_bus.req_release[0]) + 1'b1 <= window_limit)) begin
      pool_bus.req_release[1] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stock_ht_q   <= '0;
      stock_uc_q   <= '0;
      putm_wait_q  <= '0;
      putm_taken_q <= 1'b0;
    end else begin
      putm_taken_q <= pool_bus.putm_taken;
      putm_wait_q <= putm_wait_q +
                     StockW'(pool_bus.req_data_head[0] && (pool_bus.req_data_class[0] == LB_CLS_HT)) +
                     StockW'(pool_bus.req_data_head[1] && (pool_bus.req_data_class[1] == LB_CLS_HT)) -
                     StockW'(putm_taken_q);
      stock_ht_q <= stock_ht_q +
                    StockW'(reserve_answer_grant && reserve_answer_ht) -
                    StockW'(pool_bus.req_data_head[0] && (pool_bus.req_data_class[0] == LB_CLS_HT)) -
                    StockW'(pool_bus.req_data_head[1] && (pool_bus.req_data_class[1] == LB_CLS_HT));
      stock_uc_q <= stock_uc_q +
                    StockW'(reserve_answer_grant && !reserve_answer_ht) -
                    StockW'(pool_bus.req_data_head[0] && (pool_bus.req_data_class[0] == LB_CLS_UC_TGT)) -
                    StockW'(pool_bus.req_data_head[1] && (pool_bus.req_data_class[1] == LB_CLS_UC_TGT));
    end
  end

  // Nothing is dropped, so no reservation is ever cancelled
  assign lb.cancel_valid = 1'b0;
  assign lb.cancel_class = LB_CLS_HT;

  // -------------------------------------------------------------------------
  // Release of sent buffers
  // -------------------------------------------------------------------------

  // A buffer may go out in more than one packet (snoop data to the requester
  // and to the home), and those packets may leave on different ports. Count
  // the unread packets of every buffer from acceptance to the read of their
  // tail, and free a released buffer only when its count reaches zero.
  localparam int Buffers = LB_MAX_ENTRIES;
  localparam int SendCountW = 2;
  localparam int FreeDepth = 4;

  logic      [Buffers-1:0][SendCountW-1:0] sends_q;
  logic      [Buffers-1:0]                 release_pending_q;
  logic      [  PORTS-1:0]                 done_q;
  lb_id_t    [  PORTS-1:0]                 done_id_q;
  logic      [  PORTS-1:0]                 done_release_q;
  lb_class_e [  PORTS-1:0]                 done_class_q;
  logic      [  PORTS-1:0]                 done_report_q;
  logic      [  PORTS-1:0]                 free_push;
  logic      [  PORTS-1:0]                 free_valid;
  logic      [  PORTS-1:0]                 free_pop;
  lb_id_t    [  PORTS-1:0]                 free_id;
  lb_class_e [  PORTS-1:0]                 free_class;
  logic                                    free_priority_q;
  logic                                    free_port;

  // The free queues never fill, and bnc_fpl_chk asserts it, so their ready
  // outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  PORTS-1:0]                 free_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the reads so the count update starts from a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= pool_bus.read_done;
    end
  end

  always_ff @(posedge clk) begin
    done_id_q      <= pool_bus.read_id;
    done_release_q <= pool_bus.read_release;
    done_class_q   <= pool_bus.read_class;
    done_report_q  <= pool_bus.read_report;
  end

  // Tell the snoop engine when its packets have been read, since a buffer
  // it borrowed goes back to its owner then
  assign ise_read.valid  = done_q & done_report_q;
  assign ise_read.buffer = done_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sends_q           <= '0;
      release_pending_q <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        logic                  sent;
        logic [SendCountW-1:0] read;
        logic                  released;
        logic [SendCountW-1:0] left;
        sent     = 1'b0;
        read     = '0;
        released = 1'b0;
        for (int s = 0; s < SOURCES; s++) begin
          sent |= pool_bus.accept_data[s] && (pool_bus.accept_buffer[s] == lb_id_t'(b));
        end
        for (int p = 0; p < PORTS; p++) begin
          if (done_q[p] && (done_id_q[p] == lb_id_t'(b))) begin
            read = read + 1'b1;
            released |= done_release_q[p];
          end
        end
        left = sends_q[b] + SendCountW'(sent) - read;
        sends_q[b] <= left;
        if (read != '0 && left == '0) begin
          release_pending_q[b] <= 1'b0;
        end else if (released) begin
          release_pending_q[b] <= 1'b1;
        end
      end
    end
  end

  // Free from the port whose read left the buffer without unread packets.
  // When both ports read the same buffer in one cycle, port 0 frees it.
  for (genvar p = 0; p < PORTS; p++) begin : g_free
    logic                           both;
    logic                           sent;
    logic [         SendCountW-1:0] left;
    logic                           released;
    logic [$clog2(FreeDepth+1)-1:0] unused_free_count;

    assign both = done_q[1-p] && (done_id_q[1-p] == done_id_q[p]);
    always_comb begin
      sent = 1'b0;
      for (int s = 0; s < SOURCES; s++) begin
        sent |= pool_bus.accept_data[s] && (pool_bus.accept_buffer[s] == done_id_q[p]);
      end
    end
    assign left = sends_q[done_id_q[p]] + SendCountW'(sent) - SendCountW'(1) - SendCountW'(both);
    assign released = release_pending_q[done_id_q[p]] || done_release_q[p] ||
                      (both && done_release_q[1-p]);
    assign free_push[p] = done_q[p] && (left == '0) && released && !(both && (p == 1));

    // The tails of one port are at least two cycles apart and the ports
    // take turns at the pool
    bnc_fifo #(
        .WIDTH($bits(lb_id_t) + $bits(lb_class_e)),
        .DEPTH(FreeDepth)
    ) u_free (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (free_push[p]),
        .in_ready (free_ready[p]),
        .in_data  ({done_id_q[p], done_class_q[p]}),
        .out_valid(free_valid[p]),
        .out_ready(free_pop[p]),
        .out_data ({free_id[p], free_class[p]}),
        .count    (unused_free_count)
    );
  end

  // Take turns when both ports have a buffer to free
  assign free_port = (free_valid == 2'b11) ? free_priority_q : free_valid[1];

  always_comb begin
    free_pop = '0;
    free_pop[free_port] = free_valid[free_port];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_priority_q <= 1'b0;
    end else if (free_valid == 2'b11) begin
      free_priority_q <= !free_port;
    end
  end

  // Send the free from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.free_valid <= 1'b0;
    end else begin
      lb.free_valid <= |free_valid;
    end
  end

  always_ff @(posedge clk) begin
    lb.free_class <= free_class[free_port];
    lb.free_id    <= free_id[free_port];
  end

endmodule
