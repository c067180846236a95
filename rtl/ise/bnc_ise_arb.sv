// Snoop engine port arbiters

module bnc_ise_arb
  import bnc_pkg::*;
  import bnc_ise_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          bnc_ise_entry_if.arbiter entry_bus,
          bnc_dir_if.client        rld,
          bnc_sl_txn_if.target     recall,
          bnc_sl_txn_if.initiator  sock,
          bnc_cat_if.client        cat,
          bnc_lb_ctl_if.client     lb
);

  localparam int unsigned Entries = ISE_ENTRIES;
  localparam int unsigned IdxW = ISE_IDX_W;
  // Directory state: home node above the permission
  localparam int unsigned RldStateW = NODE_W + $bits(rld_perm_e);

  typedef ise_idx_t idx_t;

  // ---------------------------------------------------------------------
  // Directory port
  // ---------------------------------------------------------------------

  logic    [Entries-1:0] want_rld;
  logic                  rld_found;
  // The pick is used by its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [Entries-1:0] rld_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t                  rld_idx;
  logic                  rld_fire;
  dir_op_e               rld_op;
  logic                  rld_hold_q;
  idx_t                  rld_hold_idx_q;
  idx_t                  rld_sel;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_rld[e] = entry_bus.valid[e] &&
          ((entry_bus.state[e] inside {JS_UPDATE, JS_UNMARK}) ||
           ((entry_bus.state[e] == JS_MARK) && !entry_bus.mark_blocked[e]));
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_rld_pick (
      .request(want_rld),
      .found  (rld_found),
      .onehot (rld_onehot),
      .index  (rld_idx)
  );

  // Keep offering one directory request until it is taken
  assign rld_sel = rld_hold_q ? rld_hold_idx_q : rld_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rld_hold_q <= 1'b0;
    end else begin
      rld_hold_q <= rld.req_valid && !rld.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    rld_hold_idx_q <= rld_sel;
  end

  always_comb begin
    case (entry_bus.state[rld_sel])
      JS_MARK:   rld_op = DIR_MARK;
      JS_UPDATE: rld_op = DIR_UPDATE;
      default:   rld_op = DIR_UNMARK;
    endcase
  end

  assign rld.req_valid = rld_hold_q || rld_found;
  assign rld.req_op = rld_op;
  assign rld.req_line = line_of(entry_bus.hdr[rld_sel].addr);
  // A snoop that removed the copy leaves the way without permission rather
  // than freeing it, since a request entry that arrived under the mark may
  // hold the way. A shared forward keeps S only where the socket's data
  // answer reports S. Served from a writeback entry, or answered by a socket
  // whose writeback of the line is out, it leaves no copy.
  assign rld.req_state = RldStateW'({
    entry_bus.hdr[rld_sel].src,
    ((entry_bus.job[rld_sel] == JOB_FWD_SHARED) && !entry_bus.no_copy[rld_sel]) ?
        RLD_SHARED : RLD_INVALID
  });
  assign rld.req_way = '0;
  // The top bit asks for the answer, which a mark and an unmark wait for
  assign rld.req_id = {
    entry_bus.state[rld_sel] inside {JS_MARK, JS_UNMARK}, (TXN_W - 1 - IdxW)'(0), rld_sel
  };
  assign rld_fire = rld.req_valid && rld.req_ready;

  logic rr_answer;
  idx_t rr_idx;
  assign rr_answer = rld.rsp_valid && rld.rsp_id[TXN_W-1];
  assign rr_idx    = rld.rsp_id[IdxW-1:0];


  // ---------------------------------------------------------------------
  // CompAck table query
  // ---------------------------------------------------------------------

  logic       [Entries-1:0] want_cat;
  logic                     cat_found;
  logic       [Entries-1:0] cat_onehot;
  idx_t                     cat_idx;
  logic                     cat_pick;
  logic                     cat_query_q;
  line_addr_t               cat_line_q;
  logic                     cat_inv_q;
  idx_t                     cat_sent_q;
  idx_t                     cat_owner_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_cat[e] = entry_bus.valid[e] && (entry_bus.state[e] == JS_CAT);
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_cat_pick (
      .request(want_cat),
      .found  (cat_found),
      .onehot (cat_onehot),
      .index  (cat_idx)
  );

  // The query leaves from flops a cycle after the pick, because the table
  // search in the link agent leaves no time for the pick in the same cycle.
  // No pick is made while a query is in the register, so at most one query
  // is sent every other cycle.
  assign cat_pick = cat_found && !cat_query_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cat_query_q <= 1'b0;
    end else begin
      cat_query_q <= cat_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (cat_pick) begin
      cat_line_q <= line_of(entry_bus.hdr[cat_idx].addr);
      cat_inv_q  <= entry_bus.job[cat_idx] == JOB_INV;
      cat_sent_q <= cat_idx;
    end
    if (cat_query_q) begin
      cat_owner_q <= cat_sent_q;
    end
  end

  assign cat.query_valid = cat_query_q;
  assign cat.query_line  = cat_line_q;
  assign cat.query_inv   = cat_inv_q;

  // ---------------------------------------------------------------------
  // Pool: one reservation per entry, allocation for snoop data
  // ---------------------------------------------------------------------

  logic [Entries-1:0] want_reserve;
  logic               reserve_found;
  idx_t               reserve_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] reserve_onehot;
  logic [Entries-1:0] want_alloc;
  logic               alloc_found;
  logic [Entries-1:0] alloc_onehot;
  idx_t               alloc_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Entries-1:0] want_free;
  logic               buffer_free_found;
  logic [Entries-1:0] buffer_free_onehot;
  idx_t               buffer_free_idx;

  // Count the idle entries that already hold a reservation, and those whose
  // request is at the pool or answered now
  logic [ISE_IDX_W:0] idle_reserved;
  logic               reserve_sent_valid;
  idx_t               reserve_sent_idx;
  logic               reserve_answer_valid;
  idx_t               reserve_answer_idx;
  logic               reserve_answer_grant;
  logic [Entries-1:0] reserve_busy;

  always_comb begin
    idle_reserved = (ISE_IDX_W + 1)'(reserve_sent_valid) + (ISE_IDX_W + 1)'(reserve_answer_valid);
    for (int e = 0; e < Entries; e++) begin
      idle_reserved = idle_reserved + (ISE_IDX_W + 1)'(!entry_bus.valid[e] && entry_bus.reserved[e]);
    end
    reserve_busy = '0;
    if (reserve_sent_valid) begin
      reserve_busy[reserve_sent_idx] = 1'b1;
    end
    if (reserve_answer_valid) begin
      reserve_busy[reserve_answer_idx] = 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_reserve[e] = !entry_bus.valid[e] && !entry_bus.reserved[e] && !reserve_busy[e]
          && idle_reserved < (ISE_IDX_W + 1)'(ISE_IDLE_RESERVE);
      want_alloc[e] = entry_bus.valid[e] && (entry_bus.state[e] == JS_ALLOC);
      want_free[e] = entry_bus.valid[e] && (entry_bus.state[e] == JS_FREE_BUF);
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_reserve_pick (
      .request(want_reserve),
      .found  (reserve_found),
      .onehot (reserve_onehot),
      .index  (reserve_idx)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_alloc_pick (
      .request(want_alloc),
      .found  (alloc_found),
      .onehot (alloc_onehot),
      .index  (alloc_idx)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_buffer_free_pick (
      .request(want_free),
      .found  (buffer_free_found),
      .onehot (buffer_free_onehot),
      .index  (buffer_free_idx)
  );

  bnc_lbp_reserve #(
      .TAG_W(ISE_IDX_W)
  ) u_reserve (
      .clk          (clk),
      .rst_n        (rst_n),
      .ask_valid    (reserve_found),
      .ask_class    (LB_CLS_ISE),
      .ask_tag      (reserve_idx),
      .sent_valid   (reserve_sent_valid),
      .sent_tag     (reserve_sent_idx),
      .answer_valid (reserve_answer_valid),
      .answer_tag   (reserve_answer_idx),
      .answer_grant (reserve_answer_grant),
      .reserve_valid(lb.reserve_valid),
      .reserve_class(lb.reserve_class),
      .reserve_grant(lb.reserve_grant)
  );

  assign lb.alloc_valid  = alloc_found;
  assign lb.alloc_class  = LB_CLS_ISE;
  assign lb.free_class   = LB_CLS_ISE;
  assign lb.cancel_valid = 1'b0;

  // Send the free from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.free_valid <= 1'b0;
    end else begin
      lb.free_valid <= buffer_free_found;
    end
  end

  always_ff @(posedge clk) begin
    lb.free_id <= entry_bus.buffer[buffer_free_idx];
  end
  assign lb.cancel_class = LB_CLS_ISE;

  // ---------------------------------------------------------------------
  // Socket snoops
  // ---------------------------------------------------------------------

  logic [Entries-1:0] want_snoop;
  logic               snoop_found;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] snoop_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t               snoop_idx;
  logic               snoop_hold_q;
  idx_t               snoop_hold_idx_q;
  idx_t               snoop_sel;
  logic               snoop_fire;
  idx_t               sock_rsp_idx;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_snoop[e] = entry_bus.valid[e] && (entry_bus.state[e] == JS_SNOOP);
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_snoop_pick (
      .request(want_snoop),
      .found  (snoop_found),
      .onehot (snoop_onehot),
      .index  (snoop_idx)
  );

  // Keep offering one snoop until it is taken
  assign snoop_sel = snoop_hold_q ? snoop_hold_idx_q : snoop_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_hold_q <= 1'b0;
    end else begin
      snoop_hold_q <= sock.req_valid && !sock.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    snoop_hold_idx_q <= snoop_sel;
  end

  assign sock.req_valid = snoop_hold_q || snoop_found;
  assign sock.req_opcode = (entry_bus.job[snoop_sel] == JOB_FWD_SHARED) ? SL_SNP_DATA : SL_SNP_INV;
  // An Inv owns no buffer, so its tag asks the link agent to drop the data
  // that a socket with a WbMtoI out answers with
  assign sock.req_tag = sl_tag_t'(SL_SNOOP_TAG_BASE) + sl_tag_t'(snoop_sel) +
      ((entry_bus.job[snoop_sel] == JOB_INV) ? sl_tag_t'(1 << SL_SNOOP_DROP_BIT) : '0);
  assign sock.req_addr = entry_bus.hdr[snoop_sel].addr;
  assign sock.req_has_data = 1'b0;
  assign sock.req_buffer = entry_bus.buffer[snoop_sel];
  assign snoop_fire = sock.req_valid && sock.req_ready;
  assign sock.rsp_ready = rst_n;
  assign sock_rsp_idx = idx_t'(sock.rsp_tag - sl_tag_t'(SL_SNOOP_TAG_BASE));

  // ---------------------------------------------------------------------
  // Recall answers
  // ---------------------------------------------------------------------

  logic [Entries-1:0] want_recall_rsp;
  logic               recall_rsp_found;
  logic [Entries-1:0] recall_rsp_onehot;
  idx_t               recall_rsp_idx;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_recall_rsp[e] = entry_bus.valid[e] && (entry_bus.state[e] == JS_RECALL_RSP);
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_recall_rsp_pick (
      .request(want_recall_rsp),
      .found  (recall_rsp_found),
      .onehot (recall_rsp_onehot),
      .index  (recall_rsp_idx)
  );

  assign recall.rsp_valid = recall_rsp_found;
  assign recall.rsp_opcode = entry_bus.has_data[recall_rsp_idx] ? SL_CMP : SL_RSP_I;
  assign recall.rsp_tag = entry_bus.recall_tag[recall_rsp_idx];
  assign recall.rsp_state = MESI_I;
  assign recall.rsp_has_data = entry_bus.has_data[recall_rsp_idx];
  assign recall.rsp_poison = entry_bus.poison[recall_rsp_idx];
  assign recall.rsp_error = 1'b0;
  assign recall.rsp_buffer = entry_bus.buffer[recall_rsp_idx];
  assign recall.rsp_addr = entry_bus.hdr[recall_rsp_idx].addr;

  // ---------------------------------------------------------------------
  // Picks back to the entries
  // ---------------------------------------------------------------------

  assign entry_bus.rld_fire = rld_fire ? (Entries'(1) << rld_sel) : '0;
  assign entry_bus.rld_answer = rr_answer;
  assign entry_bus.rld_answer_index = rr_idx;
  assign entry_bus.cat_query = cat_pick ? cat_onehot : '0;
  assign entry_bus.cat_owner = cat_owner_q;
  assign entry_bus.reserve_grant = reserve_answer_grant ? (Entries'(1) << reserve_answer_idx) : '0;
  assign entry_bus.alloc_grant = lb.alloc_grant ? alloc_onehot : '0;
  assign entry_bus.buffer_free = buffer_free_found ? buffer_free_onehot : '0;
  assign entry_bus.snoop_fire = snoop_fire ? (Entries'(1) << snoop_sel) : '0;
  assign entry_bus.snoop_answer_index = sock_rsp_idx;
  assign entry_bus.recall_answer = (recall.rsp_valid && recall.rsp_ready) ? recall_rsp_onehot : '0;


endmodule
