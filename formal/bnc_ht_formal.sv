// Home tracker proof wrapper

module bnc_ht_formal
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter int unsigned NUM_NODES = 4,
    parameter int unsigned EVICT_ENTRIES = 8,
    parameter int unsigned LINE_BITS = 1
) (
    input logic clk,
    input logic rst_n,

    // Fabric
    input logic fab_req_valid,
    input pkt_t fab_req_pkt,
    input logic fab_rsp_valid,
    input pkt_t fab_rsp_pkt,
    input logic fab_fwd_out_ready,
    input logic fab_rsp_out_ready,

    // Export directory and address map
    input logic                         exd_req_ready,
    input logic                         exd_rsp_valid,
    input logic         [    TXN_W-1:0] exd_rsp_id,
    input logic                         exd_rsp_hit,
    input logic                         exd_rsp_unknown,
    input logic         [DIR_WAY_W-1:0] exd_rsp_way,
    input exd_state_t                   exd_rsp_state,
    input logic                         exd_rsp_marked,
    input logic                         exd_rsp_victim_valid,
    input line_addr_t                   exd_rsp_victim_line,
    input exd_state_t                   exd_rsp_victim_state,
    input logic                         exd_rsp_full,
    input logic                         exd_applied,
    input logic                         amap_result_valid,
    input amap_status_e                 amap_result_status,
    input node_t                        amap_result_home,
    input logic                         amap_result_uncached,

    // Home socket
    input logic    sock_req_ready,
    input logic    sock_rsp_valid,
    input sl_op_e  sock_rsp_opcode,
    input sl_tag_t sock_rsp_tag,
    input mesi_e   sock_rsp_state,
    input logic    sock_rsp_has_data,
    input logic    sock_rsp_poison,
    input logic    sock_rsp_error,
    input lb_id_t  sock_rsp_buffer,
    input pa_t     sock_rsp_addr,
    input logic    snp_req_valid,
    input sl_op_e  snp_req_opcode,
    input sl_tag_t snp_req_tag,
    input pa_t     snp_req_addr,
    input logic    snp_req_has_data,
    input lb_id_t  snp_req_buffer,
    input logic    snp_rsp_ready,
    input logic    snp_arriving,

    // Pool
    input logic   reserve_grant,
    input logic   alloc_grant,
    input lb_id_t alloc_id
);

  localparam int unsigned Entries = HT_ENTRIES + EVICT_ENTRIES;

  bnc_cfg_if cfg ();
  bnc_pkt_if fab_req ();
  bnc_pkt_if fab_rsp ();
  bnc_pkt_if fab_fwd_out ();
  bnc_pkt_if fab_rsp_out ();
  bnc_dir_if #(.STATE_W($bits(exd_state_t))) exd ();
  bnc_exd_ctl_if exd_ctl ();
  bnc_amap_if amap ();
  bnc_sl_txn_if sock ();
  bnc_sl_txn_if sock_snp ();
  bnc_lb_ctl_if lb ();
  bnc_err_if err ();

  // Fixed configuration, node 0 of four
  assign cfg.enable = 1'b1;
  assign cfg.running = 1'b1;
  assign cfg.node_id = '0;
  assign cfg.node_count = NODE_COUNT_W'(NUM_NODES);
  assign cfg.route = '0;
  assign cfg.replay_timeout = '1;
  assign cfg.replay_limit = '1;
  assign cfg.uc_timeout = '1;

  // Drive the inputs from the free ports
  assign fab_req.valid = fab_req_valid;
  assign fab_req.pkt = fab_req_pkt;
  assign fab_rsp.valid = fab_rsp_valid;
  assign fab_rsp.pkt = fab_rsp_pkt;
  assign fab_fwd_out.ready = fab_fwd_out_ready;
  assign fab_rsp_out.ready = fab_rsp_out_ready;
  assign exd.req_ready = exd_req_ready;
  assign exd.rsp_valid = exd_rsp_valid;
  assign exd.rsp_id = exd_rsp_id;
  assign exd.rsp_hit = exd_rsp_hit;
  assign exd.rsp_unknown = exd_rsp_unknown;
  assign exd.rsp_way = exd_rsp_way;
  assign exd.rsp_state = exd_rsp_state;
  assign exd.rsp_marked = exd_rsp_marked;
  assign exd.rsp_victim_valid = exd_rsp_victim_valid;
  assign exd.rsp_victim_line = exd_rsp_victim_line;
  assign exd.rsp_victim_state = exd_rsp_victim_state;
  assign exd.rsp_full = exd_rsp_full;
  assign exd_ctl.applied = exd_applied;
  assign amap.result_valid = amap_result_valid;
  assign amap.result_status = amap_result_status;
  assign amap.result_home = amap_result_home;
  assign amap.result_uncached = amap_result_uncached;
  assign sock.req_ready = sock_req_ready;
  assign sock.rsp_valid = sock_rsp_valid;
  assign sock.rsp_opcode = sock_rsp_opcode;
  assign sock.rsp_tag = sock_rsp_tag;
  assign sock.rsp_state = sock_rsp_state;
  assign sock.rsp_has_data = sock_rsp_has_data;
  assign sock.rsp_poison = sock_rsp_poison;
  assign sock.rsp_error = sock_rsp_error;
  assign sock.rsp_buffer = sock_rsp_buffer;
  assign sock.rsp_addr = sock_rsp_addr;
  assign sock_snp.req_valid = snp_req_valid;
  assign sock_snp.req_opcode = snp_req_opcode;
  assign sock_snp.req_tag = snp_req_tag;
  assign sock_snp.req_addr = snp_req_addr;
  assign sock_snp.req_has_data = snp_req_has_data;
  assign sock_snp.req_buffer = snp_req_buffer;
  assign sock_snp.rsp_ready = snp_rsp_ready;
  assign lb.reserve_grant = reserve_grant;
  assign lb.alloc_grant = alloc_grant;
  assign lb.alloc_id = alloc_id;

  bnc_ht #(
      .NUM_NODES    (NUM_NODES),
      .EVICT_ENTRIES(EVICT_ENTRIES)
  ) u_ht (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .fab_req          (fab_req),
      .fab_rsp          (fab_rsp),
      .fab_fwd_out      (fab_fwd_out),
      .fab_rsp_out      (fab_rsp_out),
      .exd              (exd),
      .exd_ctl          (exd_ctl),
      .amap             (amap),
      .sock             (sock),
      .sock_snp         (sock_snp),
      .sock_snp_arriving(snp_arriving),
      .lb               (lb),
      .err              (err)
  );

