// Home tracker unit testbench

module tb_ht;
  import bnc_pkg::*;
  import bnc_common_tb_pkg::*;

  localparam int unsigned EVICT_ENTRIES = 8;
  localparam int unsigned EXD_SETS = 512;
  localparam int unsigned HOME = 2;
  localparam int unsigned NODE_COUNT = 7;
  localparam int unsigned WATCHDOG = 5000;
  localparam int unsigned SNOOP_TXN_BASE = 56;
  // Cycles from presenting a snoop to presenting a request that meets the
  // snoop's cycle in the CAM
  localparam int unsigned MEET_LEAD = 2;

  // Message kinds on the testbench's own network
  localparam int TO_REQUESTER = 0;
  localparam int TO_NODE = 1;
  localparam int TO_HOME = 2;

  // Cache states of the node models
  localparam int CI = 0;
  localparam int CS = 1;
  localparam int CM = 2;

  logic clk = 1'b0;
  logic inject_exd = 1'b0;
  logic rst_n = 1'b0;
  logic snp_arriving = 1'b0;
  logic dir_hold = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Design under test and the export directory
  // ---------------------------------------------------------------------

  bnc_cfg_if cfg ();
  bnc_pkt_if fab_req ();
  bnc_pkt_if fab_rsp ();
  bnc_pkt_if fab_fwd_out ();
  bnc_pkt_if fab_rsp_out ();
  bnc_dir_if #(.STATE_W($bits(exd_state_t))) exd ();
  bnc_dir_if #(.STATE_W($bits(exd_state_t))) exd_dir ();
  bnc_exd_ctl_if exd_ctl ();
  bnc_amap_if amap ();
  bnc_sl_txn_if sock ();
  bnc_sl_txn_if sock_snp ();
  bnc_lb_ctl_if lb ();
  bnc_err_if err ();
  bnc_err_if exd_err ();

  bnc_ht #(
      .NUM_NODES    (32),
      .EVICT_ENTRIES(EVICT_ENTRIES)
  ) dut (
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

  bnc_exd #(
      .EXD_SETS (EXD_SETS),
      .DIR_BANKS(1),
      .NUM_NODES(32)
  ) u_exd (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ht   (exd_dir),
      .ht_ctl(exd_ctl),
      .err  (exd_err)
  );

  // Directory port, whose ready the testbench can hold low
  assign exd_dir.req_valid    = exd.req_valid && !dir_hold;
  assign exd.req_ready        = exd_dir.req_ready && !dir_hold;
  assign exd_dir.req_op       = exd.req_op;
  assign exd_dir.req_line     = exd.req_line;
  assign exd_dir.req_state    = exd.req_state;
  assign exd_dir.req_way      = exd.req_way;
  assign exd_dir.req_id       = exd.req_id;
  assign exd.rsp_valid        = exd_dir.rsp_valid;
  assign exd.rsp_id           = exd_dir.rsp_id;
  assign exd.rsp_hit          = exd_dir.rsp_hit;
  assign exd.rsp_unknown      = exd_dir.rsp_unknown;
  assign exd.rsp_way          = exd_dir.rsp_way;
  assign exd.rsp_state        = exd_dir.rsp_state;
  assign exd.rsp_marked       = exd_dir.rsp_marked;
  assign exd.rsp_victim_valid = exd_dir.rsp_victim_valid;
  assign exd.rsp_victim_line  = exd_dir.rsp_victim_line;
  assign exd.rsp_victim_state = exd_dir.rsp_victim_state;
  assign exd.rsp_full         = exd_dir.rsp_full;

  assign cfg.enable         = 1'b1;
  assign cfg.node_id        = node_t'(HOME);
  assign cfg.node_count     = NODE_COUNT_W'(NODE_COUNT);
  assign cfg.route          = '0;
  assign cfg.replay_timeout = '0;
  assign cfg.replay_limit   = '0;
  assign cfg.inject_exd     = inject_exd;
  assign cfg.inject_rld     = 1'b0;
  assign cfg.inject_double  = inject_exd;
  assign cfg.running        = cfg.exd_sweep_done;

  // ---------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------

  typedef bit [NODE_W+LINE_ADDR_W-1:0] key_t;

  typedef struct {
    int          kind;
    int          op;
    int          dst;
    int          req_node;
    int          req_txn;
    int          home_txn;
    bit          to_home;
    line_addr_t  line;
    int          ack;
    bit          stale;
    int unsigned value;
    longint      due;
  } msg_t;

  // One node's view of one line
  class node_line_c;
    int          copy;
    int unsigned value;
    bit          busy;
    int          op;
    int          txn;
    bit          granted;
    int          grant_op;
    int          need_acks;
    int          acks;
    int unsigned grant_value;
    bit          inv_seen;
    bit          lost;
    bit          wb;
    int          wb_txn;
    int unsigned wb_value;
    bit          wb_stale_wait;
    bit          wb_served;
    bit          parked;
    msg_t        park;
  endclass

  // Home directory model of one line, kept as the specification states it
  class dir_model_c;
    int        kind;  // 0 HOME, 1 FRESH pointers, 2 FRESH pairs, 3 GONE
    int        pointers                                                 [$];
    bit [15:0] pairs;
    int        owner;
  endclass

  // One request, snoop or eviction in the home's order for its line
  class job_c;
    int    kind;  // 0 request, 1 snoop, 2 eviction
    int    op;
    int    node;
    int    txn;
    int    tag;
    int    evict;
    bit    started;
    string expect_q[$];
    // Directory state a socket read was planned from, for a snoop served
    // beside it
    dir_model_c base;
    // The job's socket write was dropped for a snoop, or the snoop answers
    // with the job's data
    bit    dropped;
    bit    with_data;
    // The socket has completed the job's read
    bit    read_done;
  endclass

  bnc_random rng;
  string test;
  bit strict_link;
  bit measure;
  longint cycle;
  longint last_progress;

  node_line_c nodes[key_t];
  dir_model_c dirs[line_addr_t];
  job_c jobs[line_addr_t][$];
  job_c evict_jobs[int];
  int unsigned golden[line_addr_t];
  int unsigned memory[line_addr_t];
  line_addr_t txn_line[int];
  int txn_next[32];

  msg_t flight[$];

  // Decode errors the home must log, in acceptance order
  typedef struct {
    line_addr_t line;
    bit [31:0]  detail;
  } decode_t;
  decode_t decode_q[$];
  pkt_t req_q[$];
  msg_t home_q[$];

  // Pool model
  bit buf_used[LB_MAX_ENTRIES];
  int unsigned buf_value[LB_MAX_ENTRIES];
  int ht_reserved;
  lb_id_t next_free_q;
  bit reserve_ok_q;
  lb_class_e grant_class_q;
  bit alloc_ok_q;

  // Packet layer model: a released line is read some cycles after the
  // packet is taken and only then freed
  typedef struct {
    lb_id_t      buffer;
    int unsigned value;
    longint      due;
  } fpl_read_t;
  fpl_read_t fpl_reads[$];
  bit fpl_owned[LB_MAX_ENTRIES];
  int stat_fpl_free;

  // Socket model
  typedef struct {
    sl_op_e     op;
    sl_tag_t    tag;
    line_addr_t line;
    lb_id_t     buffer;
    longint     due;
  } sock_job_t;
  sock_job_t sock_q[$];
  bit sock_busy[line_addr_t];
  typedef struct {
    sl_op_e  op;
    sl_tag_t tag;
    pa_t     addr;
  } snoop_t;
  snoop_t snoop_q[$];
  int fwd_kind_q[$];
  // Snoops on the link before the link agent's input flop, and snoops the
  // home has accepted whose directory lookup has not left yet
  snoop_t snoop_pins_q[$];
  snoop_t snoop_taken_q[$];
  line_addr_t snoop_line[int];
  int snoop_op[int];
  int snoop_tag_next;

  // Statistics
  int stat_inv;
  int stat_inv_home;
  int stat_evict_fresh;
  int stat_evict_gone;
  int stat_grant;
  int stat_stale;
  int stat_err;
  int stat_decode_log;
  int stat_linked;
  int stat_wb_s;
  int stat_wb_i;
  int stat_snoop_data;
  int stat_done;
  int stat_dir_ue;
  int stat_relink;
  int stat_snoop_insert;
  int stat_lookups;
  int stat_updates;
  int stat_self_evict;
  int stat_handover;
  int stat_dropped;
  int stat_beside;
  int stat_evict_upgrade;
  int stat_relink_snoop[2];
  int stat_snoop_meet;
  // Orders that the one-pass cases must reach: a PutM, SnpData and RdShared
  // chain on one line, and a snoop's link against the free of its line's entry
  bit chain_seen;
  line_addr_t watch_line;
  int watch_free_at;
  int watch_link_at;
  line_addr_t meet_line;
  bit meet_seen;
  // Which of a snoop and a request took the CAM first for one line
  line_addr_t order_line;
  int order_first;

  // One snoop timed to a HomeData, which reaches the link agent's input
  // stage a cycle before the tracker sees it
  bit arrive_pending;
  line_addr_t arrive_line;
  int arrive_delay;
  longint arrive_at;
  bit arrived[line_addr_t];
  bit sock_offer_held;
  bit sock_hold;
  // One socket REQ buffer, and a request that the socket keeps in it until
  // its own snoop of the request's line has been answered
  bit one_credit;
  bit defer_armed;
  line_addr_t defer_line;

  // A node that sends Upgrade for a line the directory evicts, when the
  // victim is handed back or when its back-invalidation leaves the home
  int upgrade_node;
  bit upgrade_at_victim;
  bit upgrade_at_inv;
  bit dead_set[EXD_SETS];
  int last_ack;
  int last_rsp_op;
  node_mask_t inv_targets_seen;
  longint path_start;
  longint path_cycles;

  // Directory ready held low once a given number of allocating lookups has
  // been taken, and the victims handed back meanwhile
  localparam int HOLD_CYCLES = 24;
  localparam int HOLD_SETS = 8;
  localparam int HOLD_WAVES = 3;
  int hold_after;
  int hold_taken;
  int hold_left;
  int hold_victims;
  int hold_victims_max;
  line_addr_t victim_lines[$];

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  // A snoop of the line is in the link agent's input stage, at the
  // tracker's input, in its intake or open
  function automatic bit snoop_reached(input line_addr_t line);
    foreach (snoop_q[i]) if (line_of(snoop_q[i].addr) == line) return 1'b1;
    foreach (snoop_taken_q[i]) if (line_of(snoop_taken_q[i].addr) == line) return 1'b1;
    foreach (snoop_line[t]) if (snoop_line[t] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic key_t key(input int node, input line_addr_t line);
    return {node_t'(node), line};
  endfunction

  function automatic node_line_c node_of(input int node, input line_addr_t line);
    if (!nodes.exists(key(node, line))) begin
      nodes[key(node, line)] = new();
    end
    return nodes[key(node, line)];
  endfunction

  function automatic dir_model_c dir_of(input line_addr_t line);
    if (!dirs.exists(line)) begin
      dirs[line] = new();
    end
    return dirs[line];
  endfunction

  function automatic int unsigned initial_value(input line_addr_t line);
    return 32'h1000_0000 ^ 32'(line);
  endfunction

  function automatic void touch(input line_addr_t line);
    if (!golden.exists(line)) begin
      golden[line] = initial_value(line);
      memory[line] = initial_value(line);
    end
  endfunction

  function automatic line_addr_t line_at(input int set, input int way);
    return line_addr_t'(way) * line_addr_t'(EXD_SETS) + line_addr_t'(set);
  endfunction

  function automatic amap_status_e map_status(input pa_t addr, input node_t src);
    line_addr_t line;
    line = line_of(addr);
    if (line[LINE_ADDR_W-1]) return AMAP_NO_MATCH;
    if (line[LINE_ADDR_W-2] && src == 6) return AMAP_FIREWALL;
    return AMAP_LOCAL;
  endfunction

  function automatic void fail_now(input string reason);
    $display("FAIL %s: cycle %0d: %s", test, cycle, reason);
    $fatal(1);
  endfunction

  function automatic string sl_name(input sl_op_e op);
    return op.name();
  endfunction

  function automatic string op_name(input int op);
    fab_op_e code;
    code = fab_op_e'(op);
    return code.name();
  endfunction

  // ---------------------------------------------------------------------
  // Home model: directory rules
  // ---------------------------------------------------------------------

  function automatic bit listed(input dir_model_c d, input int node);
    if (d.kind != 1) return 1'b0;
    foreach (d.pointers[i]) if (d.pointers[i] == node) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void add_sharer(input dir_model_c d, input int node);
    case (d.kind)
      0: begin
        d.kind = 1;
        d.pointers = '{node};
      end
      3: begin
        d.kind = 1;
        d.pointers = '{d.owner};
        if (node != d.owner) d.pointers.push_back(node);
      end
      1: begin
        if (!listed(d, node)) begin
          if (d.pointers.size() < 4) begin
            d.pointers.push_back(node);
          end else begin
            d.kind  = 2;
            d.pairs = '0;
            foreach (d.pointers[i]) d.pairs[d.pointers[i]/2] = 1'b1;
            d.pairs[node/2] = 1'b1;
          end
        end
      end
      default: d.pairs[node/2] = 1'b1;
    endcase
  endfunction

  // Invalidation targets: holders, minus the requester, the home and nodes
  // at or above the node count
  function automatic node_mask_t targets(input dir_model_c d, input int requester);
    node_mask_t mask;
    mask = '0;
    if (d.kind == 1) begin
      foreach (d.pointers[i]) mask[d.pointers[i]] = 1'b1;
    end else if (d.kind == 2) begin
      for (int pair = 0; pair < 16; pair++) begin
        if (d.pairs[pair]) begin
          mask[2*pair]   = 1'b1;
          mask[2*pair+1] = 1'b1;
        end
      end
    end
    for (int node = 0; node < 32; node++) begin
      if (node >= int'(NODE_COUNT) || node == int'(HOME) || node == requester) mask[node] = 1'b0;
    end
    return mask;
  endfunction

  function automatic void set_home(input dir_model_c d);
    d.kind = 0;
    d.pointers.delete();
    d.pairs = '0;
  endfunction

  function automatic dir_model_c copy_dir(input dir_model_c d);
    dir_model_c c;
    c = new();
    c.kind = d.kind;
    c.pointers = d.pointers;
    c.pairs = d.pairs;
    c.owner = d.owner;
    return c;
  endfunction

  function automatic void set_gone(input dir_model_c d, input int owner);
    d.kind  = 3;
    d.owner = owner;
    d.pointers.delete();
    d.pairs = '0;
  endfunction

  // Expected work of a socket snoop served from state d
  function automatic void plan_snoop(input job_c j, input dir_model_c d, input bit dead);
    node_mask_t mask;
    j.started = 1'b1;
    // An unknown lookup is answered RspI with the error flag
    if (dead) begin
      j.expect_q.push_back($sformatf("ANS I %0d E", j.with_data));
      return;
    end
    case (d.kind)
      0: j.expect_q.push_back($sformatf("ANS I %0d", j.with_data));
      3: begin
        if (j.op == int'(SL_SNP_DATA)) begin
          j.expect_q.push_back($sformatf("FWDH %s %0d", op_name(F_FWD_RD_SHARED), d.owner));
          j.expect_q.push_back("ANS S 1");
          d.kind = 1;
          d.pointers = '{d.owner};
        end else begin
          j.expect_q.push_back($sformatf("FWDH %s %0d", op_name(F_FWD_RD_OWN), d.owner));
          j.expect_q.push_back("ANS I 1");
          set_home(d);
        end
      end
      default: begin
        if (j.op == int'(SL_SNP_DATA)) begin
          j.expect_q.push_back($sformatf("ANS S %0d", j.with_data));
        end else begin
          mask = targets(d, -1);
          for (int node = 0; node < 32; node++)
          if (mask[node]) j.expect_q.push_back($sformatf("INVH %0d", node));
          j.expect_q.push_back($sformatf("ANS I %0d", j.with_data));
          set_home(d);
        end
      end
    endcase
  endfunction

  // Work out the messages a job must produce, and apply it to the model
  function automatic void plan_job(input job_c j, input line_addr_t line);
    dir_model_c d;
    node_mask_t mask;
    bit bad;
    d = dir_of(line);
    j.started = 1'b1;
    if (j.kind == 2) begin
      if (d.kind == 3) begin
        j.expect_q.push_back($sformatf("FWDH %s %0d", op_name(F_FWD_RD_OWN), d.owner));
        j.expect_q.push_back($sformatf("SOCK %s", sl_name(SL_WB_MTOI)));
        stat_evict_gone++;
      end else if (d.kind != 0) begin
        mask = targets(d, -1);
        for (int node = 0; node < 32; node++)
        if (mask[node]) j.expect_q.push_back($sformatf("INVH %0d", node));
        stat_evict_fresh++;
      end else begin
        fail_now("eviction of a HOME line");
      end
      set_home(d);
      return;
    end
    if (j.kind == 1) begin
      plan_snoop(j, d, dead_set[line%EXD_SETS]);
      return;
    end

    // Requests
    bad = map_status(pa_of(line), node_t'(j.node)) != AMAP_LOCAL || dead_set[line%EXD_SETS];
    if (bad) begin
      j.expect_q.push_back($sformatf("RSP %s %0d 0 0", op_name(F_ERR_RSP), j.node));
      return;
    end
    if (j.op != int'(F_PUTM) && d.kind != 3) j.base = copy_dir(d);
    case (fab_op_e'(j.op))
      F_PUTM: begin
        if (d.kind == 3 && d.owner == j.node) begin
          j.expect_q.push_back($sformatf("RSP %s %0d 0 0", op_name(F_WB_ACK), j.node));
          j.expect_q.push_back($sformatf("SOCK %s", sl_name(SL_WB_MTOI)));
          set_home(d);
        end else begin
          j.expect_q.push_back($sformatf("RSP %s %0d 0 1", op_name(F_WB_ACK), j.node));
        end
      end
      F_RD_SHARED: begin
        if (d.kind == 3) begin
          j.expect_q.push_back($sformatf("FWD %s %0d", op_name(F_FWD_RD_SHARED), d.owner));
          j.expect_q.push_back($sformatf("SOCK %s", sl_name(SL_WB_MTOS)));
        end else begin
          j.expect_q.push_back($sformatf("SOCK %s", sl_name(SL_RD_SHARED)));
          j.expect_q.push_back($sformatf("RSP %s %0d 0 0", op_name(F_DATA_S), j.node));
        end
        add_sharer(d, j.node);
      end
      default: begin
        if (d.kind == 3) begin
          j.expect_q.push_back($sformatf("FWD %s %0d", op_name(F_FWD_RD_OWN), d.owner));
        end else begin
          int count;
          mask  = targets(d, j.node);
          count = $countones(mask);
          for (int node = 0; node < 32; node++)
          if (mask[node]) j.expect_q.push_back($sformatf("INV %0d", node));
          j.expect_q.push_back($sformatf("SOCK %s", sl_name(SL_RD_OWN)));
          j.expect_q.push_back($sformatf(
                               "RSP %s %0d %0d 0",
                               op_name(
                                   (j.op == int'(F_UPGRADE) && listed(
                                       d, j.node)) ? F_GRANT_M : F_DATA_M
                               ),
                               j.node,
                               count
                               ));
        end
        set_gone(d, j.node);
      end
    endcase
  endfunction

  // Match one observed message against the job it belongs to
  task automatic observe(input line_addr_t line, input int kind, input int node, input int txn,
                         input int tag, input int evict, input string text);
    job_c j;
    int   found;
    if (kind == 2) begin
      if (!evict_jobs.exists(evict)) begin
        j = new();
        j.kind = 2;
        j.evict = evict;
        if (jobs[line].size() > 0 && jobs[line][0].started) begin
          fail_now($sformatf("eviction of line %0h while its job is in progress", line));
        end
        jobs[line].push_front(j);
        evict_jobs[evict] = j;
        if (evict < 64) stat_self_evict++;
        plan_job(j, line);
      end
      j = evict_jobs[evict];
      if (jobs[line].size() == 0 || jobs[line][0] != j)
        fail_now($sformatf("eviction message out of order: %s", text));
    end else begin
      if (!jobs.exists(line) || jobs[line].size() == 0)
        fail_now($sformatf("message for an idle line %0h: %s", line, text));

      // A snoop is served right after the line's active job, ahead of
      // requests that have not started. It takes the data of a socket write
      // that the active job has not sent, and it is served beside a job that
      // waits for its socket read.
      if (kind == 1) begin
        int   position;
        int   front;
        job_c host;
        position = -1;
        foreach (jobs[line][i]) if (jobs[line][i].kind == 1 && position < 0) position = i;
        if (position < 0) fail_now($sformatf("snoop answer for line %0h without a snoop", line));
        j = jobs[line][position];
        if (!j.started) begin
          // A snoop may be served beside the line's active read before the
          // read's socket request leaves, so start a read at the front that
          // will be served from the socket. A snoop placed ahead of it
          // instead would give the same messages.
          if (position > 0 && socket_read_next(jobs[line][0], line)) plan_job(jobs[line][0], line);
          front = 0;
          host  = null;
          for (int i = 0; i < position; i++) begin
            job_c other;
            other = jobs[line][i];
            if (other.started) begin
              front = i + 1;
              if (other.dropped) begin
              end else if (take_write(other)) begin
                other.dropped = 1'b1;
                j.with_data   = 1'b1;
                stat_dropped++;
              end else if (other.base != null && !other.read_done && awaits_response(other)) begin
                host = other;
              end else begin
                fail_now($sformatf("snoop of line %0h served beside a job in progress", line));
              end
            end
          end
          jobs[line].delete(position);
          jobs[line].insert(front, j);
          if (host != null) serve_beside(j, host, line);
          else plan_job(j, line);
          for (int i = front - 1; i >= 0; i--) begin
            if (jobs[line][i].expect_q.size() == 0) begin
              if (jobs[line][i].kind == 2) evict_jobs.delete(jobs[line][i].evict);
              jobs[line].delete(i);
              stat_done++;
            end
          end
        end
      end else begin
        j = jobs[line][0];
      end
      if (j.kind != kind)
        fail_now($sformatf("message %s for line %0h does not fit the job in service", text, line));
      if (kind == 0 && (j.node != node || j.txn != txn)) begin
        fail_now($sformatf(
                 "message %s for node %0d txn %0d, but node %0d txn %0d is in service",
                 text,
                 node,
                 txn,
                 j.node,
                 j.txn
                 ));
      end
      if (kind == 1 && tag >= 0 && j.tag != tag)
        fail_now($sformatf("snoop answer for tag %0d, expected %0d", tag, j.tag));
      if (!j.started) plan_job(j, line);
    end
    found = -1;
    foreach (j.expect_q[i]) if (j.expect_q[i] == text && found < 0) found = i;
    if (found < 0) begin
      string list;
      list = "";
      foreach (j.expect_q[i]) list = {list, " [", j.expect_q[i], "]"};
      fail_now($sformatf("unexpected %s for line %0h, still expected:%s", text, line, list));
    end
    j.expect_q.delete(found);
    if (j.expect_q.size() == 0) begin
      foreach (jobs[line][i]) begin
        if (jobs[line][i] == j) begin
          jobs[line].delete(i);
          break;
        end
      end
      if (j.kind == 2) evict_jobs.delete(j.evict);
      stat_done++;
    end
  endtask

  // Remove a socket write that a job has not sent yet
  function automatic bit take_write(input job_c j);
    foreach (j.expect_q[i]) begin
      if (j.expect_q[i] == $sformatf(
              "SOCK %s", sl_name(SL_WB_MTOS)
          ) || j.expect_q[i] == $sformatf(
              "SOCK %s", sl_name(SL_WB_MTOI)
          )) begin
        j.expect_q.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A message to the home's own entry is an eviction when it comes from the
  // eviction buffer, or from a tracker entry whose job on the line has
  // ended. A tracker entry evicts its line itself when the line was left
  // without a directory way.
  function automatic bit own_eviction(input line_addr_t line, input int entry, input string text);
    if (entry >= 64 || evict_jobs.exists(entry)) return 1'b1;
    if (entry < int'(SNOOP_TXN_BASE)) return 1'b1;
    if (jobs.exists(line)) begin
      foreach (jobs[line][i]) begin
        if (jobs[line][i].kind != 1) continue;
        if (!jobs[line][i].started) return 1'b0;
        foreach (jobs[line][i].expect_q[k]) if (jobs[line][i].expect_q[k] == text) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A request not yet started that the home will serve with a socket read
  function automatic bit socket_read_next(input job_c j, input line_addr_t line);
    if (j.started || j.kind != 0 || j.op == int'(F_PUTM)) return 1'b0;
    if (map_status(pa_of(line), node_t'(j.node)) != AMAP_LOCAL) return 1'b0;
    if (dead_set[line%EXD_SETS]) return 1'b0;
    return dir_of(line).kind != 3;
  endfunction

  function automatic bit awaits_response(input job_c j);
    foreach (j.expect_q[i]) if (j.expect_q[i].substr(0, 3) == "RSP ") return 1'b1;
    return 1'b0;
  endfunction

  // Serve a snoop from the state its host's socket read was planned from.
  // A SnpInv that clears the sharers leaves the host without Invs, so an
  // Upgrade gets DataM and a read leaves only its requester.
  function automatic void serve_beside(input job_c j, input job_c host, input line_addr_t line);
    bit cleared;
    dir_model_c d;
    string keep[$];
    cleared = j.op == int'(SL_SNP_INV) && host.base.kind inside {1, 2} && !dead_set[line%EXD_SETS];
    plan_snoop(j, host.base, dead_set[line%EXD_SETS]);
    stat_beside++;
    if (!cleared) return;
    d = dir_of(line);
    foreach (host.expect_q[i]) begin
      if (host.expect_q[i].substr(0, 3) == "INV ") continue;
      if (host.expect_q[i].substr(0, 3) == "RSP " && host.op != int'(F_RD_SHARED)) begin
        keep.push_back($sformatf("RSP %s %0d 0 0", op_name(F_DATA_M), host.node));
      end else begin
        keep.push_back(host.expect_q[i]);
      end
    end
    host.expect_q = keep;
    if (host.op == int'(F_RD_SHARED)) begin
      d.kind = 1;
      d.pointers = '{host.node};
      d.pairs = '0;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Pool model
  // ---------------------------------------------------------------------

  function automatic lb_id_t pool_take(input int unsigned value);
    for (int id = 0; id < int'(LB_MAX_ENTRIES); id++) begin
      if (!buf_used[id] && lb_id_t'(id) != next_free_q) begin
        buf_used[id]  = 1'b1;
        buf_value[id] = value;
        return lb_id_t'(id);
      end
    end
    fail_now("pool model is out of buffers");
    return '0;
  endfunction

  task automatic pool_free(input lb_id_t id, input string who);
    if (!buf_used[id]) fail_now($sformatf("%s frees buffer %0d, which is not allocated", who, id));
    if (fpl_owned[id] && who != "packet layer")
      fail_now($sformatf("%s frees buffer %0d, which the packet layer has not read", who, id));
    buf_used[id] = 1'b0;
  endtask

  // Read the released lines that are due, check them and free them
  task automatic fpl_read_due();
    fpl_read_t keep[$];
    foreach (fpl_reads[i]) begin
      fpl_read_t r;
      r = fpl_reads[i];
      if (r.due > cycle) begin
        keep.push_back(r);
      end else begin
        if (!buf_used[r.buffer] || buf_value[r.buffer] != r.value)
          fail_now($sformatf("buffer %0d changed before the packet layer read it", r.buffer));
        fpl_owned[r.buffer] = 1'b0;
        pool_free(r.buffer, "packet layer");
        stat_fpl_free++;
      end
    end
    fpl_reads = keep;
  endtask

  // ---------------------------------------------------------------------
  // Node models
  // ---------------------------------------------------------------------

  // Fix every node model's answer time while a sweep needs one read length
  bit fixed_answers = 0;

  function automatic void send(input msg_t m, input int min_delay, input int spread);
    m.due = cycle + longint'(min_delay) + (fixed_answers ? 0 : longint'(rng.below(spread + 1)));
    flight.push_back(m);
  endfunction

  function automatic msg_t make(input int kind, input fab_op_e op, input int dst,
                                input line_addr_t line);
    msg_t m;
    m = '{
        kind: kind,
        op: int'(op),
        dst: dst,
        req_node: dst,
        req_txn: 0,
        home_txn: 0,
        to_home: 1'b0,
        line: line,
        ack: 0,
        stale: 1'b0,
        value: 0,
        due: 0
    };
    return m;
  endfunction

  // Issue a request from a node
  task automatic issue(input int node, input fab_op_e op, input line_addr_t line,
                       input bit force_op = 1'b0);
    node_line_c s;
    pkt_t p;
    int txn;
    touch(line);
    s = node_of(node, line);
    if (!force_op && (s.busy || s.wb)) fail_now("node model issued a request while busy");
    txn                    = txn_next[node];
    txn_next[node]         = (txn_next[node] + 1) % 128;
    txn_line[node*256+txn] = line;
    p                      = '0;
    p.hdr.opcode           = op;
    p.hdr.dst              = node_t'(HOME);
    p.hdr.src              = node_t'(node);
    p.hdr.req_node         = node_t'(node);
    p.hdr.req_txn          = txn_t'(txn);
    p.hdr.addr             = pa_of(line);
    if (op == F_PUTM) begin
      s.wb = 1'b1;
      s.wb_txn = txn;
      s.wb_value = s.value;
      s.wb_stale_wait = 1'b0;
      s.wb_served = 1'b0;
      s.copy = CI;
      p.has_data = 1'b1;
      p.buffer = pool_take(s.wb_value);
    end else begin
      s.busy = 1'b1;
      s.op = int'(op);
      s.txn = txn;
      s.granted = 1'b0;
      s.need_acks = 0;
      s.acks = 0;
      s.inv_seen = 1'b0;
      s.lost = 1'b0;
    end
    req_q.push_back(p);
  endtask

  // A node serves a forward from its copy or from its writeback
  task automatic serve(input int node, input msg_t m);
    node_line_c s;
    int unsigned value;
    bit from_wb;
    msg_t r;
    s = node_of(node, m.line);
    from_wb = s.copy != CM;
    value = from_wb ? s.wb_value : s.value;
    if (value != golden[m.line])
      fail_now($sformatf("node %0d serves a stale copy of line %0h", node, m.line));
    if (m.op == int'(F_FWD_RD_SHARED)) begin
      if (!m.to_home) begin
        r = make(TO_REQUESTER, F_DATA_S, m.req_node, m.line);
        r.req_txn = m.req_txn;
        r.value = value;
        send(r, 1, 6);
      end
      r = make(TO_HOME, F_HOME_DATA, HOME, m.line);
      r.home_txn = m.home_txn;
      r.value = value;
      send(r, 1, 6);
      if (!from_wb) s.copy = CS;
    end else begin
      if (!m.to_home) begin
        r = make(TO_REQUESTER, F_DATA_M, m.req_node, m.line);
        r.req_txn = m.req_txn;
        r.value = value;
        send(r, 1, 6);
      end else begin
        r = make(TO_HOME, F_HOME_DATA, HOME, m.line);
        r.home_txn = m.home_txn;
        r.value = value;
        send(r, 1, 6);
      end
      s.copy = CI;
    end
    if (from_wb) begin
      s.wb_served = 1'b1;
      if (s.wb_stale_wait) s.wb = 1'b0;
    end
  endtask

  // Forward or Inv arriving at a node
  task automatic node_forward(input msg_t m);
    node_line_c s;
    msg_t r;
    s = node_of(m.dst, m.line);
    if (m.op == int'(F_INV)) begin
      if (s.copy == CM) fail_now($sformatf("Inv to the owner %0d of line %0h", m.dst, m.line));
      if (s.busy && !s.granted) begin
        s.inv_seen = 1'b1;
        if (s.op == int'(F_UPGRADE)) s.lost = 1'b1;
      end
      s.copy = CI;
      if (m.to_home) begin
        r = make(TO_HOME, F_INV_ACK, HOME, m.line);
        r.home_txn = m.home_txn;
      end else begin
        r = make(TO_REQUESTER, F_INV_ACK, m.req_node, m.line);
        r.req_txn = m.req_txn;
      end
      send(r, 1, 8);
    end else if (s.copy == CM || (s.wb && !s.wb_served)) begin
      serve(m.dst, m);
    end else if (s.busy && s.op != int'(F_RD_SHARED) && !s.parked) begin
      s.parked = 1'b1;
      s.park   = m;
    end else begin
      fail_now($sformatf("forward to node %0d, which does not own line %0h", m.dst, m.line));
    end
  endtask

  // Response arriving at a requester
  task automatic node_response(input msg_t m);
    node_line_c s;
    line_addr_t line;
    if (!txn_line.exists(m.dst * 256 + m.req_txn)) fail_now("response for an unknown transaction");
    line = txn_line[m.dst*256+m.req_txn];
    s = node_of(m.dst, line);
    if (m.op == int'(F_WB_ACK)) begin
      if (!s.wb || s.wb_txn != m.req_txn) fail_now("WbAck without a writeback");
      if (m.stale) begin
        stat_stale++;
        if (s.wb_served) s.wb = 1'b0;
        else s.wb_stale_wait = 1'b1;
      end else begin
        if (s.wb_served) fail_now("WbAck without the stale flag after the forward was served");
        s.wb = 1'b0;
      end
      return;
    end
    if (!s.busy || s.txn != m.req_txn)
      fail_now($sformatf("%s for node %0d without a request", op_name(m.op), m.dst));
    case (fab_op_e'(m.op))
      F_INV_ACK: s.acks++;
      F_ERR_RSP: begin
        s.busy = 1'b0;
        stat_err++;
      end
      default: begin
        if (s.granted) fail_now("second grant for one request");
        s.granted = 1'b1;
        s.grant_op = m.op;
        s.need_acks = m.ack;
        s.grant_value = m.value;
        last_ack = m.ack;
        last_rsp_op = m.op;
      end
    endcase
    if (s.busy && s.granted && s.acks == s.need_acks) complete(m.dst, line);
  endtask

  // A request completes at its node
  task automatic complete(input int node, input line_addr_t line);
    node_line_c s;
    node_line_c o;
    s = node_of(node, line);
    s.busy = 1'b0;
    case (fab_op_e'(s.grant_op))
      F_DATA_S: begin
        if (!s.inv_seen) begin
          s.copy  = CS;
          s.value = s.grant_value;
        end
      end
      F_GRANT_M: begin
        stat_grant++;
        if (s.lost || s.copy != CS)
          fail_now($sformatf("GrantM to node %0d, which holds no copy", node));
        s.copy = CM;
      end
      default: begin
        s.copy  = CM;
        s.value = s.grant_value;
      end
    endcase
    if (s.copy == CM) begin
      for (int other = 0; other < 32; other++) begin
        if (other != node && nodes.exists(key(other, line))) begin
          o = nodes[key(other, line)];
          if (o.copy != CI)
            fail_now($sformatf("node %0d holds line %0h beside the writer %0d", other, line, node));
        end
      end
      if (s.value != golden[line])
        fail_now($sformatf("writer %0d got a stale line %0h", node, line));
      if (rng.chance(70)) begin
        s.value = rng.next();
        golden[line] = s.value;
      end
    end
    if (s.parked) begin
      s.parked = 1'b0;
      serve(node, s.park);
    end
  endtask

  // ---------------------------------------------------------------------
  // Clocked models
  // ---------------------------------------------------------------------

  amap_status_e map_status_q;
  logic         map_valid_q;
  bit           sock_ready_q;
  bit           fwd_ready_q;
  bit           rsp_ready_q;
  bit           snp_ready_q;
  int           ready_percent;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      map_valid_q      <= 1'b0;
      lb.reserve_grant <= 1'b0;
    end else begin
      tick();
    end
  end

  task automatic tick();
    msg_t m;
    msg_t due_q [$];
    msg_t keep_q[$];

    // Address map answers two cycles after the lookup
    amap.result_valid  <= map_valid_q;
    amap.result_status <= map_status_q;
    map_valid_q        <= amap.lookup_valid;
    map_status_q       <= map_status(amap.lookup_addr, amap.lookup_src);

    // Directory errors logged by the directory itself
    if (exd_err.err_valid && exd_err.err_class == ERR_DIR_UE) stat_dir_ue++;

    // Decode errors logged, with the detail word of "Error log detail"
    if (err.err_valid) begin
      if (err.err_class != ERR_DECODE) fail_now("unexpected error class from the home tracker");
      if (decode_q.size() == 0) fail_now("decode error logged for an accepted request");
      if (line_of(err.err_addr) != decode_q[0].line)
        fail_now($sformatf(
                 "decode error logged for line %0h, expected %0h",
                 line_of(
                     err.err_addr
                 ),
                 decode_q[0].line
                 ));
      if (err.err_detail != decode_q[0].detail)
        fail_now($sformatf(
                 "decode error detail %08h, expected %08h", err.err_detail, decode_q[0].detail));
      void'(decode_q.pop_front());
      stat_decode_log++;
    end

    // Pool reservations and allocations
    if (lb.reserve_grant) begin
      if (grant_class_q != LB_CLS_HT) fail_now("reservation in a foreign class");
      ht_reserved++;
    end
    if (lb.alloc_valid && lb.alloc_grant) begin
      if (ht_reserved == 0) fail_now("allocation without a reservation");
      ht_reserved--;
      buf_used[next_free_q]  = 1'b1;
      buf_value[next_free_q] = 32'hDEAD_0000;
    end
    if (lb.free_valid) pool_free(lb.free_id, "home tracker");
    fpl_read_due();
    if (lb.cancel_valid) begin
      if (lb.cancel_class != LB_CLS_HT) fail_now("cancel in a foreign class");
      if (ht_reserved == 0) fail_now("cancel without a reservation");
      ht_reserved--;
    end

    // Hold the directory's ready low after the chosen allocating lookup
    if (exd.rsp_valid && exd.rsp_victim_valid) begin
      victim_lines.push_back(exd.rsp_victim_line);
      if (dir_hold && exd.req_valid) hold_victims++;
    end
    if (hold_left > 0) begin
      hold_left--;
      if (hold_left == 0) begin
        dir_hold <= 1'b0;
        if (hold_victims > hold_victims_max) hold_victims_max = hold_victims;
      end
    end else if (hold_after > 0 && exd.req_valid && exd.req_ready && exd.req_op == DIR_APPLY &&
                 exd_ctl.apply == EXD_APPLY_SHARE) begin
      hold_taken++;
      if (hold_taken == hold_after) begin
        dir_hold <= 1'b1;
        hold_left = HOLD_CYCLES;
        hold_victims = 0;
        hold_after = 0;
      end
    end

    // Report the directory and socket steps of the measured request
    if (measure && path_cycles < 0) begin
      if (exd.req_valid && exd.req_ready)
        $display("[%0d]   +%0d directory request", cycle, cycle - path_start);
      if (exd.rsp_valid) $display("[%0d]   +%0d directory answer", cycle, cycle - path_start);
      if (sock.req_valid)
        $display("[%0d]   +%0d socket request offered", cycle, cycle - path_start);
    end

    // Track progress
    if ((fab_req.valid && fab_req.ready) || (fab_fwd_out.valid && fab_fwd_out.ready) ||
        (fab_rsp_out.valid && fab_rsp_out.ready) || (sock.req_valid && sock.req_ready) ||
        (sock_snp.rsp_valid && sock_snp.rsp_ready) || (fab_rsp.valid && fab_rsp.ready)) begin
      last_progress = cycle;
    end
    if (|dut.ent.linked) stat_linked++;
    if (dut.ev.lnk_valid && dut.ev.lnk_victim && dut.ev.lnk_head_found) begin
      stat_relink++;
      if (dut.ent.kind[dut.ev.lnk_head] inside {bnc_ht_pkg::HK_SNP_INV, bnc_ht_pkg::HK_SNP_DATA})
        stat_relink_snoop[0]++;
      if (dut.ent.snoop_behind[dut.ev.lnk_head]) stat_relink_snoop[1]++;
    end
    if (dut.ev.res_insert) stat_snoop_insert++;
    for (int e = 0; e < 64 + int'(EVICT_ENTRIES); e++) begin
      if (dut.ent.valid[e] && dut.ent.kind[e] == bnc_ht_pkg::HK_PUTM && dut.ent.next_valid[e] &&
          dut.ent.lines[e] == watch_line &&
          dut.ent.kind[dut.ent.next[e]] == bnc_ht_pkg::HK_SNP_DATA &&
          dut.ent.next_valid[dut.ent.next[e]] &&
          dut.ent.kind[dut.ent.next[dut.ent.next[e]]] == bnc_ht_pkg::HK_RD_SHARED)
        chain_seen = 1'b1;
    end
    if (dut.ev.release_valid && dut.ent.lines[dut.ev.release_index] == watch_line &&
        !(dut.ent.kind[dut.ev.release_index] inside {bnc_ht_pkg::HK_SNP_INV, bnc_ht_pkg::HK_SNP_DATA}) &&
        watch_free_at < 0)
      watch_free_at = cycle;
    if (dut.ev.res_valid && dut.ev.res_snoop) watch_link_at = cycle;
    if (exd.req_valid && exd.req_ready) begin
      if (exd.req_op == DIR_APPLY) stat_lookups++;
      else stat_updates++;
      if (exd.req_op == DIR_APPLY && exd.req_line == order_line && order_first < 0)
        order_first = exd_ctl.apply inside {EXD_APPLY_SNP_INV, EXD_APPLY_SNP_DATA} ? 1 : 0;
    end

    // A snoop takes its place in the home's order of its line when its
    // directory lookup leaves, which the home's intake register can put
    // after a fabric request that its port accepted later. A write offered
    // before the snoop arrived may still leave until then.
    if (exd.req_valid && exd.req_ready && exd.req_op == DIR_APPLY &&
        exd_ctl.apply inside {EXD_APPLY_SNP_INV, EXD_APPLY_SNP_DATA}) begin
      job_c j;
      if (snoop_taken_q.size() == 0) fail_now("snoop lookup without an accepted snoop");
      if (line_of(snoop_taken_q[0].addr) != exd.req_line)
        fail_now($sformatf("snoop lookup for line %0h, expected %0h", exd.req_line,
                           line_of(snoop_taken_q[0].addr)));
      j = new();
      j.kind = 1;
      j.op = int'(snoop_taken_q[0].op);
      j.tag = int'(snoop_taken_q[0].tag);
      jobs[exd.req_line].push_back(j);
      snoop_line[j.tag] = exd.req_line;
      snoop_op[j.tag]   = j.op;
      void'(snoop_taken_q.pop_front());
      if (fab_req.valid && line_of(fab_req.pkt.hdr.addr) == exd.req_line) begin
        stat_snoop_meet++;
        if (exd.req_line == meet_line) meet_seen = 1'b1;
      end
    end
    if (dut.ev.handover) stat_handover++;

    // Requests accepted by the home, in the home's order per line
    if (fab_req.valid && fab_req.ready) begin
      job_c j;
      j = new();
      j.kind = 0;
      j.op = int'(req_q[0].hdr.opcode);
      j.node = int'(req_q[0].hdr.req_node);
      j.txn = int'(req_q[0].hdr.req_txn);
      jobs[line_of(req_q[0].hdr.addr)].push_back(j);
      if (map_status(req_q[0].hdr.addr, req_q[0].hdr.src) != AMAP_LOCAL) begin
        decode_t e;
        e.line   = line_of(req_q[0].hdr.addr);
        // Status 1 for no range, 2 for the firewall, requester in 12:8, bit 16 for the fabric
        e.detail = (line_of(req_q[0].hdr.addr) >> (LINE_ADDR_W - 1)) != 0 ? 32'd1 : 32'd2;
        e.detail |= 32'(req_q[0].hdr.src) << 8;
        e.detail |= 32'h1_0000;
        decode_q.push_back(e);
      end
      if (measure) path_start = cycle;
      void'(req_q.pop_front());
    end

    // Socket snoops accepted by the home
    if (sock_snp.req_valid && sock_snp.req_ready) begin
      snoop_taken_q.push_back(snoop_q[0]);
      void'(snoop_q.pop_front());
    end

    // Snoop answers
    if (sock_snp.rsp_valid && sock_snp.rsp_ready) begin
      line_addr_t line;
      int tag;
      string error_mark;
      error_mark = "";
      if (sock_snp.rsp_error) error_mark = " E";
      tag = int'(sock_snp.rsp_tag);
      if (!snoop_line.exists(tag)) fail_now("snoop answer without a snoop");
      line = snoop_line[tag];
      observe(line, 1, 0, 0, tag, 0, $sformatf(
              "ANS %s %0d%s", string'(sock_snp.rsp_state == MESI_S ? "S" : "I"), sock_snp.rsp_has_data,
              error_mark));
      for (int node = 0; node < 32; node++) begin
        if (nodes.exists(key(node, line))) begin
          if (nodes[key(node, line)].copy == CM)
            fail_now("socket snoop answered while a node owns the line");
          if (snoop_op[tag] == int'(SL_SNP_INV) && nodes[key(node, line)].copy != CI) begin
            fail_now($sformatf("SnpInv (tag %0d) of line %0h answered while node %0d shares it",
                               tag, line, node));
          end
        end
      end
      if (sock.req_valid && !sock.req_ready && sock.req_opcode inside {SL_WB_MTOS, SL_WB_MTOI} &&
          line_of(sock.req_addr) == line)
        fail_now($sformatf("snoop of line %0h answered ahead of the socket write offered for it", line));
      if (defer_armed && line == defer_line) defer_armed = 1'b0;
      if (sock_snp.rsp_has_data) begin
        stat_snoop_data++;
        if (buf_value[sock_snp.rsp_buffer] != golden[line])
          fail_now("snoop answer carries a stale line");
        memory[line] = buf_value[sock_snp.rsp_buffer];
        pool_free(sock_snp.rsp_buffer, "link agent");
      end
      if (memory[line] != golden[line]) fail_now("memory stale after a snoop answer");
      if (snoop_op[tag] == int'(SL_SNP_INV) && rng.chance(50)) begin
        golden[line] = rng.next();
        memory[line] = golden[line];
      end
      snoop_line.delete(tag);
      arrived.delete(line);
      snoop_op.delete(tag);
    end

    // No socket write may be first offered after a snoop of its line has
    // reached the link agent. A write offered earlier may be taken later.
    if (sock.req_valid && !sock_offer_held && sock.req_opcode inside {SL_WB_MTOS, SL_WB_MTOI} &&
        (arrived.exists(line_of(sock.req_addr)) || snoop_reached(line_of(sock.req_addr))))
      fail_now("writeback issued after a socket snoop of the line reached the link agent");
    sock_offer_held = sock.req_valid && !sock.req_ready;

    // Socket requests from the home
    if (sock.req_valid && sock.req_ready) begin
      line_addr_t line;
      sock_job_t job;
      int tag;
      line = line_of(sock.req_addr);
      tag  = int'(sock.req_tag);
      if (measure && path_cycles < 0) path_cycles = cycle - path_start;
      if (sock_busy.exists(line) && sock_busy[line]) fail_now("two socket requests for one line");
      sock_busy[line] = 1'b1;
      observe(line, (tag >= 64 || evict_jobs.exists(tag)) ? 2 : (tag >= int'(SNOOP_TXN_BASE) ? 1 : 0),
              jobs[line].size() > 0 ? jobs[line][0].node : 0,
              jobs[line].size() > 0 ? jobs[line][0].txn : 0, -1, tag, $sformatf(
              "SOCK %s", sock.req_opcode.name()));
      if (sock.req_opcode inside {SL_RD_SHARED, SL_RD_OWN}) begin
        if (memory[line] != golden[line])
          fail_now($sformatf("home reads line %0h from stale memory", line));
        if (!buf_used[sock.req_buffer]) fail_now("socket read into a buffer that is not allocated");
      end else begin
        if (sock.req_opcode == SL_WB_MTOS) stat_wb_s++;
        else stat_wb_i++;
      end
      job = '{
          op: sock.req_opcode,
          tag: sock.req_tag,
          line: line,
          buffer: sock.req_buffer,
          due: cycle + 4 + longint'(rng.below(20))
      };
      sock_q.push_back(job);
    end

    // Socket completions
    if (sock.rsp_valid && sock.rsp_ready) begin
      line_addr_t line;
      line = sock_q[0].line;
      if (sock_q[0].op inside {SL_RD_SHARED, SL_RD_OWN} && jobs.exists(line)) begin
        foreach (jobs[line][i]) if (jobs[line][i].base != null) jobs[line][i].read_done = 1'b1;
      end
      void'(sock_q.pop_front());
    end
    if (sock_q.size() > 0 && sock_q[0].due <= cycle && !sock.rsp_valid) begin
      sock_job_t job;
      bit held;
      job  = sock_q[0];
      held = 1'b0;
      if (strict_link && job.op inside {SL_RD_SHARED, SL_RD_OWN}) begin
        foreach (snoop_line[t]) if (snoop_line[t] == job.line) held = 1'b1;
      end
      if (defer_armed && job.line == defer_line) held = 1'b1;
      if (!held) begin
        if (job.op inside {SL_RD_SHARED, SL_RD_OWN}) begin
          buf_value[job.buffer] = memory[job.line];
        end else begin
          if (buf_value[job.buffer] != golden[job.line])
            fail_now("home writes a stale line to the socket");
          memory[job.line] = buf_value[job.buffer];
        end
        sock_busy[job.line] = 1'b0;
        sock.rsp_valid    <= 1'b1;
        sock.rsp_tag      <= job.tag;
        sock.rsp_opcode   <= SL_CMP;
        sock.rsp_state    <= MESI_I;
        sock.rsp_has_data <= job.op inside {SL_RD_SHARED, SL_RD_OWN};
        sock.rsp_buffer   <= job.buffer;
      end else begin
        sock.rsp_valid <= 1'b0;
      end
    end else if (sock.rsp_valid && sock.rsp_ready) begin
      sock.rsp_valid <= 1'b0;
    end

    // Packets from the home to the fabric. A response takes its place in
    // the home's order of its line when the tracker hands it to its output
    // register, because the entry may then be freed and the next entry of
    // the line may start before the port takes the response.
    if (dut.u_work.u_send.rsp_valid && dut.u_work.u_send.rsp_room) begin
      pkt_t p;
      line_addr_t line;
      p = dut.u_work.u_send.rsp_pkt;
      line = line_of(p.hdr.addr);
      if (p.hdr.src != node_t'(HOME)) fail_now("response with a wrong source");
      observe(line, 0, int'(p.hdr.req_node), int'(p.hdr.req_txn), -1, 0, $sformatf(
              "RSP %s %0d %0d %0d", p.hdr.opcode.name(), p.hdr.dst, p.hdr.ack_cnt, p.hdr.stale));
      if (p.has_data && buf_value[p.buffer] != golden[line])
        fail_now($sformatf("home sends a stale line %0h", line));
    end
    if (fab_rsp_out.valid && fab_rsp_out.ready) begin
      pkt_t p;
      msg_t r;
      line_addr_t line;
      p = fab_rsp_out.pkt;
      line = line_of(p.hdr.addr);
      r = make(TO_REQUESTER, p.hdr.opcode, int'(p.hdr.req_node), line);
      r.req_txn = int'(p.hdr.req_txn);
      r.ack = int'(p.hdr.ack_cnt);
      r.stale = p.hdr.stale;
      if (p.has_data) begin
        fpl_read_t read;
        if (!p.release_buffer || p.buffer_class != LB_CLS_HT)
          fail_now("home keeps the buffer of a line it has sent");
        if (fpl_owned[p.buffer])
          fail_now($sformatf("buffer %0d sent again before the packet layer read it", p.buffer));
        r.value = buf_value[p.buffer];
        read.buffer = p.buffer;
        read.value = buf_value[p.buffer];
        read.due = cycle + 1 + longint'(rng.below(40));
        fpl_reads.push_back(read);
        fpl_owned[p.buffer] = 1'b1;
      end else if (p.release_buffer) begin
        fail_now("home releases a buffer with a response that carries no data");
      end
      send(r, 1, 10);
    end
    // A forward or Inv takes its place in the home's order when the
    // tracker hands it to its output register, as a response does
    if (dut.u_work.u_send.fwd_valid && dut.u_work.u_send.fwd_room) begin
      pkt_t p;
      line_addr_t line;
      int kind;
      string text;
      string prefix;
      p = dut.u_work.u_send.fwd_pkt;
      line = line_of(p.hdr.addr);
      prefix = "";
      if (p.hdr.to_home) prefix = "H";
      if (p.hdr.opcode == F_INV) begin
        text = $sformatf("INV%s %0d", prefix, p.hdr.dst);
      end else begin
        text = $sformatf("FWD%s %s %0d", prefix, p.hdr.opcode.name(), p.hdr.dst);
      end
      kind = !p.hdr.to_home ? 0 : (own_eviction(line, int'(p.hdr.home_txn), text) ? 2 : 1);
      observe(line, kind, int'(p.hdr.req_node), int'(p.hdr.req_txn), -1, int'(p.hdr.home_txn),
              text);
      fwd_kind_q.push_back(kind);
    end
    if (fab_fwd_out.valid && fab_fwd_out.ready) begin
      pkt_t p;
      msg_t r;
      line_addr_t line;
      int kind;
      p = fab_fwd_out.pkt;
      line = line_of(p.hdr.addr);
      if (int'(p.hdr.dst) == int'(HOME) || int'(p.hdr.dst) >= int'(NODE_COUNT)) begin
        fail_now($sformatf("forward to node %0d", p.hdr.dst));
      end
      if (fwd_kind_q.size() == 0) fail_now("forward at the port that the tracker never issued");
      kind = fwd_kind_q.pop_front();
      if (p.hdr.opcode == F_INV) begin
        if (p.hdr.to_home) stat_inv_home++;
        else stat_inv++;
        inv_targets_seen[p.hdr.dst] = 1'b1;
      end
      r = make(TO_NODE, p.hdr.opcode, int'(p.hdr.dst), line);
      r.req_node = int'(p.hdr.req_node);
      r.req_txn = int'(p.hdr.req_txn);
      r.home_txn = int'(p.hdr.home_txn);
      r.to_home = p.hdr.to_home;
      send(r, 1, 10);
      if (upgrade_at_inv && kind == 2 && p.hdr.opcode == F_INV && int'(p.hdr.dst) == upgrade_node)
        upgrade_evicted(line);
    end
    if (upgrade_at_victim && exd.rsp_valid && exd.rsp_victim_valid)
      upgrade_evicted(exd.rsp_victim_line);

    // Responses delivered to the home
    if (fab_rsp.valid && fab_rsp.ready) begin
      void'(home_q.pop_front());
    end

    // Deliver due messages in a shuffled order
    foreach (flight[i]) begin
      if (flight[i].due <= cycle) due_q.push_back(flight[i]);
      else keep_q.push_back(flight[i]);
    end
    flight = keep_q;
    due_q.shuffle();
    foreach (due_q[i]) begin
      m = due_q[i];
      case (m.kind)
        TO_REQUESTER: node_response(m);
        TO_NODE: node_forward(m);
        default: home_q.push_back(m);
      endcase
    end

    // Drive the inputs of the home
    fab_req.valid <= req_q.size() > 0;
    if (req_q.size() > 0) fab_req.pkt <= req_q[0];
    fab_rsp.valid <= home_q.size() > 0;
    if (home_q.size() > 0 && !(fab_rsp.valid && !fab_rsp.ready)) begin
      pkt_t p;
      p              = '0;
      p.hdr.opcode   = fab_op_e'(home_q[0].op);
      p.hdr.dst      = node_t'(HOME);
      p.hdr.home_txn = txn_t'(home_q[0].home_txn);
      p.hdr.to_home  = 1'b1;
      p.hdr.addr     = pa_of(home_q[0].line);
      if (home_q[0].op == int'(F_HOME_DATA)) begin
        if (ht_reserved == 0) fail_now("line sent to the home without a reservation");
        ht_reserved--;
        p.has_data = 1'b1;
        p.buffer   = pool_take(home_q[0].value);
      end
      fab_rsp.pkt <= p;
    end
    sock_snp.req_valid <= snoop_q.size() > 0;

    // Send the timed snoop into the link agent's input stage
    snp_arriving <= 1'b0;
    if (arrive_pending && arrive_at < 0 && fab_rsp.valid && fab_rsp.ready &&
        fab_rsp.pkt.hdr.opcode == F_HOME_DATA && line_of(fab_rsp.pkt.hdr.addr) == arrive_line)
      arrive_at = cycle + longint'(arrive_delay);
    if (arrive_pending && arrive_at >= 0 && cycle >= arrive_at) begin
      snoop(SL_SNP_INV, arrive_line);
      arrived[arrive_line] = 1'b1;
      arrive_pending = 1'b0;
      arrive_at = -1;
    end

    // Move snoops from the link into the link agent's input flop, which
    // flags them to the home a cycle before they can be accepted
    if (snoop_pins_q.size() > 0) begin
      snp_arriving <= 1'b1;
      foreach (snoop_pins_q[i]) snoop_q.push_back(snoop_pins_q[i]);
      snoop_pins_q.delete();
    end
    if (snoop_q.size() > 0) begin
      sock_snp.req_opcode <= snoop_q[0].op;
      sock_snp.req_tag    <= snoop_q[0].tag;
      sock_snp.req_addr   <= snoop_q[0].addr;
    end

    // Random readiness
    sock_ready_q <= !sock_hold && rng.chance(ready_percent) && !(one_credit && sock_q.size() > 0);
    fwd_ready_q  <= rng.chance(ready_percent);
    rsp_ready_q  <= rng.chance(ready_percent);
    snp_ready_q  <= rng.chance(ready_percent);
    reserve_ok_q <= rng.chance(ready_percent);

    // Answer a reservation request in the next cycle, as the pool does
    lb.reserve_grant <= rst_n && lb.reserve_valid && reserve_ok_q;
    grant_class_q    <= lb.reserve_class;
    alloc_ok_q   <= rng.chance(ready_percent);
    for (int id = 0; id < int'(LB_MAX_ENTRIES); id++) begin
      if (!buf_used[id]) begin
        next_free_q <= lb_id_t'(id);
        break;
      end
    end
  endtask

  // A packet to the home must not change while it waits, so a HomeData
  // buffer is taken once, when the packet is first offered
  assign sock.req_ready        = sock_ready_q;
  assign fab_fwd_out.ready     = fwd_ready_q;
  assign fab_rsp_out.ready     = rsp_ready_q;
  assign sock_snp.rsp_ready    = snp_ready_q;
  assign lb.alloc_grant        = lb.alloc_valid && alloc_ok_q;
  assign lb.alloc_id           = next_free_q;
  assign sock_snp.req_has_data = 1'b0;
  assign sock_snp.req_buffer   = '0;
  assign sock.rsp_state        = MESI_I;
  assign sock.rsp_poison       = 1'b0;
  assign amap.result_home      = node_t'(HOME);
  assign amap.result_uncached  = 1'b0;

  // ---------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------

  // Upgrade from the chosen node if it still holds the evicted line
  task automatic upgrade_evicted(input line_addr_t line);
    node_line_c s;
    s = node_of(upgrade_node, line);
    if (s.copy == CS && !s.busy && !s.wb) begin
      issue(upgrade_node, F_UPGRADE, line);
      stat_evict_upgrade++;
    end
  endtask

  function automatic bit quiet();
    if (req_q.size() > 0 || home_q.size() > 0 || flight.size() > 0 || snoop_q.size() > 0 ||
        snoop_pins_q.size() > 0 || snoop_taken_q.size() > 0)
      return 1'b0;
    if (sock_q.size() > 0 || snoop_line.num() > 0) return 1'b0;
    if (dut.ent.valid != '0) return 1'b0;
    foreach (nodes[k]) if (nodes[k].busy || nodes[k].wb) return 1'b0;
    foreach (jobs[l]) if (jobs[l].size() > 0) return 1'b0;
    if (ht_reserved != 0) return 1'b0;
    foreach (buf_used[i]) if (buf_used[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Print the busy entries of the tracker
  task automatic dump_entries();
    for (int e = 0; e < 64 + int'(EVICT_ENTRIES); e++) begin
      if (dut.ent.valid[e]) begin
        $display(
            "  entry %0d line %0h kind %s phase %s linked %0b tail %0b next %0b/%0d dir_wait %0b way %0b",
            e, dut.ent.lines[e], dut.ent.kind[e].name(), dut.ent.phase[e].name(), dut.ent.linked[e],
            dut.ent.tail[e], dut.ent.next_valid[e], dut.ent.next[e], dut.ent.dir_wait[e], dut.ent.has_way[e]);
        $display(
            "    resv %0b buf %0b/%0b sock %0b/%0b rsp %0b fwd %0b inv %h acks %0d data %0b snp %0b free %0b",
            dut.ent.need_reserve[e], dut.ent.need_buffer[e], dut.ent.buf_held[e], dut.ent.sock_pend[e],
            dut.ent.sock_wait[e], dut.ent.rsp_pend[e], dut.ent.fwd_pend[e], dut.ent.inv_mask[e],
            dut.ent.acks_wait[e], dut.ent.data_wait[e], dut.ent.snp_pend[e], dut.ent.free_pend[e]);
      end
    end
  endtask

  task automatic wait_quiet(input string label);
    longint start;
    start = cycle;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        string detail;
        detail = "";
        foreach (jobs[l])
        if (jobs[l].size() > 0) begin
          detail = {
            detail,
            $sformatf(
                " line %0h job kind %0d op %0d node %0d expects",
                l,
                jobs[l][0].kind,
                jobs[l][0].op,
                jobs[l][0].node
            )
          };
          foreach (jobs[l][0].expect_q[i]) detail = {detail, " [", jobs[l][0].expect_q[i], "]"};
        end
        dump_entries();
        fail_now($sformatf("watchdog in %s, no progress for %0d cycles;%s", label, WATCHDOG, detail
                 ));
      end
    end
    $display("[%0d] %s done in %0d cycles", cycle, label, cycle - start);
  endtask

  task automatic snoop(input sl_op_e op, input line_addr_t line);
    snoop_t s;
    touch(line);
    s.op = op;
    s.tag = sl_tag_t'(snoop_tag_next);
    s.addr = pa_of(line);
    snoop_tag_next = (snoop_tag_next + 1) % 8;
    snoop_pins_q.push_back(s);
  endtask

  task automatic clear_models();
    nodes.delete();
    dirs.delete();
    jobs.delete();
    evict_jobs.delete();
    golden.delete();
    memory.delete();
    txn_line.delete();
    flight.delete();
    req_q.delete();
    home_q.delete();
    sock_q.delete();
    fpl_reads.delete();
    decode_q.delete();
    foreach (fpl_owned[i]) fpl_owned[i] = 1'b0;
    sock_busy.delete();
    snoop_q.delete();
    snoop_pins_q.delete();
    fwd_kind_q.delete();
    snoop_taken_q.delete();
    snoop_line.delete();
    snoop_op.delete();
    foreach (buf_used[i]) buf_used[i] = 1'b0;
    ht_reserved = 0;
    foreach (txn_next[i]) txn_next[i] = 0;
  endtask

  task automatic reset_machine(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_models();
    fab_req.valid      <= 1'b0;
    fab_rsp.valid      <= 1'b0;
    sock_snp.req_valid <= 1'b0;
    sock.rsp_valid     <= 1'b0;
    amap.result_valid  <= 1'b0;

    // Offer a request in the first cycle after reset
    issue(0, F_RD_SHARED, line_at(7, 3));
    fab_req.valid <= 1'b1;
    fab_req.pkt   <= req_q[0];
    rst_n         <= 1'b1;
  endtask

  task automatic wait_sweep();
    while (!cfg.exd_sweep_done) @(posedge clk);
  endtask

  // Expect a value and report it
  task automatic expect_equal(input string what, input int got, input int want);
    if (got != want) fail_now($sformatf("%s: got %0d, expected %0d", what, got, want));
    $display("[%0d]   %s = %0d", cycle, what, got);
  endtask

  // One random request from a node that may send it
  task automatic random_request(input line_addr_t lines[$], input bit with_snoops);
    int node;
    line_addr_t line;
    node_line_c s;
    node = int'(rng.below(NODE_COUNT));
    if (node == int'(HOME)) return;
    line = lines[rng.below(lines.size())];
    touch(line);
    if (with_snoops && rng.chance(4)) begin
      // At most one snoop of a line is outstanding
      foreach (snoop_line[t]) if (snoop_line[t] == line) return;
      foreach (snoop_q[i]) if (line_of(snoop_q[i].addr) == line) return;
      foreach (snoop_pins_q[i]) if (line_of(snoop_pins_q[i].addr) == line) return;
      foreach (snoop_taken_q[i]) if (line_of(snoop_taken_q[i].addr) == line) return;
      if (snoop_line.num() + snoop_q.size() + snoop_pins_q.size() + snoop_taken_q.size() < 4)
        snoop(rng.chance(50) ? SL_SNP_INV : SL_SNP_DATA, line);
      return;
    end
    s = node_of(node, line);
    if (s.busy || s.wb) return;
    case (s.copy)
      CI: issue(node, rng.chance(60) ? F_RD_SHARED : F_RD_OWN, line);
      CS: begin
        if (rng.chance(20)) s.copy = CI;
        else issue(node, rng.chance(60) ? F_UPGRADE : F_RD_OWN, line);
      end
      default: if (rng.chance(50)) issue(node, F_PUTM, line);
    endcase
  endtask

  task automatic run_random(input int requests, input bit with_snoops);
    line_addr_t lines[$];
    // Twenty lines share one set so that the directory evicts
    for (int way = 0; way < 20; way++) lines.push_back(line_at(7, way));
    for (int set = 30; set < 36; set++) lines.push_back(line_at(set, 1));
    lines.push_back(line_at(40, 0) | (line_addr_t'(1) << (LINE_ADDR_W - 1)));
    for (int n = 0; n < requests; n++) begin
      random_request(lines, with_snoops);
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        dump_entries();
        fail_now("watchdog during random traffic");
      end
      if (rng.chance(2)) repeat (rng.below(40)) @(posedge clk);
    end
    wait_quiet("random traffic");
  endtask

  // ---------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------

  task automatic directed();
    line_addr_t line;
    int base;

    // Read of a HOME line, measuring the path through the tracker
    ready_percent = 100;
    measure = 1'b1;
    path_cycles = -1;
    line = line_at(1, 0);
    issue(0, F_RD_SHARED, line);
    wait_quiet("read of a HOME line");
    measure = 1'b0;
    $display("[%0d]   request accepted to socket request: %0d cycles", cycle, path_cycles);
    expect_equal("node 0 holds the line in S", node_of(0, line).copy, CS);
    ready_percent = 80;

    // Read of a FRESH line
    issue(1, F_RD_SHARED, line);
    wait_quiet("read of a FRESH line");
    expect_equal("node 1 holds the line in S", node_of(1, line).copy, CS);

    // RdOwn with two sharers
    base = stat_inv;
    issue(3, F_RD_OWN, line);
    wait_quiet("RdOwn with sharers");
    expect_equal("Invs sent", stat_inv - base, 2);
    expect_equal("ack count in DataM", last_ack, 2);
    expect_equal("node 3 owns the line", node_of(3, line).copy, CM);

    // Upgrade named by an exact pointer gets GrantM
    line = line_at(2, 0);
    issue(0, F_RD_SHARED, line);
    issue(1, F_RD_SHARED, line);
    wait_quiet("two sharers");
    base = stat_grant;
    issue(0, F_UPGRADE, line);
    wait_quiet("Upgrade with GrantM");
    expect_equal("GrantM received", stat_grant - base, 1);
    expect_equal("ack count in GrantM", last_ack, 1);

    // Upgrade in pair-vector mode gets DataM; the Invs skip the home and the
    // nodes at or above the node count
    line = line_at(3, 0);
    issue(0, F_RD_SHARED, line);
    issue(1, F_RD_SHARED, line);
    issue(3, F_RD_SHARED, line);
    issue(4, F_RD_SHARED, line);
    issue(6, F_RD_SHARED, line);
    wait_quiet("five sharers, pair vector");
    base = stat_inv;
    inv_targets_seen = '0;
    issue(0, F_UPGRADE, line);
    wait_quiet("Upgrade in vector mode");
    expect_equal("response opcode is DataM", last_rsp_op, int'(F_DATA_M));
    expect_equal("Invs sent", stat_inv - base, 5);
    expect_equal("ack count", last_ack, 5);
    expect_equal("Inv targets", int'(inv_targets_seen), int'(32'b0111_1010));

    // Upgrade from a node that is not listed gets DataM
    line = line_at(4, 0);
    issue(1, F_RD_SHARED, line);
    wait_quiet("one sharer");
    begin
      node_line_c holder;
      holder = node_of(0, line);
      holder.copy = CS;
    end
    issue(0, F_UPGRADE, line);
    wait_quiet("Upgrade from an unlisted node");
    expect_equal("response opcode is DataM", last_rsp_op, int'(F_DATA_M));
    expect_equal("ack count", last_ack, 1);

    // Read of a GONE line: FwdRdShared and WbMtoS
    line = line_at(5, 0);
    issue(0, F_RD_OWN, line);
    wait_quiet("owner");
    base = stat_wb_s;
    issue(1, F_RD_SHARED, line);
    wait_quiet("read of a GONE line");
    expect_equal("WbMtoS sent", stat_wb_s - base, 1);
    expect_equal("memory holds the owner's line", int'(memory[line] == golden[line]), 1);
    expect_equal("node 1 holds the line in S", node_of(1, line).copy, CS);

    // RdOwn of a GONE line
    line = line_at(6, 0);
    issue(0, F_RD_OWN, line);
    wait_quiet("owner");
    issue(1, F_RD_OWN, line);
    wait_quiet("RdOwn of a GONE line");
    expect_equal("node 1 owns the line", node_of(1, line).copy, CM);

    // PutM from the owner
    line = line_at(8, 0);
    issue(0, F_RD_OWN, line);
    wait_quiet("owner");
    base = stat_wb_i;
    issue(0, F_PUTM, line);
    wait_quiet("PutM from the owner");
    expect_equal("WbMtoI sent", stat_wb_i - base, 1);
    expect_equal("memory holds the written line", int'(memory[line] == golden[line]), 1);

    // PutM that crosses a RdOwn is stale
    line = line_at(9, 0);
    issue(0, F_RD_OWN, line);
    wait_quiet("owner");
    base = stat_stale;
    issue(1, F_RD_OWN, line);
    issue(0, F_PUTM, line);
    wait_quiet("PutM from a node that is no longer the owner");
    expect_equal("stale WbAck", stat_stale - base, 1);

    // Requests for one line linked behind each other
    line = line_at(10, 0);
    base = stat_linked;
    issue(0, F_RD_SHARED, line);
    issue(1, F_RD_OWN, line);
    issue(3, F_RD_SHARED, line);
    issue(4, F_RD_OWN, line);
    issue(5, F_RD_SHARED, line);
    wait_quiet("five requests linked in order");
    expect_equal("requests were linked", int'(stat_linked > base), 1);

    // Socket snoops of exported lines
    line = line_at(11, 0);
    issue(0, F_RD_SHARED, line);
    issue(1, F_RD_SHARED, line);
    wait_quiet("two sharers");
    base = stat_inv_home;
    snoop(SL_SNP_INV, line);
    wait_quiet("SnpInv of a FRESH line");
    expect_equal("Invs to the home", stat_inv_home - base, 2);
    line = line_at(12, 0);
    issue(3, F_RD_OWN, line);
    wait_quiet("owner");
    base = stat_snoop_data;
    snoop(SL_SNP_DATA, line);
    wait_quiet("SnpData of a GONE line");
    expect_equal("snoop answered with data", stat_snoop_data - base, 1);
    snoop(SL_SNP_DATA, line);
    wait_quiet("SnpData of a FRESH line");
    line = line_at(13, 0);
    issue(4, F_RD_OWN, line);
    wait_quiet("owner");
    snoop(SL_SNP_INV, line);
    wait_quiet("SnpInv of a GONE line");
    snoop(SL_SNP_INV, line_at(14, 0));
    wait_quiet("SnpInv of a HOME line");

    // Refused addresses
    base = stat_err;
    issue(0, F_RD_SHARED, line_at(15, 0) | (line_addr_t'(1) << (LINE_ADDR_W - 1)));
    issue(6, F_RD_OWN, line_at(16, 0) | (line_addr_t'(1) << (LINE_ADDR_W - 2)));
    wait_quiet("refused requests");
    expect_equal("ErrRsp received", stat_err - base, 2);
    expect_equal("decode errors logged", stat_decode_log, 2);

    // Eviction of FRESH and GONE lines from one full set
    for (int way = 0; way < 16; way++) begin
      issue(way % 2 == 0 ? 0 : 1, way % 4 < 2 ? F_RD_SHARED : F_RD_OWN, line_at(20, way));
    end
    wait_quiet("sixteen lines in one set");
    for (int way = 16; way < 24; way++) begin
      issue(3, way % 2 == 0 ? F_RD_SHARED : F_RD_OWN, line_at(20, way));
      issue(4, F_RD_SHARED, line_at(20, way - 16));
    end
    wait_quiet("evictions");
    $display("[%0d]   evictions: %0d FRESH, %0d GONE", cycle, stat_evict_fresh, stat_evict_gone);
    expect_equal("FRESH line evicted", int'(stat_evict_fresh > 0), 1);
    expect_equal("GONE line evicted", int'(stat_evict_gone > 0), 1);

    // An uncorrectable directory error makes its set unknown
    inject_exd = 1'b1;
    line = line_at(50, 0);
    issue(0, F_RD_SHARED, line);
    while (!cfg.exd_injected) @(posedge clk);
    inject_exd = 1'b0;
    wait_quiet("read whose directory row is written with two bad bits");
    dead_set[50] = 1'b1;
    base = stat_err;
    issue(1, F_RD_SHARED, line_at(50, 1));
    issue(3, F_RD_OWN, line);
    snoop(SL_SNP_INV, line_at(50, 2));
    wait_quiet("requests to a set with an uncorrectable way");
    expect_equal("ErrRsp for unknown lookups", stat_err - base, 2);
    expect_equal("uncorrectable error logged", int'(stat_dir_ue > 0), 1);

    race();
  endtask

  // A local upgrade (SnpInv from the socket) and a remote RdOwn reach the
  // home together, in both orders, for a line in HOME, FRESH and GONE. The
  // socket holds the home's own read while its snoop is open.
  task automatic race();
    line_addr_t line;
    int beside;
    strict_link   = 1'b1;
    ready_percent = 100;
    for (int order = 0; order < 2; order++) begin
      string first;
      first = order == 0 ? "snoop first" : "request first";

      // Line in HOME
      line  = line_at(60 + order, 0);
      race_pair(order, line);
      wait_quiet($sformatf("race on a HOME line, %s", first));
      if (order == 0) expect_equal("request in the snoop's CAM cycle", int'(meet_seen), 1);
      expect_equal("node 4 owns the line", node_of(4, line).copy, CM);
      expect_equal("ack count", last_ack, 0);

      // Line in FRESH with two sharers
      line = line_at(62 + order, 0);
      issue(1, F_RD_SHARED, line);
      issue(3, F_RD_SHARED, line);
      wait_quiet("two sharers");
      beside = stat_beside;
      race_pair(order, line);
      wait_quiet($sformatf("race on a FRESH line, %s", first));
      expect_equal("node 4 owns the line", node_of(4, line).copy, CM);
      expect_equal("ack count after the snoop took the sharers", last_ack, 0);
      expect_equal("sharers kept", int'(node_of(1, line).copy != CI || node_of(3, line).copy != CI),
                   0);
      if (order == 1) expect_equal("snoop served beside the RdOwn", stat_beside - beside, 1);

      // Line in GONE
      line = line_at(64 + order, 0);
      issue(3, F_RD_OWN, line);
      wait_quiet("owner");
      race_pair(order, line);
      wait_quiet($sformatf("race on a GONE line, %s", first));
      expect_equal("node 3 lost the line", node_of(3, line).copy, CI);

      // The RdOwn served first leaves node 4 the owner that the snoop recalls
      if (order == 0) expect_equal("node 4 owns the line", node_of(4, line).copy, CM);
      else expect_equal("node 4 lost the line to the recall", node_of(4, line).copy, CI);
    end

    // Upgrade from a listed sharer that a snoop invalidates first gets DataM
    line = line_at(66, 0);
    issue(1, F_RD_SHARED, line);
    issue(3, F_RD_SHARED, line);
    wait_quiet("two sharers");
    issue(1, F_UPGRADE, line);
    @(posedge clk);
    snoop(SL_SNP_INV, line);
    wait_quiet("Upgrade raced by a SnpInv");
    expect_equal("response opcode is DataM", last_rsp_op, int'(F_DATA_M));
    expect_equal("node 1 owns the line", node_of(1, line).copy, CM);
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // A back-invalidation of a directory victim crosses an Upgrade from the
  // same node, sent when the victim is handed back (reaching the home before
  // the Inv leaves) or when the Inv leaves the home (reaching it after), with
  // the node in an exact pointer and in pair-vector mode
  task automatic evict_upgrade();
    int    base;
    int    nodes_of_mode[2] [$];
    string mode_name    [2];
    string when_name    [2];
    nodes_of_mode[0] = '{1, 3};
    nodes_of_mode[1] = '{0, 1, 3, 4, 5};
    mode_name[0] = "exact pointers";
    mode_name[1] = "pair vector";
    when_name[0] = "victim";
    when_name[1] = "Inv";
    upgrade_node = 1;
    for (int mode = 0; mode < 2; mode++) begin
      for (int when = 0; when < 2; when++) begin
        int set;
        set = 70 + 2 * mode + when;

        // Fill one set with lines that node 1 shares
        for (int way = 0; way < 16; way++) begin
          foreach (nodes_of_mode[mode][n])
          issue(nodes_of_mode[mode][n], F_RD_SHARED, line_at(set, way));
        end
        wait_quiet($sformatf("sixteen shared lines, %s", mode_name[mode]));

        // Allocate new lines in the set while node 1 upgrades each victim
        base = stat_evict_upgrade;
        upgrade_at_victim = when == 0;
        upgrade_at_inv = when == 1;
        for (int way = 16; way < 20; way++) issue(6, F_RD_SHARED, line_at(set, way));
        wait_quiet(
            $sformatf(
            "evictions crossed by Upgrades sent at the %s, %s", when_name[when], mode_name[mode]));
        $display("[%0d]   Upgrades crossing an eviction: %0d", cycle, stat_evict_upgrade - base);
        if (stat_evict_upgrade == base) fail_now("no Upgrade crossed an eviction");
        upgrade_at_victim = 1'b0;
        upgrade_at_inv = 1'b0;
      end
    end
    $display("[%0d]   GrantM received %0d", cycle, stat_grant);
  endtask

  // A directory victim whose line has a socket snoop waiting. Fifteen lines
  // of a full set are kept busy by reads that the outputs hold back, so the
  // sixteenth is the victim of the next allocation. The snoop is taken while
  // that allocation is in the bank, either as the line's first entry or
  // behind a read of the line. The victim's recall must drop its WbMtoI and
  // answer the snoop with the recalled line.
  task automatic snoop_relink();
    line_addr_t victim;
    int set;
    int dropped;
    int reached;
    string variant_name[2];
    variant_name[0] = "snoop first";
    variant_name[1] = "snoop behind a read";
    strict_link = 1'b1;
    for (int variant = 0; variant < 2; variant++) begin
      set = 90 + variant;
      victim = line_at(set, 0);

      // Fill the set with owned lines
      ready_percent = 100;
      for (int way = 0; way < 16; way++) issue(1, F_RD_OWN, line_at(set, way));
      wait_quiet($sformatf("sixteen owned lines, %s", variant_name[variant]));

      // Hold fifteen of them busy
      ready_percent = 0;
      for (int way = 1; way < 16; way++) issue(3, F_RD_SHARED, line_at(set, way));
      while (req_q.size() > 0) @(posedge clk);
      repeat (40) @(posedge clk);

      // Allocate into the full set, then send the read and the snoop
      dropped = stat_dropped;
      reached = stat_relink_snoop[variant];
      issue(6, F_RD_SHARED, line_at(set, 16));
      if (variant == 1) issue(4, F_RD_SHARED, victim);
      while (req_q.size() > 0) @(posedge clk);
      snoop(SL_SNP_INV, victim);
      repeat (40) @(posedge clk);
      ready_percent = 100;
      wait_quiet($sformatf("victim with a waiting snoop, %s", variant_name[variant]));
      expect_equal($sformatf("victims that met a waiting snoop, %s", variant_name[variant]),
                   stat_relink_snoop[variant] - reached, 1);
      expect_equal("recall writes given to the snoop", stat_dropped - dropped, 1);
      expect_equal("node 1 lost the line", node_of(1, victim).copy, CI);
    end
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // One directory pass per request: the cases of the sequencing's review
  // that only a chain of entries on one line reaches
  task automatic one_pass();
    line_addr_t line;
    int base;
    int chains;
    int offsets[80];
    int crossing;
    int lookups;
    int updates;
    strict_link   = 1'b1;
    ready_percent = 100;

    // A read of an idle line costs one operation. Node 2 is the home.
    line    = line_at(110, 0);
    lookups = stat_lookups;
    updates = stat_updates;
    issue(1, F_RD_SHARED, line);
    wait_quiet("read of a HOME line");
    issue(3, F_RD_SHARED, line);
    wait_quiet("read of a FRESH line");
    issue(4, F_RD_OWN, line);
    wait_quiet("RdOwn of a FRESH line");
    expect_equal("lookups for three requests", stat_lookups - lookups, 3);
    expect_equal("updates for three requests", stat_updates - updates, 0);

    // H1: a PutM from the owner ends HOME and frees the way, a RdShared
    // linked behind it allocates the way, and a SnpData placed between them
    // hands the line on without writing HOME. Each snoop delay gives its own
    // order, and a RdOwn afterwards must find the reader in the directory.
    chains = 0;
    for (int delay = 0; delay < 8; delay++) begin
      line = line_at(120 + delay, 0);
      issue(1, F_RD_OWN, line);
      wait_quiet("owner");
      watch_line = line;
      chain_seen = 1'b0;
      issue(1, F_PUTM, line);
      issue(3, F_RD_SHARED, line);
      repeat (delay) @(posedge clk);
      snoop(SL_SNP_DATA, line);
      wait_quiet($sformatf("PutM, SnpData and RdShared, snoop after %0d cycles", delay));
      if (chain_seen) chains++;
      $display("[%0d]   snoop after %0d cycles %s between the PutM and the RdShared", cycle, delay,
               chain_seen ? "linked" : "not linked");
      expect_equal("node 3 holds the line in S", node_of(3, line).copy, CS);
      issue(4, F_RD_OWN, line);
      wait_quiet("RdOwn after the PutM chain");
      expect_equal("node 3 invalidated by the RdOwn", node_of(3, line).copy, CI);
    end
    if (chains == 0) fail_now("no snoop delay linked the SnpData between the PutM and the RdShared");

    // H2: a SnpInv served beside a RdOwn sends no operation, so the RdOwn's
    // applied GONE stays, and a later read forwards to the new owner
    line = line_at(130, 0);
    issue(1, F_RD_SHARED, line);
    issue(3, F_RD_SHARED, line);
    wait_quiet("two sharers");
    base = stat_beside;
    issue(4, F_RD_OWN, line);
    @(posedge clk);
    snoop(SL_SNP_INV, line);
    wait_quiet("SnpInv beside a RdOwn");
    expect_equal("snoop served beside the RdOwn", stat_beside - base, 1);
    expect_equal("node 4 owns the line", node_of(4, line).copy, CM);
    issue(5, F_RD_SHARED, line);
    wait_quiet("read after the RdOwn");
    expect_equal("node 4 kept a shared copy after the forward", node_of(4, line).copy, CS);

    // H7: a snoop timed to every cycle around the free of the line's
    // entry is either linked behind it and woken, or finds the line idle
    fixed_answers = 1;
    for (int delay = 0; delay < 80; delay++) begin
      line = line_at(140 + delay, 0);
      watch_line = line;
      watch_free_at = -1;
      watch_link_at = -1;
      issue(1, F_RD_SHARED, line);
      while (req_q.size() > 0) @(posedge clk);
      repeat (delay) @(posedge clk);
      snoop(delay % 2 == 0 ? SL_SNP_INV : SL_SNP_DATA, line);
      wait_quiet($sformatf("snoop %0d cycles after a read", delay));
      offsets[delay] = (watch_free_at >= 0 && watch_link_at >= 0) ? watch_link_at - watch_free_at : 999;
    end
    fixed_answers = 0;

    // Two neighbouring delays must straddle the free: the earlier snoop is
    // placed behind the read's entry, which is then freed later, and the
    // later one resolves at most a cycle after the free
    crossing = -1;
    for (int delay = 0; delay < 79; delay++) begin
      if (offsets[delay] < 0 && offsets[delay + 1] >= 0 && offsets[delay + 1] <= 1 && crossing < 0)
        crossing = delay;
    end
    if (crossing < 0) fail_now("no two neighbouring snoop delays straddled the free of the read's entry");
    $display("[%0d]   snoop after %0d cycles resolved %0d cycles before the free, after %0d cycles %0d after it",
             cycle, crossing, -offsets[crossing], crossing + 1, offsets[crossing + 1]);
    watch_line = '1;
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // A SnpInv served beside a RdOwn sends its Invs while the RdOwn's own
  // socket request is still held, so the snoop's first message comes before
  // the read's first message
  task automatic snoop_before_read();
    line_addr_t line;
    int beside;
    int inv_home;
    strict_link   = 1'b1;
    ready_percent = 100;
    line          = line_at(70, 0);

    // Make two sharers
    issue(1, F_RD_SHARED, line);
    issue(3, F_RD_SHARED, line);
    wait_quiet("two sharers");

    // Hold the socket request port, then send the RdOwn and the snoop
    beside    = stat_beside;
    inv_home  = stat_inv_home;
    sock_hold = 1'b1;
    issue(4, F_RD_OWN, line);
    while (req_q.size() > 0) @(posedge clk);
    repeat (30) @(posedge clk);
    snoop(SL_SNP_INV, line);
    repeat (60) @(posedge clk);
    expect_equal("snoop Invs sent before the socket read", stat_inv_home - inv_home, 2);

    // Let the RdOwn reach the socket
    sock_hold = 1'b0;
    wait_quiet("snoop served beside a held RdOwn");
    expect_equal("snoop served beside the RdOwn", stat_beside - beside, 1);
    expect_equal("node 4 owns the line", node_of(4, line).copy, CM);
    expect_equal("ack count after the snoop took the sharers", last_ack, 0);
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // A socket snoop reaches the link agent's input stage a cycle before the
  // tracker sees it. It is timed to each of the cycles after the owner's line
  // reaches the home, so one of them meets the cycle in which the tracker
  // would first offer its WbMtoS for the line.
  task automatic snoop_arriving();
    strict_link   = 1'b1;
    ready_percent = 100;
    arrive_at     = -1;
    for (int delay = 0; delay < 8; delay++) begin
      line_addr_t line;
      line = line_at(100 + delay, 0);
      issue(1, F_RD_OWN, line);
      wait_quiet("owner");
      arrive_line    = line;
      arrive_delay   = delay;
      arrive_pending = 1'b1;
      issue(3, F_RD_SHARED, line);
      wait_quiet($sformatf("read of an owned line, snoop %0d cycles after the line", delay));
      if (arrive_pending) fail_now("the timed snoop was never sent");
    end
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // Present a remote RdOwn from node 4 and a SnpInv for one line. In order 0
  // the request reaches the home in the cycle in which the snoop leaves the
  // intake register for the CAM, so the snoop is taken first. In order 1
  // the snoop comes a cycle after the request.
  task automatic race_pair(input int order, input line_addr_t line);
    if (order == 0) begin
      meet_line = line;
      meet_seen = 1'b0;
      snoop(SL_SNP_INV, line);
      repeat (MEET_LEAD) @(posedge clk);
      issue(4, F_RD_OWN, line);
    end else begin
      issue(4, F_RD_OWN, line);
      @(posedge clk);
      snoop(SL_SNP_INV, line);
    end
  endtask

  // A remote RdOwn reaches the home in each cycle around the one in which
  // a SnpInv of its line leaves the intake register, for a line in HOME,
  // FRESH and GONE. One delay must meet the snoop's cycle exactly, and the
  // request that meets it is taken after the snoop.
  task automatic snoop_meets_request();
    line_addr_t line;
    string state_name[3];
    state_name[0] = "HOME";
    state_name[1] = "FRESH";
    state_name[2] = "GONE";
    strict_link   = 1'b1;
    ready_percent = 100;
    for (int state = 0; state < 3; state++) begin
      int met;
      met = 0;
      for (int delay = 0; delay < 6; delay++) begin
        int first_snoop;
        line = line_at(150 + 8 * state + delay, 0);
        if (state == 1) begin
          issue(1, F_RD_SHARED, line);
          issue(3, F_RD_SHARED, line);
          wait_quiet("two sharers");
        end else if (state == 2) begin
          issue(3, F_RD_OWN, line);
          wait_quiet("owner");
        end
        meet_line = line;
        meet_seen = 1'b0;
        order_line = line;
        order_first = -1;
        snoop(SL_SNP_INV, line);
        repeat (delay) @(posedge clk);
        issue(4, F_RD_OWN, line);
        wait_quiet($sformatf("SnpInv and RdOwn %0d cycles apart, %s line", delay,
                             state_name[state]));
        first_snoop = order_first;
        $display("[%0d]   %s first, request in the snoop's CAM cycle %0d", cycle,
                 first_snoop == 1 ? "snoop" : "request", meet_seen);
        if (meet_seen) begin
          met++;
          if (first_snoop != 1) fail_now("request taken ahead of the snoop it met");
        end
        // A request first on a GONE line leaves node 4 the owner that the
        // snoop recalls. Otherwise the snoop is served first or beside the
        // request's socket read.
        expect_equal("node 4 owns the line", node_of(4, line).copy,
                     (first_snoop == 1 || state != 2) ? CM : CI);
      end
      expect_equal($sformatf("delays that met the snoop's CAM cycle, %s line", state_name[state]),
                   int'(met > 0), 1);
    end
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // The socket keeps its four SNP credits busy with snoops of other lines
  // while a remote owner writes its line back, so that a snoop is at the
  // tracker's input or in its intake register in nearly every cycle. In the
  // even rounds every snoop is a SnpData of a HOME line, answered at once.
  // In the odd rounds half of them are SnpInv of lines that two nodes
  // share, which stay open until both InvAcks are back. The WbMtoI must
  // still reach the socket within STREAM_WRITE_BOUND cycles of the PutM's
  // acceptance, every time.
  localparam int STREAM_WRITE_BOUND = 400;

  function automatic bit tag_open(input int tag);
    if (snoop_line.exists(tag)) return 1'b1;
    foreach (snoop_q[i]) if (int'(snoop_q[i].tag) == tag) return 1'b1;
    foreach (snoop_pins_q[i]) if (int'(snoop_pins_q[i].tag) == tag) return 1'b1;
    foreach (snoop_taken_q[i]) if (int'(snoop_taken_q[i].tag) == tag) return 1'b1;
    return 1'b0;
  endfunction
  localparam int STREAM_ROUNDS = 6;

  task automatic snoop_stream();
    line_addr_t home_lines[$];
    line_addr_t shared_lines[$];
    int next_home;
    int next_shared;
    int worst;
    int held_cycles;
    strict_link   = 1'b1;
    ready_percent = 100;
    for (int n = 0; n < 12; n++) home_lines.push_back(line_at(120 + n, 0));
    for (int n = 0; n < 8; n++) shared_lines.push_back(line_at(140 + n, 0));
    next_home   = 0;
    next_shared = 0;
    worst       = 0;
    held_cycles = 0;

    for (int round = 0; round < STREAM_ROUNDS; round++) begin
      line_addr_t line;
      longint accepted;
      longint written;
      bit stop;
      line = line_at(160 + round, 0);

      // Give node 1 the line and share the snooped lines again
      issue(1, F_RD_OWN, line);
      foreach (shared_lines[i]) begin
        if (node_of(3, shared_lines[i]).copy == CI) issue(3, F_RD_SHARED, shared_lines[i]);
        if (node_of(4, shared_lines[i]).copy == CI) issue(4, F_RD_SHARED, shared_lines[i]);
      end
      wait_quiet($sformatf("round %0d set-up", round));

      // Keep four snoops open from here on
      stop = 1'b0;
      accepted = -1;
      written = -1;
      fork
        begin
          while (!stop) begin
            int open;
            open = snoop_line.num() + snoop_q.size() + snoop_pins_q.size() + snoop_taken_q.size();
            // Skip the tags of snoops still open, because a SnpInv can stay
            // open while eight faster snoops pass it
            for (int step = 0; step < 8 && tag_open(snoop_tag_next); step++)
              snoop_tag_next = (snoop_tag_next + 1) % 8;
            if (open < 4) begin
              if (round % 2 == 1 && rng.chance(50)) begin
                line_addr_t target;
                bit busy;
                target = shared_lines[next_shared];
                next_shared = (next_shared + 1) % shared_lines.size();
                busy = 1'b0;
                foreach (snoop_line[t]) if (snoop_line[t] == target) busy = 1'b1;
                foreach (snoop_q[i]) if (line_of(snoop_q[i].addr) == target) busy = 1'b1;
                foreach (snoop_taken_q[i]) if (line_of(snoop_taken_q[i].addr) == target) busy = 1'b1;
                if (!busy) snoop(SL_SNP_INV, target);
              end else begin
                line_addr_t target;
                bit busy;
                target = home_lines[next_home];
                next_home = (next_home + 1) % home_lines.size();
                busy = 1'b0;
                foreach (snoop_line[t]) if (snoop_line[t] == target) busy = 1'b1;
                foreach (snoop_q[i]) if (line_of(snoop_q[i].addr) == target) busy = 1'b1;
                foreach (snoop_taken_q[i]) if (line_of(snoop_taken_q[i].addr) == target) busy = 1'b1;
                if (!busy) snoop(SL_SNP_DATA, target);
              end
            end
            @(posedge clk);
          end
        end
        begin
          repeat (200) @(posedge clk);
          issue(1, F_PUTM, line);
          while (written < 0) begin
            @(posedge clk);
            if (dut.u_work.answer_hold_q) held_cycles++;
            if (fab_req.valid && fab_req.ready && fab_req.pkt.hdr.opcode == F_PUTM &&
                line_of(fab_req.pkt.hdr.addr) == line)
              accepted = cycle;
            if (sock.req_valid && sock.req_ready && sock.req_opcode == SL_WB_MTOI &&
                line_of(sock.req_addr) == line)
              written = cycle;
            if (accepted >= 0 && written < 0 && cycle - accepted > 4 * STREAM_WRITE_BOUND)
              fail_now($sformatf("WbMtoI of line %0h not sent %0d cycles after its PutM",
                                 line, cycle - accepted));
          end
          repeat (100) @(posedge clk);
          stop = 1'b1;
        end
      join
      $display("[%0d]   round %0d: WbMtoI %0d cycles after the PutM was accepted", cycle, round,
               written - accepted);
      if (written - accepted > STREAM_WRITE_BOUND)
        fail_now($sformatf("WbMtoI took %0d cycles behind the snoop stream, bound %0d",
                           written - accepted, STREAM_WRITE_BOUND));
      if (written - accepted > worst) worst = int'(written - accepted);
      wait_quiet($sformatf("round %0d", round));
    end
    $display("[%0d]   worst WbMtoI wait %0d cycles, snoop answers held in %0d cycles", cycle, worst,
             held_cycles);
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // The socket has one REQ buffer and keeps the tracker's RdShared of one
  // line in it until its own SnpInv of that line is answered. Meanwhile the
  // tracker offers a WbMtoS of another line, which waits for that buffer.
  // In round 0 the socket then snoops the held line alone. In round 1 it
  // first snoops the written line and then the held line. Each SnpInv of
  // the held line must be answered while the WbMtoS still waits.
  localparam int CREDIT_SNOOP_BOUND = 400;

  task automatic one_req_credit();
    strict_link   = 1'b1;
    ready_percent = 100;
    for (int round = 0; round < 2; round++) begin
      line_addr_t held_line;
      line_addr_t write_line;
      longint start;
      int wb_before;
      held_line  = line_at(190 + 2 * round, 0);
      write_line = line_at(191 + 2 * round, 0);

      // Give node 1 the line to be written
      issue(1, F_RD_OWN, write_line);
      wait_quiet("owner");

      // Fill the socket's only REQ buffer with a RdShared that it keeps
      one_credit  = 1'b1;
      defer_line  = held_line;
      defer_armed = 1'b1;
      issue(3, F_RD_SHARED, held_line);
      start = cycle;
      while (!(sock_busy.exists(held_line) && sock_busy[held_line])) begin
        @(posedge clk);
        if (cycle - start > CREDIT_SNOOP_BOUND) fail_now("RdShared of the held line never reached the socket");
      end

      // Make the tracker offer a WbMtoS, which the socket cannot take
      wb_before = stat_wb_s;
      issue(4, F_RD_SHARED, write_line);
      start = cycle;
      while (!(sock.req_valid && sock.req_opcode == SL_WB_MTOS && line_of(sock.req_addr) == write_line))
      begin
        @(posedge clk);
        if (cycle - start > CREDIT_SNOOP_BOUND) fail_now("WbMtoS of the written line never offered");
      end
      repeat (20) @(posedge clk);
      $display("[%0d]   round %0d: WbMtoS of line %0h offered, socket REQ buffer busy", cycle, round,
               write_line);

      // Snoop, and expect the held line's answer while the write waits
      if (round == 1) snoop(SL_SNP_INV, write_line);
      snoop(SL_SNP_INV, held_line);
      start = cycle;
      while (defer_armed) begin
        @(posedge clk);
        if (cycle - start > CREDIT_SNOOP_BOUND) begin
          dump_entries();
          fail_now($sformatf("SnpInv of line %0h not answered within %0d cycles while a WbMtoS waits for the socket's only REQ buffer",
                             held_line, CREDIT_SNOOP_BOUND));
        end
      end
      $display("[%0d]   round %0d: SnpInv of line %0h answered after %0d cycles", cycle, round,
               held_line, cycle - start);
      expect_equal("WbMtoS taken before the answer", stat_wb_s - wb_before, 0);
      wait_quiet($sformatf("round %0d", round));
      expect_equal("WbMtoS taken", stat_wb_s - wb_before, 1);
      expect_equal("node 4 holds the written line", node_of(4, write_line).copy, round == 1 ? CI : CS);
      one_credit = 1'b0;
    end
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // Victims answered while the directory's ready is held low. Eight full
  // sets that node 1 shares take three waves of eight reads from node 3, one
  // read per set. The ready drops after the seventh lookup of a wave is
  // taken, so the eighth read waits at the port while the seven answers
  // return victims. Every victim must still be back-invalidated.
  task automatic victim_hold();
    int fresh;
    strict_link   = 1'b1;
    ready_percent = 100;

    // Fill the sets with lines that node 1 shares
    for (int set = 0; set < HOLD_SETS; set++) begin
      for (int way = 0; way < 16; way++) issue(1, F_RD_SHARED, line_at(100 + set, way));
    end
    wait_quiet("sets filled");

    // Send each wave with the hold armed
    fresh = stat_evict_fresh;
    victim_lines.delete();
    hold_victims_max = 0;
    for (int wave = 0; wave < HOLD_WAVES; wave++) begin
      hold_taken = 0;
      hold_after = HOLD_SETS - 1;
      for (int set = 0; set < HOLD_SETS; set++) begin
        issue(3, F_RD_SHARED, line_at(100 + set, 16 + wave));
      end
      wait_quiet($sformatf("wave %0d", wave));
      if (hold_after != 0) fail_now("the directory's ready was never held low");
    end

    // Check that every victim lost its sharers
    $display("[%0d]   victims %0d, at most %0d answered in one hold beside a waiting lookup",
             cycle, victim_lines.size(), hold_victims_max);
    expect_equal("victims handed back", victim_lines.size(), HOLD_SETS * HOLD_WAVES);
    expect_equal("victims back-invalidated", stat_evict_fresh - fresh, HOLD_SETS * HOLD_WAVES);
    if (hold_victims_max < 5) fail_now("fewer than five victims answered while a lookup waited");
    foreach (victim_lines[i]) begin
      for (int node = 0; node < int'(NODE_COUNT); node++) begin
        if (nodes.exists(key(node, victim_lines[i])) && node_of(node, victim_lines[i]).copy != CI)
          fail_now($sformatf("node %0d still holds victim line %0h", node, victim_lines[i]));
      end
    end
    strict_link   = 1'b0;
    ready_percent = 80;
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  initial begin
    int seed;
    test = test_name();
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (test.len() > 2 && test.substr(test.len() - 2, test.len() - 2) == "_") begin
      seed = test.substr(test.len() - 1, test.len() - 1).atoi();
    end
    rng = new(64'(seed) * 64'h9E37_79B9);
    ready_percent = 80;
    strict_link = 1'b0;
    measure = 1'b0;
    snoop_tag_next = 0;
    sock_hold = 1'b0;
    one_credit = 1'b0;
    defer_armed = 1'b0;
    hold_after = 0;
    hold_left = 0;
    clear_models();
    fab_req.valid      = 1'b0;
    fab_rsp.valid      = 1'b0;
    sock_snp.req_valid = 1'b0;
    sock.rsp_valid     = 1'b0;
    amap.result_valid  = 1'b0;
    $display("[0] %s, seed %0d", test, seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_sweep();

    if (test == "ht_directed") begin
      directed();
    end else if (test.substr(0, 9) == "ht_random_") begin
      strict_link = test.substr(0, 14) == "ht_random_snoop";
      if (seed == 3) ready_percent = 40;
      run_random(12000, strict_link);
    end else if (test == "ht_evict_upgrade") begin
      evict_upgrade();
    end else if (test == "ht_snoop_arriving") begin
      snoop_arriving();
    end else if (test == "ht_snoop_relink") begin
      snoop_relink();
    end else if (test == "ht_snoop_before_read") begin
      snoop_before_read();
    end else if (test == "ht_snoop_meets_request") begin
      snoop_meets_request();
    end else if (test == "ht_one_pass") begin
      one_pass();
    end else if (test == "ht_snoop_stream") begin
      snoop_stream();
    end else if (test == "ht_one_req_credit") begin
      one_req_credit();
    end else if (test == "ht_victim_hold") begin
      victim_hold();
    end else if (test == "ht_reset") begin
      line_addr_t lines[$];
      for (int way = 0; way < 20; way++) lines.push_back(line_at(7, way));
      for (int n = 0; n < 400; n++) begin
        random_request(lines, 1'b0);
        @(posedge clk);
      end
      $display("[%0d] reset in mid-traffic with %0d entries busy", cycle, $countones(dut.ent.valid));
      if (dut.ent.valid == '0) fail_now("no traffic in flight at the reset");
      reset_machine(8);
      @(posedge clk);
      if (!fab_req.valid) fail_now("request not offered in the first cycle after reset");
      wait_sweep();
      wait_quiet("request in the first cycle after reset");
      run_random(1000, 1'b0);
    end else begin
      fail_now($sformatf("unknown test %s", test));
    end

    $display(
        "[%0d] jobs %0d, Invs %0d, home Invs %0d, GrantM %0d, stale %0d, evictions %0d/%0d, WbMtoS %0d, WbMtoI %0d",
        cycle, stat_done, stat_inv, stat_inv_home, stat_grant, stat_stale, stat_evict_fresh,
        stat_evict_gone, stat_wb_s, stat_wb_i);
    $display(
        "[%0d] handovers %0d, victims ahead of a waiting entry %0d, snoops behind an active entry %0d, lines evicted by their own entry %0d",
        cycle, stat_handover, stat_relink, stat_snoop_insert, stat_self_evict);
    $display("[%0d] directory lookups %0d, updates %0d", cycle, stat_lookups, stat_updates);
    $display("[%0d] snoops served beside a socket read %0d, socket writes given to a snoop %0d",
             cycle, stat_beside, stat_dropped);
    $display("[%0d] lines freed by the packet layer after reading them %0d", cycle, stat_fpl_free);
    if (stat_fpl_free == 0) fail_now("no line was handed to the packet layer");
    pass();
    $finish;
  end

endmodule
