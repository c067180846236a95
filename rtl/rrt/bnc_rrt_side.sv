// Tracker side ports: parked release, recalls, pool and timeout

module bnc_rrt_side
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned ENTRIES = 144,
    parameter int unsigned WB_BASE = 128,
    parameter int unsigned IDX_W   = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  node_t                                node_id,
           bnc_rrt_view_if.reader                view,
    input  logic                   [STOCK_W-1:0] stock_q,
    // Parked forwards and served forwards
    output logic                                 release_valid,
    input  logic                                 release_ready,
    output fab_hdr_t                             release_hdr,
    input  logic                                 served_valid,
    input  line_addr_t                           served_line,
    // Ports
           bnc_sl_txn_if.initiator               recall,
           bnc_lb_ctl_if.client                  lb,
           bnc_err_if.source                     err,
    // Events for the entries
    output logic                                 release_fire,
    output logic                   [ENTRIES-1:0] release_onehot,
    output logic                   [ENTRIES-1:0] served_vec,
    output logic                   [ENTRIES-1:0] rc_reserve_vec,
    output logic                   [ENTRIES-1:0] rc_alloc_vec,
    output logic                   [ENTRIES-1:0] rc_snoop_vec,
    output logic                   [ENTRIES-1:0] rc_held_vec,
    output logic                   [ENTRIES-1:0] rc_rsp_vec,
    output logic                   [ENTRIES-1:0] free_vec,
    output logic                                 stock_refill,
    output logic                                 age_tick,
    output logic                                 timeout_found,
    output logic                   [ENTRIES-1:0] timeout_onehot
);

  localparam int unsigned Entries = ENTRIES;
  localparam int unsigned WbBase = WB_BASE;
  localparam int unsigned WbIdxW = $clog2(WB_ENTRIES);

  typedef logic [IDX_W-1:0] idx_t;

  logic    [   Entries-1:0] want_release;
  logic    [WB_ENTRIES-1:0] want_free_buffer;
  logic    [WB_ENTRIES-1:0] want_rc_reserve;
  logic    [WB_ENTRIES-1:0] want_rc_alloc;
  logic    [   Entries-1:0] want_timeout;

  // ---------------------------------------------------------------------
  // Parked forward release
  // ---------------------------------------------------------------------

  logic                     release_found;
  idx_t                     release_idx;
  logic                     release_valid_q;
  parked_t                  release_parked;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_release[e] = view.valid_q[e] && view.park_q[e] &&
          ((view.state_q[e] == ST_RELEASE) ||
           ((view.kind_q[e] == KIND_RECALL) &&
            (view.state_q[e] inside {ST_WB_PUTM, ST_WB_ACK, ST_WB_SERVE, ST_WB_END})));
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_release_pick (
      .request(want_release),
      .found  (release_found),
      .onehot (release_onehot),
      .index  (release_idx)
  );

  assign release_fire   = release_found && (!release_valid_q || release_ready);
  assign release_parked = view.parked_q[release_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else if (release_fire) begin
      release_valid_q <= 1'b1;
    end else if (release_ready) begin
      release_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (release_fire) begin
      release_hdr          <= '0;
      release_hdr.opcode   <= release_parked.own ? F_FWD_RD_OWN : F_FWD_RD_SHARED;
      release_hdr.dst      <= node_id;
      release_hdr.src      <= release_parked.src;
      release_hdr.req_node <= release_parked.req_node;
      release_hdr.req_txn  <= release_parked.req_txn;
      release_hdr.home_txn <= release_parked.home_txn;
      release_hdr.to_home  <= release_parked.to_home;
      release_hdr.addr     <= pa_of(view.line_q[release_idx]);
    end
  end

  assign release_valid = release_valid_q;

  // ---------------------------------------------------------------------
  // Forwards served from writeback entries
  // ---------------------------------------------------------------------

  logic       served_valid_q;
  line_addr_t served_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_valid_q <= 1'b0;
    end else begin
      served_valid_q <= served_valid;
    end
  end

  always_ff @(posedge clk) begin
    served_line_q <= served_line;
  end

  always_comb begin
    served_vec = '0;
    for (int w = 0; w < WB_ENTRIES; w++) begin
      served_vec[WbBase+w] = served_valid_q && view.valid_q[WbBase+w] &&
          (view.line_q[WbBase+w] == served_line_q);
    end
  end

  // ---------------------------------------------------------------------
  // Recalls and pool traffic of writeback and recall entries
  // ---------------------------------------------------------------------

  logic                  rc_reserve_found;
  logic [    WbIdxW-1:0] rc_reserve_slot;
  // The reserve step acts on the index, the alloc step on the one-hot pick
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WB_ENTRIES-1:0] rc_reserve_onehot;
  logic [WB_ENTRIES-1:0] rc_alloc_onehot;
  logic                  rc_alloc_found;
  logic [    WbIdxW-1:0] rc_alloc_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WB_ENTRIES-1:0] free_onehot;
  logic                  free_found;
  logic [    WbIdxW-1:0] free_slot;
  idx_t                  rc_rsp_idx;

  // Only writeback slots reserve, take and free pool buffers, so the picks
  // for the pool ports cover them alone
  always_comb begin
    for (int w = 0; w < WB_ENTRIES; w++) begin
      want_rc_reserve[w] = view.valid_q[WbBase+w] && (view.state_q[WbBase+w] == ST_RC_RESERVE);
      want_rc_alloc[w] = view.valid_q[WbBase+w] && (view.state_q[WbBase+w] == ST_RC_ALLOC);
      want_free_buffer[w] = view.valid_q[WbBase+w] && (view.state_q[WbBase+w] == ST_WB_END) &&
          view.buf_held_q[WbBase+w] && (!view.lent_q[WbBase+w] || view.served_q[WbBase+w]);
    end
  end

  // Leave out the recall whose reservation is at the pool or answered now
  logic [WB_ENTRIES-1:0] rc_reserve_busy;
  logic                  reserve_sent_valid;
  logic [      WbIdxW:0] reserve_sent_tag;
  logic                  reserve_answer_valid;
  logic [      WbIdxW:0] reserve_answer_tag;
  logic                  reserve_answer_grant;

  always_comb begin
    rc_reserve_busy = '0;
    if (reserve_sent_valid && reserve_sent_tag[WbIdxW]) begin
      rc_reserve_busy[reserve_sent_tag[WbIdxW-1:0]] = 1'b1;
    end
    if (reserve_answer_valid && reserve_answer_tag[WbIdxW]) begin
      rc_reserve_busy[reserve_answer_tag[WbIdxW-1:0]] = 1'b1;
    end
  end

  bnc_ffs #(
      .N(WB_ENTRIES)
  ) u_rc_reserve_pick (
      .request(want_rc_reserve & ~rc_reserve_busy),
      .found  (rc_reserve_found),
      .onehot (rc_reserve_onehot),
      .index  (rc_reserve_slot)
  );

  bnc_ffs #(
      .N(WB_ENTRIES)
  ) u_rc_alloc_pick (
      .request(want_rc_alloc),
      .found  (rc_alloc_found),
      .onehot (rc_alloc_onehot),
      .index  (rc_alloc_slot)
  );

  // Pick the next recall a cycle ahead into the snoop request register,
  // past the one it holds, so that the snoop engine gets its address from a
  // flop. Only writeback slots recall.
  logic [WB_ENTRIES-1:0] rc_snoop_want;
  logic                  rc_snoop_pick_found;
  // The register takes the index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WB_ENTRIES-1:0] rc_snoop_pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    WbIdxW-1:0] rc_snoop_pick_slot;
  logic                  rc_hold_q;
  logic [    WbIdxW-1:0] rc_hold_slot_q;
  logic                  rc_load;

  always_comb begin
    for (int w = 0; w < WB_ENTRIES; w++) begin
      rc_snoop_want[w] = view.valid_q[WbBase+w] && (view.state_q[WbBase+w] == ST_RC_SNOOP) &&
          !view.rc_dropped_q[WbBase+w] && !(rc_hold_q && (rc_hold_slot_q == WbIdxW'(w)));
    end
  end

  bnc_ffs #(
      .N(WB_ENTRIES)
  ) u_rc_snoop_pick (
      .request(rc_snoop_want),
      .found  (rc_snoop_pick_found),
      .onehot (rc_snoop_pick_onehot),
      .index  (rc_snoop_pick_slot)
  );

  assign rc_load = !rc_hold_q || recall.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rc_hold_q <= 1'b0;
    end else if (rc_load) begin
      rc_hold_q <= rc_snoop_pick_found;
    end
  end

  always_ff @(posedge clk) begin
    if (rc_load) begin
      rc_hold_slot_q    <= rc_snoop_pick_slot;
      recall.req_tag    <= sl_tag_t'(WB_TXN_BASE) + sl_tag_t'(rc_snoop_pick_slot);
      recall.req_addr   <= pa_of(view.line_q[WbBase+int'(rc_snoop_pick_slot)]);
      recall.req_buffer <= view.buffer_q[WbBase+int'(rc_snoop_pick_slot)];
    end
  end

  bnc_ffs #(
      .N(WB_ENTRIES)
  ) u_free_pick (
      .request(want_free_buffer),
      .found  (free_found),
      .onehot (free_onehot),
      .index  (free_slot)
  );

  // Reserve for a recall first, then refill the request stock. Recall
  // buffers come from the RRT class, because the snoop engine's idle entries
  // may hold every buffer of its own class. The stock counts its
  // reservations in flight, so it never overfills. It also waits while a
  // recall's request is in flight, because a stock refill asked in that
  // window could take the buffer that the recall needs.
  logic [STOCK_W:0] stock_ahead;
  logic             stock_low;

  assign stock_ahead = (STOCK_W + 1)'(stock_q) +
      (STOCK_W + 1)'(reserve_sent_valid && !reserve_sent_tag[WbIdxW]) +
      (STOCK_W + 1)'(reserve_answer_valid && !reserve_answer_tag[WbIdxW]);
  assign stock_low = (stock_ahead < (STOCK_W + 1)'(STOCK)) && !(|want_rc_reserve);

  bnc_lbp_reserve #(
      .TAG_W(WbIdxW + 1)
  ) u_reserve (
      .clk          (clk),
      .rst_n        (rst_n),
      .ask_valid    (rc_reserve_found || stock_low),
      .ask_class    (LB_CLS_RRT),
      .ask_tag      ({rc_reserve_found, rc_reserve_slot}),
      .sent_valid   (reserve_sent_valid),
      .sent_tag     (reserve_sent_tag),
      .answer_valid (reserve_answer_valid),
      .answer_tag   (reserve_answer_tag),
      .answer_grant (reserve_answer_grant),
      .reserve_valid(lb.reserve_valid),
      .reserve_class(lb.reserve_class),
      .reserve_grant(lb.reserve_grant)
  );

  assign stock_refill = reserve_answer_grant && !reserve_answer_tag[WbIdxW];

  always_comb begin
    rc_reserve_vec = '0;
    if (reserve_answer_grant && reserve_answer_tag[WbIdxW]) begin
      rc_reserve_vec[WbBase+int'(reserve_answer_tag[WbIdxW-1:0])] = 1'b1;
    end
  end

  assign lb.alloc_valid = rc_alloc_found;
  assign lb.alloc_class = LB_CLS_RRT;
  assign rc_alloc_vec = (rc_alloc_found && lb.alloc_grant) ? (Entries'(rc_alloc_onehot) << WbBase) : '0;

  // Send the free from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.free_valid <= 1'b0;
    end else begin
      lb.free_valid <= free_found;
    end
  end

  always_ff @(posedge clk) begin
    lb.free_id <= view.buffer_q[WbBase+int'(free_slot)];
  end

  assign lb.free_class = LB_CLS_RRT;
  assign free_vec = free_found ? (Entries'(free_onehot) << WbBase) : '0;

  assign recall.req_valid = rc_hold_q;
  assign recall.req_opcode = SL_SNP_INV;
  assign recall.req_has_data = 1'b0;
  assign rc_snoop_vec = (rc_hold_q && recall.req_ready) ? (Entries'(1) << (WbBase + int'(rc_hold_slot_q))) : '0;
  assign rc_held_vec = rc_hold_q ? (Entries'(1) << (WbBase + int'(rc_hold_slot_q))) : '0;

  assign recall.rsp_ready = rst_n;
  assign rc_rsp_idx = idx_t'(WbBase) + idx_t'(recall.rsp_tag - sl_tag_t'(WB_TXN_BASE));

  always_comb begin
    rc_rsp_vec = '0;
    if (recall.rsp_valid && (recall.rsp_tag >= sl_tag_t'(WB_TXN_BASE)) &&
        (recall.rsp_tag < sl_tag_t'(WB_TXN_BASE + WB_ENTRIES))) begin
      rc_rsp_vec[rc_rsp_idx] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Request timeout
  // ---------------------------------------------------------------------

  logic [AGE_TICK_W-1:0] age_count_q;
  idx_t                  timeout_idx;

  assign age_tick = age_count_q == AGE_TICK_W'(AGE_TICK_CYCLES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || age_tick) begin
      age_count_q <= '0;
    end else begin
      age_count_q <= age_count_q + 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_timeout[e] = view.is_req[e] && (&view.age_q[e]) && !view.timed_out_q[e];
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_timeout_pick (
      .request(want_timeout),
      .found  (timeout_found),
      .onehot (timeout_onehot),
      .index  (timeout_idx)
  );

  // Register the pick before reading the entry's line. The entry stays open
  // for that cycle, because only a free entry can be opened.
  logic timeout_valid_q;
  idx_t timeout_idx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_valid_q <= 1'b0;
      err.err_valid   <= 1'b0;
    end else begin
      timeout_valid_q <= timeout_found;
      err.err_valid   <= timeout_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    timeout_idx_q  <= timeout_idx;
    err.err_class  <= ERR_TIMEOUT;
    err.err_addr   <= pa_of(view.line_q[timeout_idx_q]);
    err.err_detail <= APB_DATA_W'(timeout_idx_q);
  end


endmodule
