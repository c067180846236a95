// Home tracker pick requests

module bnc_ht_want
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input logic                clk,
    input logic                rst_n,
    input logic  [ENTRIES-1:0] write_kept,
    input logic                new_valid,
    input logic  [ IndexW-1:0] new_index,
    input logic                new_read,
          bnc_ht_entry_if.want ent
);

  logic [ENTRIES-1:0] run;
  logic [ENTRIES-1:0] socket_done;
  logic [ENTRIES-1:0] pool_phase;
  logic [ENTRIES-1:0] reserve_d;
  logic [ENTRIES-1:0] buffer_d;
  logic [ENTRIES-1:0] cancel_d;
  logic [ENTRIES-1:0] sock_read_d;
  logic [ENTRIES-1:0] sock_write_d;
  logic [ENTRIES-1:0] sock_ask;
  logic [ENTRIES-1:0] sock_write_ask;
  logic [ENTRIES-1:0] side_d;
  logic [ENTRIES-1:0] rsp_d;
  logic [ENTRIES-1:0] fwd_d;
  logic [ENTRIES-1:0] snp_d;
  logic [ENTRIES-1:0] free_d;
  logic [ENTRIES-1:0] release_d;
  logic [ENTRIES-1:0] decide_d;
  logic [ENTRIES-1:0] retire;
  logic [ENTRIES-1:0] evict_d;

  // Compute each request from the entry's next state, so that every pick
  // starts from flops. Terms that depend on the same cycle's events outside
  // the entry are applied where the request is used.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      run[entry] = ent.valid_next[entry] && ent.phase_next[entry] == HP_RUN;
      pool_phase[entry] = run[entry] || (ent.valid_next[entry] && ent.phase_next[entry] == HP_DIR);
      socket_done[entry] = !ent.need_reserve_next[entry] && !ent.need_buffer_next[entry] &&
                           !ent.sock_pend_next[entry] && !ent.sock_wait_next[entry];

      // Pool
      reserve_d[entry] = ent.need_reserve_next[entry] &&
                         (pool_phase[entry] || ent.phase_next[entry] == HP_RES);
      buffer_d[entry] = !ent.need_reserve_next[entry] && ent.need_buffer_next[entry] && pool_phase[entry];
      cancel_d[entry] = ent.valid_next[entry] && ent.cancel_pend_next[entry];
      free_d[entry] = run[entry] && ent.buf_held_next[entry] && (ent.spare_next[entry] ||
                      (ent.free_pend_next[entry] && socket_done[entry] &&
                       !(ent.rsp_pend_next[entry] && ent.rsp_data_next[entry]) &&
                       !ent.data_wait_next[entry] && !ent.snp_pend_next[entry]));

      // Socket requests, writes apart because a snoop can take their data.
      // A write already offered at the port stays asked for.
      sock_ask[entry] = run[entry] && !ent.need_reserve_next[entry] && !ent.need_buffer_next[entry];
      sock_write_ask[entry] = sock_ask[entry] && ent.sock_write_next[entry] &&
                              (!ent.snoop_behind_next[entry] || write_kept[entry]);
      sock_read_d[entry] = sock_ask[entry] && ent.sock_pend_next[entry] && !ent.sock_write_next[entry];
      sock_write_d[entry] = sock_write_ask[entry] && ent.sock_pend_next[entry];
      side_d[entry] = run[entry] && ent.snoop_behind_next[entry] && ent.sock_read_next[entry] &&
                      (ent.sock_pend_next[entry] || ent.sock_wait_next[entry]);
      snp_d[entry] = run[entry] && ent.snp_pend_next[entry] && ent.acks_none_next[entry] &&
                     !ent.data_wait_next[entry] && !ent.need_reserve_next[entry];

      // Fabric packets
      rsp_d[entry] = run[entry] && ent.rsp_pend_next[entry] && (ent.rsp_early_next[entry] || socket_done[entry]);
      fwd_d[entry] = run[entry] && !ent.need_reserve_next[entry] && !ent.spare_next[entry] &&
                     (ent.fwd_pend_next[entry] || (ent.inv_any_next[entry] && socket_done[entry]));

      // Decision and release
      decide_d[entry] = ent.valid_next[entry] && ent.phase_next[entry] == HP_DECIDE &&
                        !ent.dir_wait_next[entry] && !ent.amap_wait_next[entry];

      // Hand the line on once the next entry's lookup is answered, or free
      // the entry when the directory holds its end state
      retire[entry] = ent.valid_next[entry] && ent.phase_next[entry] == HP_RETIRE && !ent.dir_wait_next[entry];
      release_d[entry] = retire[entry] && !ent.update_wait_next[entry] &&
                         (ent.next_valid_next[entry] ? !ent.next_wait_next[entry] :
                          (ent.side_next[entry] || ent.update_sent_next[entry] || ent.dir_clean_next[entry] ||
                           (!ent.has_way_next[entry] && ent.home_next[entry])));

      // The last entry on a line it holds without a way evicts the line
      evict_d[entry] = retire[entry] && !ent.next_valid_next[entry] && !ent.has_way_next[entry] &&
                       !ent.side_next[entry] && !ent.home_next[entry];
    end
  end

  // The next state leaves out the entry a new line claims. Such an entry
  // is in RES and asks only for a fabric read's reservation, which is set
  // here without the entry's fields.
  logic [ENTRIES-1:0] new_reserve;

  always_comb begin
    new_reserve = '0;
    if (new_valid && new_read) begin
      new_reserve[new_index] = 1'b1;
    end
  end

  // The socket pick reads its entries' next requests before the port's
  // take, which differ from the registered ones only at the entry taken
  assign ent.want_sock_next       = (sock_ask & ent.sock_pend_kept & ~ent.sock_write_next) |
                                    (sock_write_ask & ent.sock_pend_kept);
  assign ent.want_sock_write_next = sock_write_ask & ent.sock_pend_kept;
  assign ent.want_snp_next        = snp_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent.want_reserve    <= '0;
      ent.want_buffer     <= '0;
      ent.want_cancel     <= '0;
      ent.want_sock_read  <= '0;
      ent.want_sock_write <= '0;
      ent.want_side       <= '0;
      ent.want_rsp        <= '0;
      ent.want_fwd        <= '0;
      ent.want_snp        <= '0;
      ent.want_free       <= '0;
      ent.want_release    <= '0;
      ent.want_decide     <= '0;
      ent.want_evict      <= '0;
    end else begin
      ent.want_reserve    <= reserve_d | new_reserve;
      ent.want_buffer     <= buffer_d;
      ent.want_cancel     <= cancel_d;
      ent.want_sock_read  <= sock_read_d;
      ent.want_sock_write <= sock_write_d;
      ent.want_side       <= side_d;
      ent.want_rsp        <= rsp_d;
      ent.want_fwd        <= fwd_d;
      ent.want_snp        <= snp_d;
      ent.want_free       <= free_d;
      ent.want_release    <= release_d;
      ent.want_decide     <= decide_d;
      ent.want_evict      <= evict_d;
    end
  end

endmodule
