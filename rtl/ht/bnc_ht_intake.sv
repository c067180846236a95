// Home tracker intake and directory port

module bnc_ht_intake
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES       = 96,
    parameter  int unsigned EVICT_ENTRIES = 32,
    parameter  int unsigned LB_ENTRIES    = 256,
    localparam int unsigned IndexW        = $clog2(ENTRIES)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  live,
          bnc_ht_entry_if.intake ent,
          bnc_ht_event_if.intake ev,
          bnc_pkt_if.dst         fab_req,
          bnc_dir_if.client      exd,
          bnc_exd_ctl_if.ht      exd_ctl,
          bnc_amap_if.client     amap,
          bnc_sl_txn_if.target   sock_snp,
          bnc_err_if.source      err
);

  localparam int unsigned CountW = $clog2(EVICT_MAX_ENTRIES + 1) + 1;
  // Nine victim places never hold back an allocation while no victim is
  // queued. Each allocation holds its place until its answer is registered,
  // seven cycles after the take, and the check counts the take of its cycle.
  localparam int unsigned VictimDepth = 9;
  localparam int unsigned VictimCountW = $clog2(VictimDepth + 1);
  localparam int unsigned TrackerW = $clog2(HT_ENTRIES);

  typedef logic [IndexW-1:0] index_t;

  // Victim handed back by an allocation
  typedef struct packed {
    line_addr_t line;
    exd_state_t state;
  } victim_t;

  // Tracker entries, without the eviction buffer
  logic [ENTRIES-1:0] tracker_range;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      tracker_range[entry] = entry < HT_ENTRIES;
    end
  end

  logic   [ENTRIES-1:0] match;

  // ---------------------------------------------------------------------
  // Free entries, picked a cycle ahead
  // ---------------------------------------------------------------------

  logic                 req_free_valid_q;
  index_t               req_free_q;
  logic                 snp_free_valid_q;
  index_t               snp_free_q;
  index_t               evict_free_q;

  bnc_ht_free #(
      .ENTRIES(ENTRIES)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(ent.valid),
      .req_claim  (ev.cam_take && !ev.cam_snoop),
      .snoop_claim(ev.cam_take && ev.cam_snoop),
      .evict_claim(ev.evict_claim),
      .req_valid  (req_free_valid_q),
      .req_index  (req_free_q),
      .snoop_valid(snp_free_valid_q),
      .snoop_index(snp_free_q),
      .evict_valid(ev.evict_free_valid),
      .evict_index(evict_free_q)
  );

  // ---------------------------------------------------------------------
  // Directory answer, registered before any use
  // ---------------------------------------------------------------------

  logic                       rsp_valid_q;
  ht_kind_e                   rsp_kind_q;
  logic                       rsp_alloc_op_q;
  node_t                      rsp_req_node_q;
  logic       [    TXN_W-1:0] rsp_id_q;
  logic                       rsp_hit_q;
  logic                       rsp_unknown_q;
  logic                       rsp_applied_q;
  logic       [DIR_WAY_W-1:0] rsp_way_q;
  exd_state_t                 rsp_state_q;
  logic                       rsp_victim_valid_q;
  line_addr_t                 rsp_victim_line_q;
  exd_state_t                 rsp_victim_state_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= exd.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp_id_q           <= exd.rsp_id;
    rsp_kind_q         <= ent.kind[exd.rsp_id[IndexW-1:0]];
    rsp_req_node_q     <= ent.req_node[exd.rsp_id[IndexW-1:0]];
    rsp_alloc_op_q     <= ent.alloc_op[exd.rsp_id[IndexW-1:0]];
    rsp_hit_q          <= exd.rsp_hit;
    rsp_unknown_q      <= exd.rsp_unknown;
    rsp_applied_q      <= exd_ctl.applied;
    rsp_way_q          <= exd.rsp_way;
    rsp_state_q        <= exd_state_t'(exd.rsp_state);
    rsp_victim_valid_q <= exd.rsp_victim_valid;
    rsp_victim_line_q  <= exd.rsp_victim_line;
    rsp_victim_state_q <= exd_state_t'(exd.rsp_victim_state);
  end

  // ---------------------------------------------------------------------
  // PutM data held in entries
  // ---------------------------------------------------------------------

  // PutMs that wait behind a busy line hold HT buffers that the line's
  // active entry may need for its own reservation. Together with the packet
  // layer's PutM share of LB_FPL_STOCK, they are kept at least one buffer
  // below the HT class minimum, so an active entry always gets a
  // reservation. The count reaches the limit check two cycles after the
  // entries, so the takes of those two cycles are added to it.
  localparam int unsigned PutmLimit = LB_ENTRIES / 8 - 1;
  localparam int unsigned PutmW = $clog2(REQ_ENTRIES + 2);

  logic [PutmW-1:0] putm_held;
  logic [PutmW-1:0] putm_held_q;
  logic             putm_take;
  logic             putm_take_q;
  logic             putm_room_q;

  always_comb begin
    putm_held = '0;
    for (int unsigned entry = 0; entry < REQ_ENTRIES; entry++) begin
      putm_held = putm_held +
          PutmW'(ent.valid[entry] && ent.kind[entry] == HK_PUTM && ent.buf_held[entry]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      putm_held_q <= '0;
      putm_take_q <= 1'b0;
      putm_room_q <= 1'b0;
    end else begin
      putm_held_q <= putm_held;
      putm_take_q <= putm_take;
      putm_room_q <= putm_take ? putm_held_q + PutmW'(putm_take_q) < PutmW'(PutmLimit - 1)
                               : putm_held_q + PutmW'(putm_take_q) < PutmW'(PutmLimit);
    end
  end

  // ---------------------------------------------------------------------
  // Eviction buffer credits and victim queue
  // ---------------------------------------------------------------------

  logic    [      CountW-1:0] evict_used_q;
  logic    [      CountW-1:0] alloc_out_q;
  logic    [VictimCountW-1:0] victim_count;
  logic                       credit_ok;
  logic                       victim_valid;
  victim_t                    victim_head;
  logic                       alloc_issue;
  logic                       alloc_answer;

  logic                       credit_ok_q;
  logic    [      CountW-1:0] credit_used;
  logic    [      CountW-1:0] victim_used;

  // Register the credit check. An issue in this cycle is counted at once,
  // and a credit returned in this cycle is seen one cycle late.
  // An allocation also holds a victim queue place from its issue until its
  // answer, because the queue is drained only in cycles without a line
  // offer, and an offer held at a busy directory port can wait out any
  // number of answers.
  assign credit_used = evict_used_q + alloc_out_q + CountW'(victim_count);
  assign victim_used = alloc_out_q + CountW'(victim_count);
  assign credit_ok = credit_ok_q;
  assign ev.victim_push = rsp_valid_q && rsp_victim_valid_q;

  bnc_fifo #(
      .WIDTH($bits(victim_t)),
      .DEPTH(VictimDepth)
  ) u_victims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev.victim_push),
      .in_ready (ev.victim_in_ready),
      .in_data  ({rsp_victim_line_q, rsp_victim_state_q}),
      .out_valid(victim_valid),
      .out_ready(ev.victim_take),
      .out_data (victim_head),
      .count    (victim_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_used_q <= '0;
      alloc_out_q  <= '0;
      credit_ok_q  <= 1'b0;
    end else begin
      credit_ok_q  <= alloc_issue ?
          credit_used < CountW'(EVICT_ENTRIES - 1) && victim_used < CountW'(VictimDepth - 1) :
          credit_used < CountW'(EVICT_ENTRIES) && victim_used < CountW'(VictimDepth);
      evict_used_q <= evict_used_q + CountW'(ev.victim_take) - CountW'(ev.evict_release);
      alloc_out_q <= alloc_out_q + CountW'(alloc_issue) - CountW'(alloc_answer);
    end
  end

  // ---------------------------------------------------------------------
  // Directory port: final updates first, then new lines
  // ---------------------------------------------------------------------

  // Only the last entry on a line writes the directory, and its update
  // leaves only while no entry is linked behind it or resolving against it
  logic [ENTRIES-1:0] want_op;
  logic               op_valid;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      want_op[entry] = ent.valid[entry] && !ev.res_block[entry] && ent.phase[entry] == HP_RETIRE &&
                       !ent.next_valid[entry] && ent.has_way[entry] && !ent.dir_wait[entry] &&
                       !ent.dir_clean[entry] && !ent.update_sent[entry];
    end
  end

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_op_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_op),
      .accept    (ev.op_take),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (op_valid),
      .index     (ev.op_index)
  );

  // Socket snoop intake. The snoop is held in a register before the CAM or
  // any pick sees it, and the link agent gets its ready from that register.
  logic       snp_valid_q;
  sl_op_e     snp_opcode_q;
  sl_tag_t    snp_tag_q;
  line_addr_t snp_line_q;
  logic       snp_take;

  assign sock_snp.req_ready = live && !snp_valid_q;
  assign snp_take = ev.cam_take && ev.cam_snoop;
  assign ev.snp_held = snp_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_q <= 1'b0;
    end else if (sock_snp.req_valid && sock_snp.req_ready) begin
      snp_valid_q <= 1'b1;
    end else if (snp_take) begin
      snp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sock_snp.req_valid && sock_snp.req_ready) begin
      snp_opcode_q <= sock_snp.req_opcode;
      snp_tag_q    <= sock_snp.req_tag;
      snp_line_q   <= line_of(sock_snp.req_addr);
    end
  end

  // New line from the fabric or from a socket snoop
  logic       cam_lock_q;
  logic       cam_lock_snoop_q;
  logic       snp_candidate;
  logic       req_candidate;
  logic       req_needs_alloc;
  logic       cam_offer;
  logic       sel_cam;
  line_addr_t cam_line;
  exd_state_t cam_state;

  assign ev.req_pkt = fab_req.pkt;
  // A PutM is the one fabric request with data, and the flag is quicker to
  // use than the opcode, because it reaches the port ready
  assign req_needs_alloc = !ev.req_pkt.has_data;
  assign snp_candidate = live && snp_valid_q && snp_free_valid_q && !victim_valid;
  assign req_candidate = live && fab_req.valid && req_free_valid_q && !victim_valid &&
                         (req_needs_alloc ? credit_ok : putm_room_q);

  // A new line is offered only when no entry operation waits, and an offer
  // that was not taken is offered again unchanged.
  // A new line is not offered in the cycle after a victim is taken, so
  // that no line resolves while a victim's LNK relinks the entries of its
  // line.
  logic victim_take_q;

  assign sel_cam = cam_lock_q || !op_valid;
  assign ev.cam_snoop = cam_lock_q ? cam_lock_snoop_q : snp_candidate;
  assign cam_offer = live && sel_cam &&
                     (cam_lock_q || ((snp_candidate || req_candidate) && !victim_take_q));
  assign ev.cam_take = cam_offer && exd.req_ready;
  assign ev.op_take = !sel_cam && op_valid && exd.req_ready;
  assign ev.cam_index = ev.cam_snoop ? snp_free_q : req_free_q;
  assign cam_line = ev.cam_snoop ? snp_line_q : line_of(ev.req_pkt.hdr.addr);

  always_comb begin
    ev.cam_kind = HK_RD_SHARED;
    if (ev.cam_snoop) begin
      ev.cam_kind = snp_opcode_q == SL_SNP_DATA ? HK_SNP_DATA : HK_SNP_INV;
    end else begin
      case (ev.req_pkt.hdr.opcode)
        F_RD_OWN: ev.cam_kind = HK_RD_OWN;
        F_UPGRADE: ev.cam_kind = HK_UPGRADE;
        F_PUTM: ev.cam_kind = HK_PUTM;
        default: ev.cam_kind = HK_RD_SHARED;
      endcase
    end
  end

  // The lookup applies the change its request leads to. Its state is the
  // one a read gives a HOME line, and names the requester in pointer 0.
  // A snoop's lookup carries a fixed state, because the fabric request
  // beside it can change while the snoop's offer waits.
  exd_apply_e cam_apply;

  always_comb begin
    cam_state = ht_home_state();
    if (!ev.cam_snoop) begin
      cam_state = ev.cam_kind == HK_RD_SHARED ? ht_fresh_state(ev.req_pkt.hdr.req_node) :
          ht_gone_state(ev.req_pkt.hdr.req_node);
    end
    case (ev.cam_kind)
      HK_RD_SHARED: cam_apply = EXD_APPLY_SHARE;
      HK_RD_OWN, HK_UPGRADE: cam_apply = EXD_APPLY_OWN;
      HK_PUTM: cam_apply = EXD_APPLY_PUTM;
      HK_SNP_INV: cam_apply = EXD_APPLY_SNP_INV;
      HK_SNP_DATA: cam_apply = EXD_APPLY_SNP_DATA;
      default: cam_apply = EXD_APPLY_NONE;
    endcase
  end

  assign ev.cam_alloc = !ev.cam_snoop && req_needs_alloc;
  assign ev.cam_read = !ev.cam_snoop && ev.cam_kind inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_lock_q       <= 1'b0;
      cam_lock_snoop_q <= 1'b0;
      victim_take_q    <= 1'b0;
    end else begin
      cam_lock_q       <= cam_offer && !exd.req_ready;
      cam_lock_snoop_q <= ev.cam_snoop;
      victim_take_q    <= ev.victim_take;
    end
  end

  assign alloc_issue = ev.cam_take && ev.cam_alloc;
  assign putm_take = ev.cam_take && !ev.cam_snoop && !req_needs_alloc;

  assign exd.req_valid = sel_cam ? cam_offer : op_valid;
  assign exd.req_op = sel_cam ? DIR_APPLY : DIR_UPDATE;
  assign exd.req_line = sel_cam ? cam_line : ent.lines[ev.op_index];
  assign exd.req_state = sel_cam ? cam_state : ent.state[ev.op_index];
  assign exd.req_way = sel_cam ? '0 : ent.way[ev.op_index];
  assign exd.req_id    = sel_cam ? TXN_W'(ev.cam_index)
                                 : (TXN_W'(ev.op_index) | (TXN_W'(1) << DIR_UPDATE_BIT));
  assign exd_ctl.apply = sel_cam ? cam_apply : EXD_APPLY_NONE;

  // The ready is worked out without the request's valid, from flops, the
  // directory port's ready and the opcode, because it closes a loop through
  // the packet layer's receive pick. It matches the take whenever a request
  // is offered.
  logic req_room;

  assign req_room = cam_lock_q ? !cam_lock_snoop_q :
                    (!snp_candidate && !victim_take_q && req_free_valid_q && !victim_valid &&
                     (req_needs_alloc ? credit_ok : putm_room_q));
  assign fab_req.ready = live && sel_cam && req_room && exd.req_ready;

  // Victims use the CAM port in cycles without a new line offer. A queued
  // victim already holds back every new line, so only an offer locked at
  // the port can stand in its way. The take is worked out from the lock
  // alone to keep the fabric request off the eviction entry writes.
  assign ev.victim_take = victim_valid && !cam_lock_q;
  assign ev.evict_claim = ev.victim_take;
  assign ev.evict_index = evict_free_q;

  // ---------------------------------------------------------------------
  // Line CAM
  // ---------------------------------------------------------------------

  // A victim is never taken beside a new line, so the victim take chooses
  // the line and entry, because it does not wait for the fabric request
  bnc_ht_cam #(
      .ENTRIES(ENTRIES)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(ev.cam_take || ev.victim_take),
      .search_line (ev.victim_take ? victim_head.line : cam_line),
      .entry_valid (ent.valid),
      .write_valid (ev.cam_take || ev.victim_take),
      .write_index (ev.victim_take ? ev.evict_index : ev.cam_index),
      .write_line  (ev.victim_take ? victim_head.line : cam_line),
      .match       (match),
      .lines       (ent.lines)
  );

  // ---------------------------------------------------------------------
  // Resolve: link behind the line's tail, or become its active entry
  // ---------------------------------------------------------------------

  // The resolve takes two stages. RES reads the match vector against the
  // chain flags, writes the entries that the vectors name and registers
  // what the new entry needs. LNK writes the new entry from those registers,
  // so no stage both searches the entries and writes a chain field with
  // the result.
  index_t               res_head_index;
  logic   [ENTRIES-1:0] lnk_sel;
  logic   [ENTRIES-1:0] tail_now;
  logic   [ENTRIES-1:0] linked_now;
  logic                 lnk_tail_new_q;
  logic                 lnk_linked_new_q;

  // verilator lint_off UNUSEDSIGNAL
  logic   [ENTRIES-1:0] res_head_onehot;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.res_valid  <= 1'b0;
      ev.res_victim <= 1'b0;
      ev.res_snoop  <= 1'b0;
      ev.res_index  <= '0;
    end else begin
      ev.res_valid  <= ev.cam_take || ev.victim_take;
      ev.res_victim <= !ev.cam_take;
      ev.res_snoop  <= ev.cam_take && ev.cam_snoop;
      ev.res_index  <= ev.cam_take ? ev.cam_index : ev.evict_index;
    end
  end

  // The entry in LNK is written at the end of this cycle, so RES counts it
  // with the tail and linked flags that LNK gives it. Entries of one line
  // resolved in consecutive cycles then chain up as in one stage.
  always_comb begin
    lnk_sel = '0;
    if (ev.lnk_valid) begin
      lnk_sel[ev.lnk_index] = 1'b1;
    end
  end

  assign tail_now   = ent.tail | (lnk_tail_new_q ? lnk_sel : '0);
  assign linked_now = ent.linked | (lnk_linked_new_q ? lnk_sel : '0);

  assign ev.res_tail_vec   = match & ent.valid & tail_now;
  assign ev.res_head_vec   = match & ent.valid & ~linked_now & tracker_range;
  assign ev.res_chain      = |(match & ent.valid & tracker_range);

  // A socket snoop waits directly behind the line's active entry, ahead of
  // the requests linked there, because those may need the socket
  assign ev.res_active_vec = match & ent.valid & ~linked_now;
  assign ev.res_insert     = ev.res_snoop && |ev.res_active_vec;

  assign ev.res_tail_found = |ev.res_tail_vec;

  // Entries written in RES: the tail that a request links behind, or the
  // active entry that a snoop is placed behind
  assign ev.res_link_vec = (ev.res_valid && !ev.res_victim) ?
      (ev.res_snoop ? ev.res_active_vec : ev.res_tail_vec) : '0;

  bnc_ffs #(
      .N(ENTRIES)
  ) u_res_head (
      .request(ev.res_head_vec),
      .found  (ev.res_head_found),
      .onehot (res_head_onehot),
      .index  (res_head_index)
  );

  assign ev.res_head = res_head_index;

  // Second stage registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.lnk_valid     <= 1'b0;
      ev.lnk_victim    <= 1'b0;
      lnk_tail_new_q   <= 1'b0;
      lnk_linked_new_q <= 1'b0;
    end else begin
      ev.lnk_valid     <= ev.res_valid;
      ev.lnk_victim    <= ev.res_victim;
      lnk_tail_new_q   <= ev.res_valid && (ev.res_victim ? !ev.res_chain :
                          (!ev.res_insert || |(ev.res_tail_vec & ev.res_active_vec)));
      lnk_linked_new_q <= ev.res_valid && !ev.res_victim && (ev.res_insert || ev.res_tail_found);
    end
  end

  always_ff @(posedge clk) begin
    ev.lnk_index      <= ev.res_index;
    ev.lnk_match      <= match;
    ev.lnk_insert     <= ev.res_insert;
    ev.lnk_tail_found <= ev.res_tail_found;
    ev.lnk_chain      <= ev.res_chain;
    ev.lnk_head_found <= ev.res_head_found;
    ev.lnk_head       <= res_head_index;
  end

  // Hold back the final steps of an entry that a new line is resolving
  // against, in both stages
  assign ev.res_block = ((ev.res_valid && !ev.res_victim) ? match : '0) |
                        ((ev.lnk_valid && !ev.lnk_victim) ? ev.lnk_match : '0);

  // ---------------------------------------------------------------------
  // Address check
  // ---------------------------------------------------------------------

  bnc_ht_check #(
      .ENTRIES(ENTRIES)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(fab_req.valid),
      .request_addr (ev.req_pkt.hdr.addr),
      .request_src  (ev.req_pkt.hdr.src),
      .take         (ev.cam_take && !ev.cam_snoop),
      .take_index   (ev.cam_index),
      .check_line   (ent.lines[ev.check_index]),
      .check_valid  (ev.check_valid),
      .check_index  (ev.check_index),
      .check_bad    (ev.check_bad),
      .amap         (amap),
      .err          (err)
  );

  // Cancel a refused request's lookup, which left two cycles ago
  assign exd_ctl.cancel_valid = ev.check_valid && ev.check_bad;
  assign exd_ctl.cancel_entry = TrackerW'(ev.check_index);

  // Clear the busy mark of a tracker entry as it is freed
  always_comb begin
    exd_ctl.clear_mask = '0;
    if (ev.release_valid && tracker_range[ev.release_index]) begin
      exd_ctl.clear_mask[TrackerW'(ev.release_index)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Directory answers
  // ---------------------------------------------------------------------

  assign ev.rsp_index = rsp_id_q[IndexW-1:0];
  assign ev.rsp_mine = rsp_valid_q && !rsp_id_q[DIR_UPDATE_BIT] && ent.dir_wait[ev.rsp_index];
  assign ev.rsp_alloc_op = rsp_alloc_op_q;
  assign ev.rsp_applied = rsp_applied_q;
  assign ev.rsp_gain = rsp_hit_q || rsp_applied_q;
  assign ev.update_done = rsp_valid_q && rsp_id_q[DIR_UPDATE_BIT];
  assign ev.rsp_head = ev.rsp_mine && ent.phase[ev.rsp_index] == HP_DIR;
  assign alloc_answer = ev.rsp_mine && ev.rsp_alloc_op;

  // Decisions wait while a victim is on its way into the eviction buffer,
  // so that an entry of the victim's line is linked behind it first.
  assign ev.decide_block = victim_valid || (ev.res_valid && ev.res_victim) ||
                           (ev.lnk_valid && ev.lnk_victim);

  // Directory answer fields for the decision and the table. The request's
  // own fields are read with the answer, a cycle ahead of the decision.
  assign ev.rsp_new = rsp_valid_q && !rsp_id_q[DIR_UPDATE_BIT];
  assign ev.rsp_kind = rsp_kind_q;
  assign ev.rsp_req_node = rsp_req_node_q;
  assign ev.dir_hit = rsp_hit_q;
  assign ev.dir_state = rsp_state_q;
  assign ev.dir_unknown = rsp_unknown_q;
  assign ev.dir_way = rsp_way_q;
  assign ev.snp_tag = snp_tag_q;
  assign ev.victim_state = victim_head.state;

  // Ports read only in part
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ports;
  assign unused_ports = ^{exd.rsp_marked, exd.rsp_full, sock_snp.req_has_data, sock_snp.req_buffer};
  // verilator lint_on UNUSEDSIGNAL

endmodule
