// Tracker occupancy counters

module bnc_rrt_stat_chk
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 128,
    localparam int unsigned Entries = RRT_ENTRIES + bnc_pkg::WB_ENTRIES,
    localparam int unsigned States = int'(ST_DONE) + 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic         [Entries-1:0] valid_q,
    input entry_state_e               state_q      [Entries],
    input logic         [Entries-1:0] way_ok_q,
    input logic         [Entries-1:0] rld_pending_q,
    input logic         [STOCK_W-1:0] stock_q,
    input logic                       res_valid_q
);

  // Running sums over every cycle since reset, which a test reads at the
  // start and end of its window
  longint unsigned                   cycles;
  longint unsigned                   busy_sum;
  longint unsigned                   allocations;
  longint unsigned                   state_sum        [States];
  longint unsigned                   send_no_way_sum;
  longint unsigned                   send_pending_sum;
  longint unsigned                   stock_empty_sum;
  longint unsigned                   resolve_busy_sum;
  logic            [RRT_ENTRIES-1:0] valid_before;
  logic            [RRT_ENTRIES-1:0] requests;

  assign requests = valid_q[RRT_ENTRIES-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles           <= 0;
      busy_sum         <= 0;
      allocations      <= 0;
      send_no_way_sum  <= 0;
      send_pending_sum <= 0;
      stock_empty_sum  <= 0;
      resolve_busy_sum <= 0;
      valid_before     <= '0;
      for (int state = 0; state < int'(States); state++) state_sum[state] <= 0;
    end else begin
      cycles           <= cycles + 1;
      busy_sum         <= busy_sum + longint'($countones(requests));
      allocations      <= allocations + longint'($countones(requests & ~valid_before));
      stock_empty_sum  <= stock_empty_sum + longint'(stock_q == '0);
      resolve_busy_sum <= resolve_busy_sum + longint'(res_valid_q);
      valid_before     <= requests;
      for (int state = 0; state < int'(States); state++) begin
        longint unsigned count;
        count = 0;
        for (int entry = 0; entry < int'(RRT_ENTRIES); entry++) begin
          count += longint'(requests[entry] && state_q[entry] == entry_state_e'(state));
        end
        state_sum[state] <= state_sum[state] + count;
      end
      begin
        longint unsigned no_way;
        longint unsigned pending;
        no_way  = 0;
        pending = 0;
        for (int entry = 0; entry < int'(RRT_ENTRIES); entry++) begin
          if (requests[entry] && state_q[entry] == ST_SEND) begin
            no_way += longint'(!way_ok_q[entry]);
            pending += longint'(rld_pending_q[entry]);
          end
        end
        send_no_way_sum  <= send_no_way_sum + no_way;
        send_pending_sum <= send_pending_sum + pending;
      end
    end
  end

endmodule

bind bnc_rrt bnc_rrt_stat_chk #(
    .RRT_ENTRIES(RRT_ENTRIES)
) u_bnc_rrt_stat_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_q      (valid_q),
    .state_q      (state_q),
    .way_ok_q     (way_ok_q),
    .rld_pending_q(rld_pending_q),
    .stock_q      (stock_q),
    .res_valid_q  (res_valid_q)
);
