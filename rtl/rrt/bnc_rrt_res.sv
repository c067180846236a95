// Tracker CAM and resolve stages

module bnc_rrt_res
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 128,
    parameter int unsigned IDX_W = 8,
    localparam int unsigned Entries = RRT_ENTRIES + WB_ENTRIES,
    localparam int unsigned ReqIdxW = $clog2(RRT_ENTRIES),
    localparam int unsigned WbIdxW = $clog2(WB_ENTRIES),
    localparam int unsigned WbBase = RRT_ENTRIES,
    localparam int unsigned VictimW = LINE_ADDR_W + NODE_W + 1
) (
    input logic clk,
    input logic rst_n,
    bnc_cfg_if.unit cfg,
    bnc_pkt_if.src fab_req,
    bnc_rrt_probe_if.tracker probe,
    bnc_sreq_if.dst req,
    bnc_rrt_view_if.reader view,
    input logic bubble_work,
    input logic look_done,
    input logic look_find,
    input logic look_ok,
    output logic pkt_load_ok,
    input logic pkt_valid_q,
    output logic [IDX_W-1:0] probe_idx,
    output logic probe_inv,
    output logic probe_lend,
    input logic [Entries-1:0] free_vec,
    output logic probe_park,
    output parked_t probe_parked,
    input logic req_cand_found,
    input logic req_room_q,
    output logic req_claim,
    output logic [Entries-1:0] req_chain,
    input logic [  ReqIdxW-1:0] req_pick_q,
    output logic res_created,
    output logic res_fast,
    output logic res_is_evict,
    output logic res_is_wb,
    output item_t res_item_q,
    output logic res_link,
    output logic [Entries-1:0] res_match_q,
    output logic res_merge,
    output logic res_new,
    output logic [IDX_W-1:0] res_new_idx,
    output logic res_probe,
    output logic res_req,
    output dir_op_e res_rld_kind,
    output logic res_rld_op,
    output logic res_take_wb,
    output logic res_valid_q,
    output logic res_victim_flag,
    output logic res_victim_live,
    output logic res_victim_new,
    input logic rld_free,
    input logic [STOCK_W-1:0] stock_q,
    output logic [IDX_W-1:0] tail_idx,
    output logic [Entries-1:0] tail_vec,
    output logic token_return_victim,
    output logic token_take_res,
    output logic token_take_wb,
    input logic tokens_any_q,
    input logic wb_reserved_q,
    output logic wb_ready,
    input logic [VictimW-1:0] victim_data,
    output logic victim_pop,
    input logic victim_push,
    input logic victim_valid,
    input logic waiter_pick_valid_q,
    output logic [Entries-1:0] wb_match,
    input logic [   WbIdxW-1:0] wb_pick_q
);


  typedef logic [IDX_W-1:0] idx_t;
  typedef probe.probe_result_e probe_result_e;
  localparam probe_result_e ProbeMiss = probe_result_e'(0);
  localparam probe_result_e ProbeParked = probe_result_e'(1);
  localparam probe_result_e ProbeWriteback = probe_result_e'(2);
  localparam probe_result_e ProbeInvMarked = probe_result_e'(3);
  localparam probe_result_e ProbeRetry = probe_result_e'(4);

  // ---------------------------------------------------------------------
  // CAM stage
  // ---------------------------------------------------------------------

  item_t               cam_item;
  logic                cam_valid;
  logic                req_accept;
  logic                probe_accept;
  logic                bubble_forced;
  logic  [        2:0] starve_q;

  logic  [Entries-1:0] match_q;
  logic                same_line_q;
  idx_t                res_created_idx;
  logic                prev_created_q;
  idx_t                prev_created_idx_q;

  // Hold new items back for one cycle when bubble work has starved
  assign bubble_forced = bubble_work && (starve_q == 3'd4);

  // Request intake
  item_t req_item;
  item_t hold_item_q;
  logic  hold_q;
  logic  hold_wb_q;
  logic  req_is_wb;
  logic  req_slot;
  logic  req_direct;
  logic  hold_go;

  // Answer both request classes from registers. A writeback or Evict spends
  // a token that the link agent reserved for it, and a read needs the free
  // entry that the room flag saw a cycle early.
  assign req.ready = rst_n && cfg.running && !hold_q && req_room_q;
  assign wb_ready = rst_n && cfg.running && !hold_q && wb_reserved_q;
  assign req_is_wb = sl_takes_wb_token(req.opcode);
  assign req_accept = req.valid && (req_is_wb ? wb_ready : req.ready);
  assign token_take_wb = req_accept && req_is_wb;

  // Park a taken request in the hold register while a victim, a probe or a
  // forced bubble has the CAM, so that it still yields to them. A read also
  // waits there until the pick search finds it a free entry.
  assign req_slot = !victim_valid && !probe.probe_valid && !bubble_forced;
  assign req_direct = req_accept && req_slot && (req_is_wb || req_cand_found);
  assign hold_go = hold_q && req_slot && (hold_wb_q || req_cand_found);
  assign req_claim = req_accept || hold_q;

  always_comb begin
    req_item        = '0;
    req_item.kind   = ITEM_REQ;
    req_item.line   = line_of(req.addr);
    req_item.opcode = req.opcode;
    req_item.tag    = req.tag;
    req_item.home   = req.home;
    req_item.buffer = req.buffer;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (hold_go) begin
      hold_q <= 1'b0;
    end else if (req_accept && !req_direct) begin
      hold_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      hold_item_q <= req_item;
      hold_wb_q   <= req_is_wb;
    end
  end

  assign victim_pop = victim_valid && !bubble_forced;
  assign probe_accept = rst_n && probe.probe_valid && !victim_valid && !bubble_forced;
  assign probe.probe_ready = probe_accept;

  always_comb begin
    cam_item  = '0;
    cam_valid = 1'b0;
    if (victim_pop) begin
      cam_valid     = 1'b1;
      cam_item.kind = ITEM_VICTIM;
      cam_item.line = victim_data[VictimW-1:NODE_W+1];
      cam_item.home = victim_data[NODE_W:1];
    end else if (probe_accept) begin
      cam_valid     = 1'b1;
      cam_item.kind = ITEM_PROBE;
      cam_item.line = line_of(probe.probe_hdr.addr);
      cam_item.hdr  = probe.probe_hdr;
    end else if (hold_go) begin
      cam_valid = 1'b1;
      cam_item  = hold_item_q;
    end else if (req_direct) begin
      cam_valid = 1'b1;
      cam_item  = req_item;
    end
  end

  // Choose the searched line by the valids alone. The accepts wait on the
  // bubble and free-entry checks, which would otherwise delay every compare.
  // The probe and request lines arrive late, so they pass one multiplexer
  // and the victim and held lines are chosen apart from them.
  line_addr_t search_line;
  line_addr_t held_line;
  line_addr_t port_line;
  logic       held_search;

  assign held_line = victim_valid ? victim_data[VictimW-1:NODE_W+1] : hold_item_q.line;
  assign port_line = probe.probe_valid ? line_of(probe.probe_hdr.addr) : line_of(req.addr);
  assign held_search = victim_valid || (hold_q && !probe.probe_valid);
  assign search_line = held_search ? held_line : port_line;

  bnc_rrt_cam #(
      .ENTRIES(Entries)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(cam_valid),
      .search_line (search_line),
      .entry_valid (view.valid_q),
      .entry_line  (view.line_q),
      .match_q     (match_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q    <= 1'b0;
      same_line_q    <= 1'b0;
      prev_created_q <= 1'b0;
      starve_q       <= '0;
    end else begin
      res_valid_q    <= cam_valid;
      same_line_q    <= cam_valid && res_valid_q && (search_line == res_item_q.line);
      prev_created_q <= res_created;
      if (!bubble_work || !res_valid_q) begin
        starve_q <= '0;
      end else if (starve_q != 3'd4) begin
        starve_q <= starve_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    res_item_q         <= cam_item;
    res_victim_live    <= victim_data[0];
    prev_created_idx_q <= res_created_idx;
  end

  // ---------------------------------------------------------------------
  // Resolve stage
  // ---------------------------------------------------------------------

  logic [Entries-1:0] match_eff;
  logic               line_busy;
  logic               tail_mergeable;
  logic [Entries-1:0] head_req_match;
  logic               head_req_hit;
  idx_t               head_req_idx;
  logic               wb_kind_hit;

  always_comb begin
    match_eff = match_q;
    if (same_line_q && prev_created_q) begin
      match_eff[prev_created_idx_q] = 1'b1;
    end
    match_eff = match_eff & view.valid_q;
    tail_vec = match_eff & ~view.has_next_q;
    line_busy = |match_eff;
    tail_idx = '0;
    head_req_hit = 1'b0;
    head_req_idx = '0;
    wb_kind_hit = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      wb_match[e] = match_eff[e] && view.is_wb_range[e];
      head_req_match[e] = match_eff[e] && view.is_req[e] && !view.has_prev_q[e];
      req_chain[e] = match_eff[e] && view.is_req[e];
      if (tail_vec[e]) begin
        tail_idx = tail_idx | idx_t'(e);
      end
      if (head_req_match[e]) begin
        head_req_hit = 1'b1;
        head_req_idx = head_req_idx | idx_t'(e);
      end
      if (wb_match[e] && view.kind_q[e] == KIND_WB) begin
        wb_kind_hit = 1'b1;
      end
    end
    // The tail is unique, so its mergeable flag is read without encoding it
    tail_mergeable = |(tail_vec & view.mergeable);
  end

  // Decide what the item does
  logic res_is_read;
  logic res_is_upgrade;

  assign res_req = res_valid_q && (res_item_q.kind == ITEM_REQ);
  assign res_is_read = res_item_q.opcode inside {SL_RD_SHARED, SL_RD_OWN};
  assign res_is_upgrade = res_item_q.opcode == SL_UPGRADE;
  assign res_is_wb = res_item_q.opcode == SL_WB_MTOI;
  assign res_is_evict = !(res_is_read || res_is_upgrade || res_is_wb);
  assign pkt_load_ok = !pkt_valid_q || fab_req.ready;

  always_comb begin
    res_merge       = 1'b0;
    res_new         = 1'b0;
    res_link        = 1'b0;
    res_rld_op      = 1'b0;
    res_rld_kind    = DIR_ALLOCATE;
    res_fast        = 1'b0;
    res_victim_new  = 1'b0;
    res_victim_flag = 1'b0;
    res_take_wb     = 1'b0;
    token_take_res  = 1'b0;
    res_new_idx     = idx_t'(req_pick_q);
    if (res_req) begin
      if ((res_item_q.opcode == SL_RD_SHARED) && line_busy && tail_mergeable &&
          waiter_pick_valid_q) begin
        res_merge = 1'b1;
      end else begin
        res_new  = 1'b1;
        res_link = line_busy;
        if (res_is_wb || res_is_evict) begin
          res_take_wb = 1'b1;
          res_new_idx = idx_t'(WbBase) + idx_t'(wb_pick_q);
        end
        if (!line_busy) begin
          if (res_is_wb || res_is_evict) begin
            res_rld_op   = rld_free;
            res_rld_kind = res_is_wb ? DIR_LOOKUP : DIR_CLEAR;
          end else if (look_find) begin
            // The early lookup has secured the way or is about to tell
            res_fast = look_done && look_ok && pkt_load_ok && (stock_q != '0);
          end else if (tokens_any_q) begin
            token_take_res = 1'b1;
            res_rld_op     = rld_free;
          end
        end
      end
    end else if (res_valid_q && (res_item_q.kind == ITEM_VICTIM)) begin
      // A victim at I names a line that the socket has given up, so it needs
      // no recall. Its snoop would find a WbMtoI whose data a snoop answer
      // already took, and send that data home a second time.
      if (wb_kind_hit || !res_victim_live) begin
        res_victim_flag = 1'b1;
      end else begin
        res_victim_new = 1'b1;
        res_link       = line_busy;
        res_take_wb    = 1'b1;
        res_new_idx    = idx_t'(WbBase) + idx_t'(wb_pick_q);
      end
    end
  end

  assign res_created = res_new || res_victim_new;
  assign res_match_q = match_q;
  assign res_created_idx = res_new_idx;
  assign token_return_victim = res_victim_flag;

  // Probe answer
  probe_result_e probe_res;
  lb_id_t        probe_buffer;
  logic          probe_is_inv;

  assign res_probe = res_valid_q && (res_item_q.kind == ITEM_PROBE);

  logic victim_busy;
  assign victim_busy = victim_push || victim_valid;

  // A writeback or recall entry of the line serves a forward from its data,
  // parks it until the recall brings the data, or asks for a retry while it
  // checks the directory. A finished one leaves the forward to the request
  // entries and the socket.
  //
  // A recall answered without data still holds its empty pool buffer until
  // the free, so only a recall that got data serves. An entry whose buffer
  // is freed in this cycle is left out as if already gone, because a lend in
  // the same cycle would hand the forward a buffer the pool takes back.
  logic wb_serves;
  logic wb_recalling;
  logic wb_checking;
  idx_t serve_idx;
  idx_t recall_idx;

  always_comb begin
    wb_serves    = 1'b0;
    wb_recalling = 1'b0;
    wb_checking  = 1'b0;
    serve_idx    = '0;
    recall_idx   = '0;
    for (int w = 0; w < WB_ENTRIES; w++) begin
      if (wb_match[WbBase+w]) begin
        if (view.buf_held_q[WbBase+w] && !free_vec[WbBase+w] &&
            ((view.kind_q[WbBase+w] != KIND_RECALL) || view.rc_data_q[WbBase+w]) &&
            (view.state_q[WbBase+w] inside {ST_WB_PUTM, ST_WB_ACK, ST_WB_SERVE, ST_WB_HOLD, ST_WB_END})) begin
          wb_serves = 1'b1;
          serve_idx = serve_idx | idx_t'(WbBase + w);
        end
        if (view.state_q[WbBase+w] inside {ST_RC_RESERVE, ST_RC_ALLOC, ST_RC_SNOOP, ST_RC_RSP}) begin
          wb_recalling = 1'b1;
          recall_idx   = recall_idx | idx_t'(WbBase + w);
        end
        if ((view.kind_q[WbBase+w] == KIND_WB) && (view.state_q[WbBase+w] inside {ST_WAIT, ST_WB_CHECK})) begin
          wb_checking = 1'b1;
        end
      end
    end
  end
  assign probe_is_inv = res_item_q.hdr.opcode == F_INV;

  always_comb begin
    probe_res    = ProbeMiss;
    probe_buffer = '0;
    probe_park   = 1'b0;
    probe_lend   = 1'b0;
    probe_inv    = 1'b0;
    probe_idx    = head_req_idx;
    if (res_probe) begin
      if (probe_is_inv) begin
        // An Inv waits for a recall that is still snooping the socket's copy
        if (wb_recalling) begin
          probe_res = ProbeRetry;
        end else if (head_req_hit) begin
          probe_res = ProbeInvMarked;
          probe_inv = 1'b1;
        end
      end else if (wb_serves) begin
        probe_idx    = serve_idx;
        probe_res    = ProbeWriteback;
        probe_buffer = view.buffer_q[serve_idx];
        probe_lend   = 1'b1;
      end else if (wb_recalling) begin
        probe_idx = recall_idx;
        if (!view.park_q[recall_idx]) begin
          probe_res  = ProbeParked;
          probe_park = 1'b1;
        end else begin
          probe_res = ProbeRetry;
        end
      end else if (wb_checking) begin
        probe_res = ProbeRetry;
      end else if (victim_busy) begin
        // A victim that left the directory before the probe's mark may be this
        // line's, and its recall entry does not exist yet
        probe_res = ProbeRetry;
      end else if (head_req_hit && (view.state_q[head_req_idx] == ST_DONE)) begin
        // Wait for the entry to be freed. A WbMtoI that links behind it takes
        // the way over without an update, and its check could not then tell
        // a way left at I by this forward's snoop from the entry's own grant.
        probe_res = ProbeRetry;
      end else if (head_req_hit) begin
        if (!view.park_q[head_req_idx] && (view.state_q[head_req_idx] != ST_RELEASE)) begin
          probe_res  = ProbeParked;
          probe_park = 1'b1;
        end else begin
          probe_res = ProbeRetry;
        end
      end
    end
  end

  logic          probe_result_valid_q;
  probe_result_e probe_result_q;
  lb_id_t        probe_buffer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_result_valid_q <= 1'b0;
    end else begin
      probe_result_valid_q <= res_probe;
    end
  end

  always_ff @(posedge clk) begin
    probe_result_q <= probe_res;
    probe_buffer_q <= probe_buffer;
  end

  assign probe.result_valid = probe_result_valid_q;
  assign probe.result = probe_result_q;
  assign probe.result_buffer = probe_buffer_q;
  assign probe.result_dirty = probe_result_valid_q && (probe_result_q == ProbeWriteback);

  assign probe_parked = '{
          own: (res_item_q.hdr.opcode == F_FWD_RD_OWN),
          src: res_item_q.hdr.src,
          req_node: res_item_q.hdr.req_node,
          req_txn: res_item_q.hdr.req_txn,
          home_txn: res_item_q.hdr.home_txn,
          to_home: res_item_q.hdr.to_home
      };


endmodule