`ifdef FORMAL
  logic started;

  // Start in reset, with one reset only
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);
  always_comb if (started) assume (rst_n);

  // Narrow the lines to LINE_BITS bits
  always_comb begin
    assume (line_of(fab_req_pkt.hdr.addr) < line_addr_t'(1 << LINE_BITS));
    assume (line_of(fab_rsp_pkt.hdr.addr) < line_addr_t'(1 << LINE_BITS));
    assume (line_of(snp_req_addr) < line_addr_t'(1 << LINE_BITS));
    assume (line_of(sock_rsp_addr) < line_addr_t'(1 << LINE_BITS));
    assume (exd_rsp_victim_line < line_addr_t'(1 << LINE_BITS));
  end

  // Narrow the tags, buffers and packet fields that the properties do not
  // read, which keeps the unrolled runs small
  always_comb begin
    assume (fab_req_pkt.hdr.src inside {NODE_W'(1), NODE_W'(2)});
    assume (fab_req_pkt.hdr.req_node == fab_req_pkt.hdr.src && fab_req_pkt.hdr.dst == '0);
    assume (fab_req_pkt.hdr.req_txn < txn_t'(2) && fab_req_pkt.hdr.home_txn == '0);
    assume (fab_req_pkt.hdr.info == '0 && fab_req_pkt.hdr.ack_cnt == '0 && !fab_req_pkt.hdr.stale);
    assume (fab_req_pkt.hdr.addr[LINE_OFFSET_W-1:0] == '0 && !fab_req_pkt.hdr.to_home);
    assume (fab_req_pkt.buffer == '0 && !fab_req_pkt.release_buffer);
    assume (fab_rsp_pkt.hdr.src inside {NODE_W'(1), NODE_W'(2)} && fab_rsp_pkt.hdr.dst == '0);
    assume (fab_rsp_pkt.hdr.req_node == '0 && fab_rsp_pkt.hdr.req_txn == '0);
    assume (fab_rsp_pkt.hdr.info == '0 && fab_rsp_pkt.hdr.ack_cnt == '0 && fab_rsp_pkt.hdr.to_home);
    assume (fab_rsp_pkt.hdr.addr[LINE_OFFSET_W-1:0] == '0);
    assume (fab_rsp_pkt.buffer == '0 && !fab_rsp_pkt.release_buffer);
    assume (sock_rsp_buffer == '0 && sock_rsp_addr[LINE_OFFSET_W-1:0] == '0);
    assume (snp_req_tag < sl_tag_t'(4) && snp_req_buffer == '0 && snp_req_addr[LINE_OFFSET_W-1:0] == '0);
    assume (alloc_id < lb_id_t'(4) && exd_rsp_way < DIR_WAY_W'(2));
    assume (amap_result_home == '0 && !amap_result_uncached);
  end

  // Answer only what was asked: a directory answer names an entry with an
  // operation outstanding, and a socket answer a tag with a request
  // outstanding
  logic [(1 << TXN_W)-1:0] exd_open_q;
  logic [(1 << SL_TAG_W)-1:0] sock_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exd_open_q  <= '0;
      sock_open_q <= '0;
    end else begin
      if (exd_rsp_valid) exd_open_q[exd_rsp_id] <= 1'b0;
      if (exd.req_valid && exd.req_ready) exd_open_q[exd.req_id] <= 1'b1;
      if (sock_rsp_valid && sock.rsp_ready) sock_open_q[sock_rsp_tag] <= 1'b0;
      if (sock.req_valid && sock.req_ready) sock_open_q[sock.req_tag] <= 1'b1;
    end
  end

  always_comb begin
    if (exd_rsp_valid) assume (exd_open_q[exd_rsp_id]);
    if (sock_rsp_valid) assume (sock_open_q[sock_rsp_tag]);
  end

  // Check one active entry per line, and a chain of waiting entries in
  // which every link names a valid entry of the same line, no entry is
  // named by two links, and the chain ends in the line's one tail
  logic two_active;
  logic two_tails;
  logic bad_next;
  logic named_twice;
  logic [Entries-1:0] active;
  logic [Entries-1:0] named;

  always_comb begin
    two_active = 1'b0;
    two_tails = 1'b0;
    bad_next = 1'b0;
    named_twice = 1'b0;
    named = '0;
    for (int e = 0; e < Entries; e++) begin
      active[e] = u_ht.ent.valid[e] && !u_ht.ent.linked[e] && (u_ht.ent.phase[e] != HP_RES);
      if (u_ht.ent.valid[e] && u_ht.ent.next_valid[e]) begin
        if (named[u_ht.ent.next[e]]) named_twice = 1'b1;
        named[u_ht.ent.next[e]] = 1'b1;
        if (!u_ht.ent.valid[u_ht.ent.next[e]] || (u_ht.ent.lines[u_ht.ent.next[e]] != u_ht.ent.lines[e]) ||
            (!u_ht.ent.linked[u_ht.ent.next[e]] && (u_ht.ent.phase[u_ht.ent.next[e]] != HP_RES)) ||
            u_ht.ent.tail[e]) begin
          bad_next = 1'b1;
        end
      end
    end
    for (int e = 0; e < Entries; e++) begin
      for (int f = e + 1; f < Entries; f++) begin
        if (u_ht.ent.lines[e] == u_ht.ent.lines[f]) begin
          if (active[e] && active[f]) two_active = 1'b1;
          if (u_ht.ent.valid[e] && u_ht.ent.valid[f] && u_ht.ent.tail[e] && u_ht.ent.tail[f]) begin
            two_tails = 1'b1;
          end
        end
      end
    end
    if (started && rst_n) begin
      assert (!two_active);
      assert (!two_tails);
      assert (!bad_next);
      assert (!named_twice);
    end
  end

  // Reach an entry waiting behind another of its line
  logic waiting;

  always_comb begin
    waiting = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (u_ht.ent.valid[e] && u_ht.ent.linked[e]) waiting = 1'b1;
    end
    if (started && rst_n) cover (waiting);
  end
`endif

endmodule
