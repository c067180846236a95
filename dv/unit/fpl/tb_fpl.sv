// Packet layer testbench: two packet layers joined port to port

module tb_fpl
  import bnc_pkg::*;
  import fpl_tb_pkg::*;
#(
    parameter int POOL_ENTRIES = LB_MAX_ENTRIES,
    parameter int SPARES = lb_fpl_spares(POOL_ENTRIES)
);

  localparam int DUTS = 2;
  localparam int PORTS = FAB_PORTS;
  localparam int LINKS = DUTS * PORTS;
  localparam int POOL_IDS = LB_MAX_ENTRIES;
  localparam int STALL_LIMIT = 20000;

  logic   clk;
  logic   rst_n;
  logic   running;
  longint cycle;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    running = 1'b0;
    cycle = 0;
  end
  string name;

  always #1 clk = ~clk;

  // -------------------------------------------------------------------------
  // Interfaces and the two packet layers
  // -------------------------------------------------------------------------

  bnc_cfg_if cfg[DUTS] ();
  bnc_pkt_if src_if[DUTS*SOURCES] ();
  bnc_pkt_if sink_if[DUTS*SOURCES] ();
  bnc_lb_ctl_if lb_if[DUTS] ();
  bnc_lb_wr_if wr_if[DUTS*PORTS] ();
  bnc_lb_rd_if rd_if[DUTS*PORTS] ();
  bnc_err_if err_if[DUTS] ();
  bnc_read_done_if ise_read_if[DUTS] ();

  route_e     [     MAX_NODES-1:0] route          [DUTS];
  logic       [LINK_TIMEOUT_W-1:0] replay_timeout;
  logic       [  LINK_LIMIT_W-1:0] replay_limit;

  logic                            tx_valid       [DUTS] [  PORTS];
  fab_flit_t                       tx_flit        [DUTS] [  PORTS];
  logic                            rx_valid       [DUTS] [  PORTS];
  fab_flit_t                       rx_flit        [DUTS] [  PORTS];

  logic                            src_valid      [DUTS] [SOURCES];
  pkt_t                            src_pkt        [DUTS] [SOURCES];
  logic                            src_ready      [DUTS] [SOURCES];
  logic                            sink_valid     [DUTS] [SOURCES];
  pkt_t                            sink_pkt       [DUTS] [SOURCES];
  logic                            sink_ready     [DUTS] [SOURCES];

  logic                            reserve_valid  [DUTS];
  lb_class_e                       reserve_class  [DUTS];
  logic                            alloc_valid    [DUTS];
  lb_class_e                       alloc_class    [DUTS];
  logic                            alloc_grant    [DUTS];
  lb_id_t                          alloc_id_q     [DUTS];
  logic                            alloc_ok_q     [DUTS];
  logic       [    LB_CLASSES-1:0] reserve_ok_q   [DUTS];
  logic                            grant_q        [DUTS];
  lb_class_e                       grant_class_q  [DUTS];
  logic                            free_valid     [DUTS];
  lb_id_t                          free_id        [DUTS];
  lb_class_e                       free_class     [DUTS];
  logic                            cancel_valid   [DUTS];

  logic                            wr_valid       [DUTS] [  PORTS];
  logic                            wr_ready       [DUTS] [  PORTS];
  lb_id_t                          wr_id          [DUTS] [  PORTS];
  logic       [    BEAT_IDX_W-1:0] wr_beat        [DUTS] [  PORTS];
  beat_t                           wr_data        [DUTS] [  PORTS];
  logic                            wr_poison      [DUTS] [  PORTS];
  logic                            rd_req_valid   [DUTS] [  PORTS];
  logic                            rd_req_ready   [DUTS] [  PORTS];
  lb_id_t                          rd_req_id      [DUTS] [  PORTS];
  logic       [    BEAT_IDX_W-1:0] rd_req_beat    [DUTS] [  PORTS];
  logic                            rd_rsp_valid   [DUTS] [  PORTS];
  logic                            rd_rsp_ready   [DUTS] [  PORTS];
  beat_t                           rd_rsp_data    [DUTS] [  PORTS];
  logic                            rd_rsp_poison  [DUTS] [  PORTS];

  logic                            err_valid      [DUTS];
  err_class_e                      err_class      [DUTS];
  pa_t                             err_addr       [DUTS];
  logic       [    APB_DATA_W-1:0] err_detail     [DUTS];
  logic       [        EVENTS-1:0] event_pulse    [DUTS];

  for (genvar d = 0; d < DUTS; d++) begin : g_dut
    assign cfg[d].enable = 1'b1;
    assign cfg[d].node_id = node_t'(d);
    assign cfg[d].node_count = NODE_COUNT_W'(MAX_NODES);
    assign cfg[d].route = route[d];
    assign cfg[d].replay_timeout = replay_timeout;
    assign cfg[d].replay_limit = replay_limit;
    assign cfg[d].inject_exd = 1'b0;
    assign cfg[d].inject_rld = 1'b0;
    assign cfg[d].inject_double = 1'b0;
    assign cfg[d].exd_sweep_done = 1'b1;
    assign cfg[d].rld_sweep_done = 1'b1;
    assign cfg[d].exd_injected = 1'b0;
    assign cfg[d].rld_injected = 1'b0;
    assign cfg[d].running = running;

    for (genvar s = 0; s < SOURCES; s++) begin : g_pkt
      assign src_if[d*SOURCES+s].valid = src_valid[d][s];
      assign src_if[d*SOURCES+s].pkt = src_pkt[d][s];
      assign src_ready[d][s] = src_if[d*SOURCES+s].ready;
      assign sink_valid[d][s] = sink_if[d*SOURCES+s].valid;
      assign sink_pkt[d][s] = sink_if[d*SOURCES+s].pkt;
      assign sink_if[d*SOURCES+s].ready = sink_ready[d][s];
    end

    assign reserve_valid[d] = lb_if[d].reserve_valid;
    assign reserve_class[d] = lb_if[d].reserve_class;
    assign lb_if[d].reserve_grant = grant_q[d];
    assign alloc_valid[d] = lb_if[d].alloc_valid;
    assign alloc_class[d] = lb_if[d].alloc_class;
    assign alloc_grant[d] = lb_if[d].alloc_valid && alloc_ok_q[d] && !refuse_q[d];
    assign lb_if[d].alloc_grant = alloc_grant[d];
    assign lb_if[d].alloc_id = alloc_id_q[d];
    assign free_valid[d] = lb_if[d].free_valid;
    assign free_id[d] = lb_if[d].free_id;
    assign free_class[d] = lb_if[d].free_class;
    assign cancel_valid[d] = lb_if[d].cancel_valid;

    for (genvar p = 0; p < PORTS; p++) begin : g_pool_port
      assign wr_valid[d][p] = wr_if[d*PORTS+p].valid;
      assign wr_if[d*PORTS+p].ready = wr_ready[d][p];
      assign wr_id[d][p] = wr_if[d*PORTS+p].id;
      assign wr_beat[d][p] = wr_if[d*PORTS+p].beat;
      assign wr_data[d][p] = wr_if[d*PORTS+p].data;
      assign wr_poison[d][p] = wr_if[d*PORTS+p].poison;
      assign rd_req_valid[d][p] = rd_if[d*PORTS+p].req_valid;
      assign rd_if[d*PORTS+p].req_ready = rd_req_ready[d][p];
      assign rd_req_id[d][p] = rd_if[d*PORTS+p].req_id;
      assign rd_req_beat[d][p] = rd_if[d*PORTS+p].req_beat;
      assign rd_if[d*PORTS+p].rsp_valid = rd_rsp_valid[d][p];
      assign rd_rsp_ready[d][p] = rd_if[d*PORTS+p].rsp_ready;
      assign rd_if[d*PORTS+p].rsp_data = rd_rsp_data[d][p];
      assign rd_if[d*PORTS+p].rsp_poison = rd_rsp_poison[d][p];
    end

    assign err_valid[d]   = err_if[d].err_valid;
    assign err_class[d]   = err_if[d].err_class;
    assign err_addr[d]    = err_if[d].err_addr;
    assign err_detail[d]  = err_if[d].err_detail;
    assign event_pulse[d] = err_if[d].event_pulse;

    bnc_fpl #(
        .NUM_NODES(MAX_NODES),
        .SPARES   (SPARES)
    ) u_fpl (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg[d].fpl),
        .fab0_rx_valid(rx_valid[d][0]),
        .fab0_rx_flit (rx_flit[d][0]),
        .fab0_tx_valid(tx_valid[d][0]),
        .fab0_tx_flit (tx_flit[d][0]),
        .fab1_rx_valid(rx_valid[d][1]),
        .fab1_rx_flit (rx_flit[d][1]),
        .fab1_tx_valid(tx_valid[d][1]),
        .fab1_tx_flit (tx_flit[d][1]),
        .rrt_req      (src_if[d*SOURCES+0].dst),
        .ucm_req      (src_if[d*SOURCES+1].dst),
        .ht_fwd       (src_if[d*SOURCES+2].dst),
        .ht_rsp       (src_if[d*SOURCES+3].dst),
        .ise_rsp      (src_if[d*SOURCES+4].dst),
        .ucm_rsp      (src_if[d*SOURCES+5].dst),
        .ht_req_in    (sink_if[d*SOURCES+SINK_HT_REQ].src),
        .ucm_req_in   (sink_if[d*SOURCES+SINK_UCM_REQ].src),
        .ise_fwd_in   (sink_if[d*SOURCES+SINK_ISE_FWD].src),
        .ht_rsp_in    (sink_if[d*SOURCES+SINK_HT_RSP].src),
        .ucm_rsp_in   (sink_if[d*SOURCES+SINK_UCM_RSP].src),
        .rrt_rsp_in   (sink_if[d*SOURCES+SINK_RRT_RSP].src),
        .lb           (lb_if[d].client),
        .lb_wr0       (wr_if[d*PORTS+0].writer),
        .lb_wr1       (wr_if[d*PORTS+1].writer),
        .lb_rd0       (rd_if[d*PORTS+0].reader),
        .lb_rd1       (rd_if[d*PORTS+1].reader),
        .ise_read     (ise_read_if[d].reporter),
        .err          (err_if[d].source)
    );
  end

  // -------------------------------------------------------------------------
  // Links and monitors
  // -------------------------------------------------------------------------

  // Link index d*PORTS+p carries port p from packet layer d to the other one
  int   link_latency[LINKS];
  int   link_corrupt[LINKS];
  int   link_drop   [LINKS];
  logic arm_valid   [LINKS];
  int   arm_type    [LINKS];
  logic arm_nak     [LINKS];
  logic arm_hit     [LINKS];
  logic corrupt_now [LINKS];
  int   corrupted   [LINKS];
  int   dropped     [LINKS];
  int   mon_errors  [LINKS];
  int   mon_new     [LINKS];
  int   mon_replayed[LINKS];
  int   mon_naks    [LINKS];
  int   mon_req_zero[LINKS];

  for (genvar d = 0; d < DUTS; d++) begin : g_link_dut
    for (genvar p = 0; p < PORTS; p++) begin : g_link_port
      fpl_tb_link u_link (
          .clk             (clk),
          .rst_n           (rst_n),
          .latency         (link_latency[d*PORTS+p]),
          .corrupt_permille(link_corrupt[d*PORTS+p]),
          .drop_permille   (link_drop[d*PORTS+p]),
          .arm_valid       (arm_valid[d*PORTS+p]),
          .arm_type        (arm_type[d*PORTS+p]),
          .arm_nak         (arm_nak[d*PORTS+p]),
          .arm_hit         (arm_hit[d*PORTS+p]),
          .corrupt_now     (corrupt_now[d*PORTS+p]),
          .in_valid        (tx_valid[d][p]),
          .in_flit         (tx_flit[d][p]),
          .out_valid       (rx_valid[1-d][p]),
          .out_flit        (rx_flit[1-d][p]),
          .corrupted       (corrupted[d*PORTS+p]),
          .dropped         (dropped[d*PORTS+p])
      );

      fpl_tb_monitor #(
          .PORT(p),
          .NAME($sformatf("link %0d->%0d port %0d", d, 1 - d, p))
      ) u_monitor (
          .clk            (clk),
          .rst_n          (rst_n),
          .running        (running),
          .route          (route[d]),
          .fwd_valid      (tx_valid[d][p]),
          .fwd_flit       (tx_flit[d][p]),
          .rev_valid      (tx_valid[1-d][p]),
          .rev_flit       (tx_flit[1-d][p]),
          .errors         (mon_errors[d*PORTS+p]),
          .new_flits      (mon_new[d*PORTS+p]),
          .replayed_flits (mon_replayed[d*PORTS+p]),
          .naks           (mon_naks[d*PORTS+p]),
          .req_credit_zero(mon_req_zero[d*PORTS+p])
      );
    end
  end

  // -------------------------------------------------------------------------
  // Pool model
  // -------------------------------------------------------------------------

  typedef enum int {
    BUF_FREE,
    BUF_STASH,
    BUF_SENDER,
    BUF_RECEIVER
  } buf_state_e;

  typedef struct {
    lb_id_t id;
    logic [BEAT_IDX_W-1:0] beat;
    longint due;
  } read_req_t;

  buf_state_e pool_state                [DUTS] [  POOL_IDS];
  beat_t      pool_data                 [DUTS] [  POOL_IDS] [2];
  bit         pool_poison               [DUTS] [  POOL_IDS] [2];
  bit         pool_written              [DUTS] [  POOL_IDS] [2];
  int         pool_res                  [DUTS] [LB_CLASSES];
  read_req_t  read_queue                [DUTS] [     PORTS] [$];
  int         pool_ready_permille = 850;
  bit         pool_write_stall          [DUTS];
  int         pool_latency_max = 3;
  int         pool_errors = 0;

  // Sender buffers: packets sent from each, beats read, and whether the
  // packet layer must free it
  int         send_count                [DUTS] [  POOL_IDS];
  int         beats_due                 [DUTS] [  POOL_IDS];
  int         beats_read                [DUTS] [  POOL_IDS];
  bit         released                  [DUTS] [  POOL_IDS];
  bit         shared_buffer             [DUTS] [  POOL_IDS];
  lb_class_e  release_class             [DUTS] [  POOL_IDS];
  int         frees                     [DUTS];
  int         shared_frees              [DUTS];
  int         cross_port_shares = 0;

  // Snoop engine packets not yet reported read
  int         ise_unread                [DUTS] [  POOL_IDS];
  int         ise_reports = 0;

  // Allocation comes from a stash of two ready IDs, refilled once every
  // refill_period cycles, and can be refused for a stretch. The class of a
  // received buffer is known only when its packet is delivered, so the
  // reservation is checked there.
  bit         pool_refuse               [DUTS];
  logic       refuse_q                  [DUTS];
  int         pool_stash                [DUTS] [$];
  int         refill_period = 1;
  int         dry_asks                  [DUTS];
  int         cancels                   [DUTS];

  task automatic pool_error(input string text);
    if (pool_errors < 10) $display("pool: ERROR %s", text);
    pool_errors++;
  endtask

  function automatic int pool_take(input int d);
    int found;
    found = -1;
    begin
      int start;
      start = $urandom_range(POOL_IDS - 1);
      for (int step = 0; step < POOL_IDS && found < 0; step++) begin
        int id;
        id = (start + step) % POOL_IDS;
        if (pool_state[d][id] == BUF_FREE) found = id;
      end
    end
    return found;
  endfunction

  function automatic int pool_free_count(input int d);
    int count;
    count = 0;
    for (int id = 0; id < POOL_IDS; id++) if (pool_state[d][id] == BUF_FREE) count++;
    return count;
  endfunction

  function automatic void sender_clear(input int d, input int id);
    send_count[d][id] = 0;
    beats_due[d][id] = 0;
    beats_read[d][id] = 0;
    released[d][id] = 1'b0;
    shared_buffer[d][id] = 1'b0;
  endfunction

  // A free from the packet layer must name a released sender buffer whose
  // every packet has been read in full
  task automatic packet_layer_free(input int d, input int id, input lb_class_e freed_class);
    if (pool_state[d][id] != BUF_SENDER) begin
      pool_error($sformatf("dut %0d freed buffer %0d, not held by a sender", d, id));
    end else if (!released[d][id]) begin
      pool_error($sformatf("dut %0d freed buffer %0d, which its sender keeps", d, id));
    end else if (freed_class != release_class[d][id]) begin
      pool_error($sformatf(
                 "dut %0d freed buffer %0d in class %0d, released in %0d",
                 d,
                 id,
                 freed_class,
                 release_class[d][id]
                 ));
    end else if (beats_read[d][id] != beats_due[d][id]) begin
      pool_error($sformatf(
                 "dut %0d freed buffer %0d after %0d of %0d beat reads",
                 d,
                 id,
                 beats_read[d][id],
                 beats_due[d][id]
                 ));
    end else begin
      frees[d]++;
      if (shared_buffer[d][id]) shared_frees[d]++;
      pool_state[d][id] = BUF_FREE;
      sender_clear(d, id);
    end
  endtask

  // A read report names a snoop engine packet whose two beats were read
  task automatic ise_read_report(input int d, input int id);
    if (ise_unread[d][id] == 0) begin
      pool_error($sformatf("dut %0d reported a read of buffer %0d with no snoop engine packet", d, id));
    end else if (beats_read[d][id] < 2) begin
      pool_error($sformatf("dut %0d reported buffer %0d before both beats were read", d, id));
    end else begin
      ise_unread[d][id]--;
      ise_reports++;
    end
  endtask

  task automatic pool_reset();
    for (int d = 0; d < DUTS; d++) begin
      for (int id = 0; id < POOL_IDS; id++) begin
        pool_state[d][id] = BUF_FREE;
        ise_unread[d][id] = 0;
        pool_written[d][id][0] = 1'b0;
        pool_written[d][id][1] = 1'b0;
        sender_clear(d, id);
      end
      for (int c = 0; c < LB_CLASSES; c++) pool_res[d][c] = 0;
      pool_stash[d].delete();
      for (int p = 0; p < PORTS; p++) read_queue[d][p].delete();
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_reset();
      for (int d = 0; d < DUTS; d++) begin
        alloc_ok_q[d]   <= 1'b0;
        refuse_q[d]     <= 1'b0;
        alloc_id_q[d]   <= '0;
        reserve_ok_q[d] <= '0;
        grant_q[d]      <= 1'b0;
        for (int p = 0; p < PORTS; p++) begin
          wr_ready[d][p]      <= 1'b0;
          rd_req_ready[d][p]  <= 1'b0;
          rd_rsp_valid[d][p]  <= 1'b0;
          rd_rsp_data[d][p]   <= '0;
          rd_rsp_poison[d][p] <= 1'b0;
        end
      end
    end else begin
      for (int d = 0; d < DUTS; d++) begin
        int next_id;

        // Reservations and allocations
        // Answer a reservation request in the next cycle, as the pool does
        if (grant_q[d]) pool_res[d][grant_class_q[d]]++;
        grant_q[d] <= reserve_valid[d] && lb_if_reserve_grant(d);
        grant_class_q[d] <= reserve_class[d];
        if (alloc_valid[d] && !alloc_grant[d]) dry_asks[d]++;
        if (alloc_valid[d] && alloc_grant[d]) begin
          int id;
          id = pool_stash[d].pop_front();
          if (id != int'(alloc_id_q[d]) || pool_state[d][id] != BUF_STASH)
            pool_error($sformatf("dut %0d allocated buffer %0d, not the stash head", d, id));
          pool_state[d][id] = BUF_RECEIVER;
          pool_written[d][id][0] = 1'b0;
          pool_written[d][id][1] = 1'b0;
        end
        if (free_valid[d]) packet_layer_free(d, int'(free_id[d]), free_class[d]);
        for (int p = 0; p < PORTS; p++) begin
          if (d == 0 ? ise_read_if[0].valid[p] : ise_read_if[1].valid[p])
            ise_read_report(d, int'(d == 0 ? ise_read_if[0].buffer[p] : ise_read_if[1].buffer[p]));
        end
        if (cancel_valid[d]) begin
          pool_error($sformatf("dut %0d cancelled a reservation in class %0d", d,
                               lb_if_cancel_class(d)));
          cancels[d]++;
        end

        // Refill the stash at the set rate
        if (pool_stash[d].size() < 2 && (cycle % longint'(refill_period)) == 0) begin
          int id;
          id = pool_take(d);
          if (id >= 0) begin
            pool_state[d][id] = BUF_STASH;
            pool_stash[d].push_back(id);
          end
        end
        alloc_ok_q[d] <= pool_stash[d].size() > 0;
        alloc_id_q[d] <= lb_id_t'(pool_stash[d].size() > 0 ? pool_stash[d][0] : 0);
        refuse_q[d]   <= pool_refuse[d];
        for (int c = 0; c < LB_CLASSES; c++) reserve_ok_q[d][c] <= 1'b1;

        for (int p = 0; p < PORTS; p++) begin
          // Writes from the receiver
          if (wr_valid[d][p] && wr_ready[d][p]) begin
            if (pool_state[d][wr_id[d][p]] != BUF_RECEIVER)
              pool_error($sformatf("write to unallocated buffer %0d", wr_id[d][p]));
            if (pool_written[d][wr_id[d][p]][wr_beat[d][p]]) pool_error("beat written twice");
            pool_data[d][wr_id[d][p]][wr_beat[d][p]] = wr_data[d][p];
            pool_poison[d][wr_id[d][p]][wr_beat[d][p]] = wr_poison[d][p];
            pool_written[d][wr_id[d][p]][wr_beat[d][p]] = 1'b1;
          end
          wr_ready[d][p] <= !pool_write_stall[d] && ($urandom_range(999) < pool_ready_permille);

          // Reads for the transmitter, answered in order after a random delay
          if (rd_req_valid[d][p] && rd_req_ready[d][p]) begin
            read_req_t request;
            if (pool_state[d][rd_req_id[d][p]] != BUF_SENDER)
              pool_error($sformatf("read of buffer %0d not held by a sender", rd_req_id[d][p]));
            request.id   = rd_req_id[d][p];
            request.beat = rd_req_beat[d][p];
            request.due  = cycle + longint'($urandom_range(pool_latency_max));
            read_queue[d][p].push_back(request);
          end
          rd_req_ready[d][p] <= $urandom_range(999) < pool_ready_permille;
          if (!rd_rsp_valid[d][p] || rd_rsp_ready[d][p]) begin
            if (read_queue[d][p].size() > 0 && read_queue[d][p][0].due <= cycle) begin
              read_req_t request;
              request = read_queue[d][p].pop_front();
              beats_read[d][request.id]++;
              rd_rsp_valid[d][p]  <= 1'b1;
              rd_rsp_data[d][p]   <= pool_data[d][request.id][request.beat];
              rd_rsp_poison[d][p] <= pool_poison[d][request.id][request.beat];
            end else begin
              rd_rsp_valid[d][p] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Replay triggers inside the packet layers, to check that each is counted
  function automatic bit g_dut_replay_start(input int d, input int p);
    case ({
      d[0], p[0]
    })
      2'b00:   return g_dut[0].u_fpl.status_bus.replay_start[0];
      2'b01:   return g_dut[0].u_fpl.status_bus.replay_start[1];
      2'b10:   return g_dut[1].u_fpl.status_bus.replay_start[0];
      default: return g_dut[1].u_fpl.status_bus.replay_start[1];
    endcase
  endfunction

  // Beats waiting in the staging of a receiver
  function automatic int stage_used(input int d, input int p);
    case ({
      d[0], p[0]
    })
      2'b00:
      return int'(7'(g_dut[0].u_fpl.g_port[0].u_rx.u_stage.stage_wptr_q - g_dut[0].u_fpl.g_port[0].u_rx.u_stage.stage_rptr_q));
      2'b01:
      return int'(7'(g_dut[0].u_fpl.g_port[1].u_rx.u_stage.stage_wptr_q - g_dut[0].u_fpl.g_port[1].u_rx.u_stage.stage_rptr_q));
      2'b10:
      return int'(7'(g_dut[1].u_fpl.g_port[0].u_rx.u_stage.stage_wptr_q - g_dut[1].u_fpl.g_port[0].u_rx.u_stage.stage_rptr_q));
      default:
      return int'(7'(g_dut[1].u_fpl.g_port[1].u_rx.u_stage.stage_wptr_q - g_dut[1].u_fpl.g_port[1].u_rx.u_stage.stage_rptr_q));
    endcase
  endfunction

  function automatic lb_class_e lb_if_cancel_class(input int d);
    return d == 0 ? lb_if[0].cancel_class : lb_if[1].cancel_class;
  endfunction

  function automatic bit lb_if_reserve_grant(input int d);
    return reserve_ok_q[d][reserve_class[d]];
  endfunction

  // -------------------------------------------------------------------------
  // Sources, sinks and scoreboard
  // -------------------------------------------------------------------------

  typedef struct {
    pkt_t  pkt;
    int    sender;
    int    source;
    int    port;
    int    sink;
    int    order;
    beat_t data[2];
    bit    poison[2];
    bit    keep;
  } expect_t;

  expect_t expected                  [int];
  pkt_t    source_queue              [   DUTS] [SOURCES] [    $];
  int      next_order                [   DUTS] [SOURCES] [PORTS];
  int      seen_order                [   DUTS] [SOURCES] [PORTS];
  int      source_rate               [SOURCES];
  int      sink_ready_permille = 800;
  bit      sink_stall                [   DUTS] [SOURCES];
  bit      generate_on = 1'b0;
  int      outstanding_limit = 48;
  int      uid = 1;
  int      generated = 0;
  int      delivered = 0;
  int      delivered_to              [   DUTS] [SOURCES];
  longint  last_progress = 0;
  int      sb_errors = 0;
  int      crc_logs                  [   DUTS];
  int      crc_port_logs             [   DUTS] [  PORTS];
  int      other_logs                [   DUTS];
  int      fatal_logs                [   DUTS];
  int      poison_logs               [   DUTS];
  int      poison_delivered          [   DUTS];
  int      poison_pending            [   DUTS] [   pa_t];
  int      replay_events             [   DUTS];
  int      replay_starts             [   DUTS];
  int      full_nak_replays;
  bit      first_cycle_push = 1'b0;
  bit      data_only = 1'b0;
  bit      mixed_traffic = 1'b1;
  int      class_limit               [LB_CLASSES] = '{default: 1 << 20};
  int      both_ports_data           [   DUTS];
  int      back_to_back              [   DUTS] [  PORTS];

  task automatic sb_error(input string text);
    if (sb_errors < 10) $display("scoreboard: ERROR %s", text);
    sb_errors++;
  endtask

  function automatic fab_op_e pick_opcode(input int source);
    if (data_only) begin
      case (source)
        0: return F_PUTM;
        1: return F_UC_WR;
        3: return ($urandom_range(1) == 0) ? F_DATA_S : F_DATA_M;
        4: return ($urandom_range(1) == 0) ? F_DATA_M : F_HOME_DATA;
        5: return F_UC_DATA;
        default: ;
      endcase
    end
    case (source)
      0: return fab_op_e'($urandom_range(3));
      1: return fab_op_e'(4 + $urandom_range(2));
      2: return fab_op_e'(8 + $urandom_range(2));
      3: begin
        fab_op_e choice[5] = '{F_DATA_S, F_DATA_M, F_GRANT_M, F_WB_ACK, F_ERR_RSP};
        return choice[$urandom_range(4)];
      end
      4: begin
        fab_op_e choice[4] = '{F_DATA_S, F_DATA_M, F_INV_ACK, F_HOME_DATA};
        return choice[$urandom_range(3)];
      end
      default: begin
        fab_op_e choice[3] = '{F_UC_DATA, F_UC_ACK, F_ERR_RSP};
        return choice[$urandom_range(2)];
      end
    endcase
  endfunction

  // Expect one packet and queue it at its source
  task automatic queue_packet(input int d, input int s, input pkt_t pkt, input beat_t data[2],
                              input bit poison[2]);
    expect_t item;
    item.pkt    = pkt;
    item.sender = d;
    item.source = s;
    item.port   = route_model(route[d][pkt.hdr.dst], pkt.hdr.addr);
    item.sink   = sink_model(pkt.hdr.opcode, pkt.hdr.to_home);
    item.order  = next_order[d][s][item.port]++;
    item.data   = data;
    item.poison = poison;
    item.keep   = pkt.has_data && !released[d][pkt.buffer];
    expected[uid] = item;
    source_queue[d][s].push_back(pkt);
    uid = (uid + 1) % (1 << 24);
    if (uid == 0) uid = 1;
    generated++;
    if (pkt.has_data) begin
      send_count[d][pkt.buffer]++;

      // An uncached packet reads beat 0 alone
      beats_due[d][pkt.buffer] += (pkt.hdr.opcode inside {F_UC_WR, F_UC_DATA}) ? 1 : 2;
      if (s == 4) ise_unread[d][pkt.buffer]++;

      // The receiver must log the line by its address
      if (poison[0] || poison[1]) begin
        if (poison_pending[1-d].exists(pkt.hdr.addr)) poison_pending[1-d][pkt.hdr.addr]++;
        else poison_pending[1-d][pkt.hdr.addr] = 1;
      end

      // The consumer reserved a buffer for every response before asking
      if (vnet_model(s) == 2) pool_res[1-d][class_model(pkt.hdr.opcode, pkt.hdr.to_home)]++;
    end
  endtask

  // Give the packet a uid of its own
  function automatic pkt_t with_uid(input pkt_t pkt);
    pkt_t result;
    result = pkt;
    result.hdr.req_txn = txn_t'(uid);
    result.hdr.home_txn = txn_t'(uid >> 8);
    result.hdr.info = 8'(uid >> 16);
    return result;
  endfunction

  // Build one packet, its expected delivery and its data
  task automatic make_packet(input int d, input int s);
    expect_t item;
    pkt_t    pkt;
    int      buffer;
    pkt = '0;
    pkt.hdr.opcode = pick_opcode(s);
    pkt.hdr.dst = node_t'($urandom_range(MAX_NODES - 1));
    pkt.hdr.src = node_t'(d);
    pkt.hdr.req_node = node_t'($urandom_range(MAX_NODES - 1));
    pkt.hdr.req_txn = txn_t'(uid);
    pkt.hdr.home_txn = txn_t'(uid >> 8);
    pkt.hdr.info = 8'(uid >> 16);
    pkt.hdr.addr = pa_t'({$urandom, $urandom});
    pkt.hdr.ack_cnt = ack_cnt_t'($urandom);
    pkt.hdr.stale = 1'($urandom);
    pkt.hdr.to_home  = (s == 4) && (pkt.hdr.opcode inside {F_INV_ACK, F_HOME_DATA}) &&
                       ((pkt.hdr.opcode == F_HOME_DATA) || 1'($urandom));
    pkt.has_data = carries_data(pkt.hdr.opcode);
    if (pkt.has_data && vnet_model(s) == 2 &&
        pool_res[1-d][class_model(pkt.hdr.opcode, pkt.hdr.to_home)] >=
        class_limit[class_model(pkt.hdr.opcode, pkt.hdr.to_home)])
      return;
    item.data[0] = '0;
    item.data[1] = '0;
    item.poison[0] = 1'b0;
    item.poison[1] = 1'b0;
    if (pkt.has_data) begin
      buffer = pool_take(d);
      if (buffer < 0) return;
      pool_state[d][buffer] = BUF_SENDER;
      sender_clear(d, buffer);
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < BEAT_W / 32; w++) item.data[b][w*32+:32] = $urandom;
        item.poison[b] = ($urandom_range(9) == 0);
        pool_data[d][buffer][b] = item.data[b];
        pool_poison[d][buffer][b] = item.poison[b];
      end

      // Uncached data is beat 0 alone, and its tail arrives empty whatever
      // beat 1 of the buffer holds
      if (pkt.hdr.opcode inside {F_UC_WR, F_UC_DATA}) begin
        item.data[1] = '0;
        item.poison[1] = 1'b0;
      end
      pkt.buffer = lb_id_t'(buffer);
      pkt.buffer_class = lb_class_e'($urandom_range(LB_CLASSES - 1));
      pkt.release_buffer = 1'($urandom);
      released[d][buffer] = pkt.release_buffer;
      release_class[d][buffer] = pkt.buffer_class;

      // Send snoop data to the requester and the line to the home from one
      // buffer, releasing it with the second packet only
      if (s == 4 && pkt.hdr.opcode inside {F_DATA_S, F_DATA_M} && $urandom_range(2) == 0) begin
        pkt_t home;
        pkt.release_buffer = 1'b0;
        pkt.buffer_class = LB_CLS_ISE;
        released[d][buffer] = 1'b1;
        queue_packet(d, s, pkt, item.data, item.poison);
        home = with_uid(pkt);
        home.hdr.opcode = F_HOME_DATA;
        home.hdr.to_home = 1'b1;
        home.hdr.dst = node_t'($urandom_range(MAX_NODES - 1));
        home.release_buffer = 1'b1;
        released[d][buffer] = 1'b1;
        release_class[d][buffer] = LB_CLS_ISE;
        shared_buffer[d][buffer] = 1'b1;
        if (route_model(
                route[d][home.hdr.dst], home.hdr.addr
            ) != route_model(
                route[d][pkt.hdr.dst], pkt.hdr.addr
            ))
          cross_port_shares++;
        queue_packet(d, s, home, item.data, item.poison);
        return;
      end
    end
    queue_packet(d, s, pkt, item.data, item.poison);
  endtask

  // Check one delivered packet against its expectation
  task automatic deliver(input int d, input int o, input pkt_t pkt);
    int      key;
    expect_t item;
    key = int'({pkt.hdr.info, pkt.hdr.home_txn, pkt.hdr.req_txn});
    if (!expected.exists(key)) begin
      sb_error($sformatf("dut %0d sink %0d got unknown or duplicate packet %0d", d, o, key));
      return;
    end
    item = expected[key];
    expected.delete(key);
    if (item.sender != 1 - d) sb_error($sformatf("packet %0d delivered to its own sender", key));
    if (item.sink != o)
      sb_error($sformatf(
               "packet %0d op %0d at sink %0d, expected %0d", key, item.pkt.hdr.opcode, o, item.sink
               ));
    if (pkt.hdr != item.pkt.hdr) sb_error($sformatf("packet %0d header changed", key));
    if (pkt.has_data != item.pkt.has_data) sb_error($sformatf("packet %0d data flag changed", key));
    if ((item.order < seen_order[item.sender][item.source][item.port]) ||
        (item.order != seen_order[item.sender][item.source][item.port]))
      sb_error($sformatf(
               "packet %0d from source %0d out of order: %0d, expected %0d",
               key,
               item.source,
               item.order,
               seen_order[item.sender][item.source][item.port]
               ));
    seen_order[item.sender][item.source][item.port] = item.order + 1;
    if (pkt.has_data) begin
      int id;
      id = int'(pkt.buffer);
      if (pool_state[d][id] != BUF_RECEIVER)
        sb_error($sformatf("packet %0d buffer %0d not allocated", key, id));
      if (pool_res[d][class_model(pkt.hdr.opcode, pkt.hdr.to_home)] == 0)
        sb_error($sformatf(
                 "packet %0d sunk in class %0d with no reservation",
                 key,
                 class_model(pkt.hdr.opcode, pkt.hdr.to_home)
                 ));
      else pool_res[d][class_model(pkt.hdr.opcode, pkt.hdr.to_home)]--;
      for (int b = 0; b < 2; b++) begin
        if (!pool_written[d][id][b])
          sb_error($sformatf("packet %0d beat %0d not written before delivery", key, b));
        if (pool_data[d][id][b] != item.data[b])
          sb_error($sformatf("packet %0d beat %0d data differs", key, b));
        if (pool_poison[d][id][b] != item.poison[b])
          sb_error($sformatf("packet %0d beat %0d poison differs", key, b));
      end
      if (item.poison[0] || item.poison[1]) poison_delivered[d]++;
      pool_state[d][id] = BUF_FREE;

      // The sender frees a buffer it kept once the packet is through
      if (item.keep) begin
        pool_state[1-d][item.pkt.buffer] = BUF_FREE;
        sender_clear(1 - d, int'(item.pkt.buffer));
      end
    end
    delivered++;
    delivered_to[d][o]++;
    last_progress = cycle;
  endtask

  // Count replays that a nak starts on node 0 port 0 while its replay buffer is full
  always @(posedge clk) begin
    if (rst_n && g_dut[0].u_fpl.g_port[0].u_tx.ack_ok && g_dut[0].u_fpl.g_port[0].u_tx.far_nak &&
        (int'(g_dut[0].u_fpl.g_port[0].u_tx.unacked) + int'(g_dut[0].u_fpl.g_port[0].u_tx.pending_q) ==
         g_dut[0].u_fpl.REPLAY_DEPTH)) begin
      full_nak_replays++;
    end
  end

  task automatic scoreboard_reset();
    expected.delete();
    for (int d = 0; d < DUTS; d++) begin
      poison_logs[d] = 0;
      poison_delivered[d] = 0;
      poison_pending[d].delete();
    end
    for (int d = 0; d < DUTS; d++) begin
      for (int s = 0; s < SOURCES; s++) begin
        source_queue[d][s].delete();
        for (int p = 0; p < PORTS; p++) begin
          next_order[d][s][p] = 0;
          seen_order[d][s][p] = 0;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int d = 0; d < DUTS; d++) begin
        for (int s = 0; s < SOURCES; s++) begin
          src_valid[d][s]  <= 1'b0;
          src_pkt[d][s]    <= '0;
          sink_ready[d][s] <= 1'b0;
        end
      end
    end else begin
      for (int d = 0; d < DUTS; d++) begin
        for (int s = 0; s < SOURCES; s++) begin
          // Take delivered packets and offered ones
          if (sink_valid[d][s] && sink_ready[d][s]) deliver(d, s, sink_pkt[d][s]);
          if (src_valid[d][s] && src_ready[d][s]) void'(source_queue[d][s].pop_front());

          if ((generate_on || first_cycle_push) && ($urandom_range(
                  999
              ) < source_rate[s]) && (expected.size() < 2 * outstanding_limit) &&
                  (source_queue[d][s].size() < 4) && (pool_free_count(
                  d
              ) > 64) && (pool_free_count(
                  1 - d
              ) > 64)) begin
            make_packet(d, s);
          end
          src_valid[d][s] <= source_queue[d][s].size() > 0;
          src_pkt[d][s] <= (source_queue[d][s].size() > 0) ? source_queue[d][s][0] : '0;
          sink_ready[d][s] <= !sink_stall[d][s] && ($urandom_range(999) < sink_ready_permille);
        end

        // Count logged errors and replays
        if (err_valid[d]) begin
          if (err_class[d] == ERR_LINK_CRC) begin
            crc_logs[d]++;
            if (err_detail[d] > 1) sb_error($sformatf("dut %0d CRC detail %h", d, err_detail[d]));
            else crc_port_logs[d][err_detail[d][0]]++;
          end else if (err_class[d] == ERR_POISON) begin
            poison_logs[d]++;
            if (err_detail[d] != 1)
              sb_error($sformatf("dut %0d poison detail %h", d, err_detail[d]));
            if (!poison_pending[d].exists(err_addr[d]))
              sb_error($sformatf(
                       "dut %0d poison logged for address %h never sent poisoned", d, err_addr[d]));
            else if (--poison_pending[d][err_addr[d]] == 0) poison_pending[d].delete(err_addr[d]);
          end else begin
            other_logs[d]++;
            if (err_class[d] == ERR_LINK_FATAL) fatal_logs[d]++;
          end
        end
        if (event_pulse[d][int'(EV_REPLAY)]) replay_events[d]++;
        for (int p = 0; p < PORTS; p++) begin
          if (g_dut_replay_start(d, p)) replay_starts[d]++;
        end
      end
    end
  end

  // Count data arriving on both ports at once and heads right after tails
  fab_flit_t last_rx[DUTS][PORTS];
  logic      last_rx_valid[DUTS][PORTS];

  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (rst_n && running) begin
        if (rx_valid[d][0] && rx_valid[d][1] && rx_flit[d][0].sb.ftype inside {FT_DHEAD, FT_DTAIL} &&
            rx_flit[d][1].sb.ftype inside {FT_DHEAD, FT_DTAIL})
          both_ports_data[d]++;
        for (int p = 0; p < PORTS; p++) begin
          if (rx_valid[d][p] && rx_flit[d][p].sb.ftype == FT_DHEAD && last_rx_valid[d][p] &&
              last_rx[d][p].sb.ftype == FT_DTAIL)
            back_to_back[d][p]++;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        last_rx_valid[d][p] = rx_valid[d][p];
        last_rx[d][p] = rx_flit[d][p];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Test sequences
  // -------------------------------------------------------------------------

  function automatic int total_errors();
    int sum;
    sum = pool_errors + sb_errors;
    foreach (mon_errors[i]) sum += mon_errors[i];
    return sum;
  endfunction

  task automatic check_errors(input string where);
    if (total_errors() != 0) fail($sformatf("%0d check errors by %s", total_errors(), where));
  endtask

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      check_errors($sformatf("cycle %0d", cycle));
      if (expected.size() > 0 && cycle - last_progress > longint'(STALL_LIMIT))
        fail($sformatf(
             "watchdog: no delivery for %0d cycles, %0d outstanding", STALL_LIMIT, expected.size()
             ));
    end
  endtask

  // Stop new packets and wait until every packet is delivered
  task automatic drain(input string label);
    generate_on   = 1'b0;
    last_progress = cycle;
    while (expected.size() > 0) run_cycles(1);
    run_cycles(200);
    for (int d = 0; d < DUTS; d++) begin
      for (int id = 0; id < POOL_IDS; id++) begin
        if (pool_state[d][id] == BUF_SENDER && released[d][id])
          sb_error($sformatf("dut %0d never freed released buffer %0d", d, id));
        if (ise_unread[d][id] != 0)
          sb_error($sformatf("dut %0d never reported the read of buffer %0d", d, id));
      end
    end
    $display("%s: %s drained, %0d generated, %0d delivered", name, label, generated, delivered);
  endtask

  task automatic set_links(input int latency, input int corrupt, input int drop);
    for (int l = 0; l < LINKS; l++) begin
      link_latency[l] = latency;
      link_corrupt[l] = corrupt;
      link_drop[l]    = drop;
    end
  endtask

  task automatic randomize_routes();
    for (int d = 0; d < DUTS; d++) begin
      for (int n = 0; n < MAX_NODES; n++) begin
        route[d][n] = route_e'($urandom_range(2));
      end
    end
  endtask

  task automatic start(input int hold_cycles);
    rst_n   <= 1'b0;
    running <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    run_cycles(hold_cycles);
    running <= 1'b1;
    last_progress = cycle;
  endtask

  // Corrupt one flit of a kind on a link and wait until it happens
  task automatic corrupt_once(input int link, input int kind, input bit nak);
    int waited;
    arm_type[link] = kind;
    arm_nak[link] = nak;
    arm_valid[link] = 1'b1;
    waited = 0;
    while (!arm_hit[link] && waited < 5000) begin
      run_cycles(1);
      waited++;
    end
    arm_valid[link] = 1'b0;
    if (waited >= 5000) fail($sformatf("armed corruption on link %0d never matched", link));
  endtask

  task automatic test_link();
    int fwd_rsp_before;
    int req_before;
    int zero_before;

    set_links(3, 0, 0);
    randomize_routes();
    start(20);
    generate_on = 1'b1;
    run_cycles(6000);
    $display("%s: random traffic, %0d delivered", name, delivered);

    // Hold every request at node 1 and keep the other networks flowing
    sink_stall[1][SINK_HT_REQ]  = 1'b1;
    sink_stall[1][SINK_UCM_REQ] = 1'b1;
    run_cycles(1000);
    fwd_rsp_before = delivered_to[1][SINK_ISE_FWD] + delivered_to[1][SINK_HT_RSP] +
                     delivered_to[1][SINK_UCM_RSP] + delivered_to[1][SINK_RRT_RSP];
    req_before = delivered_to[1][SINK_HT_REQ] + delivered_to[1][SINK_UCM_REQ];
    zero_before = mon_req_zero[0] + mon_req_zero[1];
    outstanding_limit = 96;
    run_cycles(3000);
    if (delivered_to[1][SINK_HT_REQ] + delivered_to[1][SINK_UCM_REQ] != req_before)
      fail("requests delivered while their consumers were stalled");
    if (delivered_to[1][SINK_ISE_FWD] + delivered_to[1][SINK_HT_RSP] + delivered_to[1][SINK_UCM_RSP] +
        delivered_to[1][SINK_RRT_RSP] - fwd_rsp_before < 200)
      fail("forwards and responses stopped behind stalled requests");
    if (mon_req_zero[0] + mon_req_zero[1] == zero_before && mon_req_zero[0] + mon_req_zero[1] == 0)
      fail("request credits never ran out during the stall");
    $display(
        "%s: requests stalled, %0d forwards and responses still delivered", name,
        delivered_to[1][SINK_ISE_FWD] + delivered_to[1][SINK_HT_RSP] + delivered_to[1][SINK_UCM_RSP] + delivered_to[1][SINK_RRT_RSP] - fwd_rsp_before);
    sink_stall[1][SINK_HT_REQ] = 1'b0;
    sink_stall[1][SINK_UCM_REQ] = 1'b0;
    outstanding_limit = 48;
    run_cycles(2000);
    drain("link");
    for (int d = 0; d < DUTS; d++) begin
      if (crc_logs[d] != 0 || other_logs[d] != 0)
        fail($sformatf("dut %0d logged errors on a clean link", d));
    end
    check_no_replay();
  endtask

  // A clean link never replays, whatever the pool and the consumers do
  task automatic check_no_replay();
    int replayed;
    int naks;
    replayed = 0;
    naks = 0;
    for (int l = 0; l < LINKS; l++) begin
      replayed += mon_replayed[l];
      naks += mon_naks[l];
    end
    if (replayed != 0 || naks != 0 || replay_events[0] != 0 || replay_events[1] != 0)
      fail($sformatf(
           "clean link replayed %0d flits after %0d naks, %0d/%0d replays counted",
           replayed,
           naks,
           replay_events[0],
           replay_events[1]
           ));
    $display("%s: no replay on the clean link", name);
  endtask

  // Stop the pool write ports of one side for long stretches under heavy traffic
  task automatic test_pool_stall();
    int peak[DUTS][PORTS];
    set_links(3, 0, 0);
    randomize_routes();
    source_rate = '{300, 200, 100, 400, 400, 300};
    sink_ready_permille = 950;
    outstanding_limit = 96;
    start(20);
    generate_on = 1'b1;
    run_cycles(1000);
    for (int d = 0; d < DUTS; d++) for (int p = 0; p < PORTS; p++) peak[d][p] = 0;
    for (int round = 0; round < 8; round++) begin
      int side;
      side = round % DUTS;
      pool_write_stall[side] = 1'b1;
      repeat (150 + 50 * (round % 3)) begin
        run_cycles(1);
        for (int d = 0; d < DUTS; d++)
        for (int p = 0; p < PORTS; p++)
        if (stage_used(d, p) > peak[d][p]) peak[d][p] = stage_used(d, p);
      end
      pool_write_stall[side] = 1'b0;
      run_cycles(300);
    end
    drain("pool_stall");
    $display("%s: staging peaks %0d %0d %0d %0d beats", name, peak[0][0], peak[0][1], peak[1][0],
             peak[1][1]);
    for (int d = 0; d < DUTS; d++) begin
      if (peak[d][0] < 16 && peak[d][1] < 16)
        fail($sformatf("dut %0d never held 16 beats in its staging", d));
      if (crc_logs[d] != 0 || other_logs[d] != 0)
        fail($sformatf("dut %0d logged errors on a clean link", d));
    end
    check_no_replay();
  endtask

  // Corrupt flits on both ports of one direction in the same cycles: port 0
  // loses one flit a round and port 1 two in a row. Every bad CRC is logged
  // and both replays, which start in one cycle, are counted.
  task automatic test_error_count();
    int rounds;
    int both;
    rounds = 12;
    both = 0;
    replay_timeout = '0;
    set_links(3, 0, 0);
    randomize_routes();
    start(20);
    generate_on = 1'b1;
    run_cycles(1500);
    for (int round = 0; round < rounds; round++) begin
      @(negedge clk);
      corrupt_now[0] = 1'b1;
      corrupt_now[1] = 1'b1;
      @(negedge clk);
      corrupt_now[0] = 1'b0;
      @(negedge clk);
      corrupt_now[1] = 1'b0;
      repeat (200) begin
        run_cycles(1);
        if (g_dut_replay_start(0, 0) && g_dut_replay_start(0, 1)) both++;
      end
    end
    drain("error_count");
    $display("%s: dut 1 CRC logs %0d on port 0, %0d on port 1; dut 0 replays %0d, %0d in step",
             name, crc_port_logs[1][0], crc_port_logs[1][1], replay_events[0], both);
    if (corrupted[0] != rounds || corrupted[1] != 2 * rounds)
      fail($sformatf("link model corrupted %0d and %0d flits", corrupted[0], corrupted[1]));
    if (crc_port_logs[1][0] != rounds || crc_port_logs[1][1] != 2 * rounds)
      fail($sformatf(
           "%0d and %0d CRC errors logged, %0d and %0d expected",
           crc_port_logs[1][0],
           crc_port_logs[1][1],
           rounds,
           2 * rounds
           ));
    if (crc_logs[0] != 0 || other_logs[0] != 0 || other_logs[1] != 0)
      fail("errors logged where no flit was corrupted");
    if (replay_events[0] != 2 * rounds || replay_events[1] != 0)
      fail($sformatf(
           "%0d/%0d replays counted, %0d/0 expected", replay_events[0], replay_events[1], 2 * rounds
           ));
    if (both == 0) fail("the two ports never replayed in the same cycle");
  endtask

  // Send data packets back to back on both ports while the stash refills
  // slowly and is refused for stretches, with reservations held to the class
  // minimums of the smallest pool. Every packet is sunk, none is dropped.
  task automatic test_alloc_refill();
    int limit[LB_CLASSES];
    limit[LB_CLS_RRT] = POOL_ENTRIES / 8 + LB_SLA_STOCK;
    limit[LB_CLS_HT]  = POOL_ENTRIES / 8 + LB_FPL_STOCK;
    limit[LB_CLS_ISE] = POOL_ENTRIES / 8 - (SL_RX_REQ_CREDITS - LB_SLA_STOCK);
    limit[LB_CLS_UC] = SL_RX_REQ_CREDITS;
    limit[LB_CLS_UC_RD] = UCM_SOURCE_READS + 1;
    limit[LB_CLS_UC_TGT] = LB_FPL_STOCK;
    class_limit       = limit;
    set_links(3, 0, 0);
    randomize_routes();
    data_only = 1'b1;
    source_rate = '{600, 600, 0, 1000, 1000, 1000};
    sink_ready_permille = 1000;
    outstanding_limit = 96;
    refill_period = 3;
    start(20);
    generate_on = 1'b1;
    run_cycles(1000);
    for (int round = 0; round < 12; round++) begin
      pool_refuse[1] = 1'b1;
      run_cycles(6 + round);
      pool_refuse[1] = 1'b0;
      run_cycles(300);
    end
    drain("alloc_refill");
    $display("%s: stash dry on %0d/%0d asks, data on both ports in %0d cycles, back to back %0d %0d",
             name, dry_asks[0], dry_asks[1], both_ports_data[1], back_to_back[1][0],
             back_to_back[1][1]);
    if (dry_asks[1] == 0) fail("the stash never ran dry while the packet layer asked");
    if (both_ports_data[1] < 100) fail("data rarely arrived on both ports at once");
    if (back_to_back[1][0] == 0 || back_to_back[1][1] == 0)
      fail("no data packets arrived back to back on each port");
    for (int d = 0; d < DUTS; d++) begin
      if (crc_logs[d] != 0 || other_logs[d] != 0)
        fail($sformatf("dut %0d logged errors on a clean link", d));
      if (cancels[d] != 0) fail($sformatf("dut %0d cancelled %0d reservations", d, cancels[d]));
    end
  endtask

  // Sequenced flits at the output of node 0 port 0, and the replay starts,
  // ack steps and link failure inside its transmitter
  bit     watch_on = 1'b0;
  longint watch_sends[$];
  longint watch_starts[$];
  longint last_advance;
  longint failed_at;

  always @(posedge clk) begin
    if (rst_n && watch_on) begin
      if (tx_valid[0][0] && tx_flit[0][0].sb.ftype != FT_IDLE) watch_sends.push_back(cycle);
      if (g_dut_replay_start(0, 0)) watch_starts.push_back(cycle);
      if (g_dut[0].u_fpl.g_port[0].u_tx.ack_advance) last_advance = cycle;
      if (cfg[0].link_failed[0] && failed_at < 0) failed_at = cycle;
    end
  end

  // Print a list of cycles
  function automatic string cycle_list(input longint cycles[$]);
    string text;
    text = "";
    foreach (cycles[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", cycles[i])};
    return text;
  endfunction

  // Bring the link up with node 0 sending on port 0 and node 1 on port 1
  // only, then stop every flit from node 1 to node 0 on port 0, so that the
  // ack of node 0 port 0 stands still
  task automatic stall_ack_setup();
    mixed_traffic = 1'b0;
    set_links(3, 0, 0);
    for (int n = 0; n < MAX_NODES; n++) begin
      route[0][n] = ROUTE_PORT0;
      route[1][n] = ROUTE_PORT1;
    end
    source_rate = '{0, 0, 0, 0, 0, 0};
    start(20);
    run_cycles(200);
    link_drop[2] = 1000;
    run_cycles(20);
    watch_sends.delete();
    watch_starts.delete();
    last_advance = -1;
    failed_at = -1;
    watch_on = 1'b1;
  endtask

  // Send one forward from node 0 and wait until it has left port 0
  task automatic send_one_stored();
    int waited;
    make_packet(0, 2);
    waited = 0;
    while (watch_sends.size() == 0 && waited < 200) begin
      run_cycles(1);
      waited++;
    end
    if (watch_sends.size() == 0) fail("the forward never left port 0");
  endtask

  // Let the ack through again and deliver what is left
  task automatic stall_ack_end(input string label);
    link_drop[2] = 0;
    run_cycles(100);
    watch_on = 1'b0;
    drain(label);
  endtask

  // The replay timer starts a replay every TIMEOUT cycles while the ack is
  // stalled, the first one TIMEOUT cycles after the flit was stored or after
  // the ack last advanced. A replay leaves the port two cycles later than a
  // new flit would, for the replay buffer read.
  task automatic test_replay_period();
    localparam int Timeout[3] = '{80, 203, 214};
    foreach (Timeout[t]) begin
      replay_timeout = LINK_TIMEOUT_W'(Timeout[t]);
      replay_limit = '0;
      stall_ack_setup();
      send_one_stored();
      run_cycles(6 * Timeout[t] + 20);
      $display("%s: TIMEOUT %0d, the stored flit sent at %s", name, Timeout[t],
               cycle_list(watch_sends));
      if (watch_sends.size() < 6) fail($sformatf("only %0d sends of the stored flit", watch_sends.size()));
      if (watch_sends[1] - watch_sends[0] != longint'(Timeout[t] + 2))
        fail($sformatf(
             "first replay %0d cycles after the first send, expected %0d",
             watch_sends[1] - watch_sends[0],
             Timeout[t] + 2
             ));
      for (int i = 2; i < watch_sends.size(); i++) begin
        if (watch_sends[i] - watch_sends[i-1] != longint'(Timeout[t]))
          fail($sformatf(
               "replays %0d cycles apart, expected %0d", watch_sends[i] - watch_sends[i-1], Timeout[t]
               ));
      end
      if (watch_starts.size() != watch_sends.size() - 1)
        fail($sformatf("%0d replay starts for %0d replays", watch_starts.size(), watch_sends.size() - 1));
      stall_ack_end("replay_period");
    end

    // Stop the ack while a stream of forwards keeps flits stored
    replay_timeout = LINK_TIMEOUT_W'(80);
    stall_ack_setup();
    link_drop[2] = 0;
    run_cycles(50);
    source_rate = '{0, 0, 700, 0, 0, 0};
    generate_on = 1'b1;
    run_cycles(300);
    watch_starts.delete();
    link_drop[2] = 1000;
    generate_on = 1'b0;
    run_cycles(200);
    $display("%s: ack last advanced at %0d, replays started at %s", name, last_advance,
             cycle_list(watch_starts));
    if (watch_starts.size() < 2) fail("no replays after the ack stopped");
    if (g_dut[0].u_fpl.g_port[0].u_tx.unacked == '0) fail("nothing stored after the ack stopped");
    if (watch_starts[0] - last_advance != 80)
      fail($sformatf("first replay %0d cycles after the ack last advanced, expected 80",
                     watch_starts[0] - last_advance));
    if (watch_starts[1] - watch_starts[0] != 80)
      fail($sformatf("second replay %0d cycles after the first, expected 80",
                     watch_starts[1] - watch_starts[0]));
    stall_ack_end("replay_period");
  endtask

  // A TIMEOUT lowered under a stall below the time already waited replays at
  // once, and then every new TIMEOUT cycles
  task automatic test_timeout_lowered();
    longint written;
    replay_timeout = LINK_TIMEOUT_W'(2000);
    replay_limit = '0;
    stall_ack_setup();
    send_one_stored();
    run_cycles(123);
    @(negedge clk);
    replay_timeout = LINK_TIMEOUT_W'(44);
    written = cycle;
    run_cycles(200);
    $display("%s: TIMEOUT lowered to 44 at %0d, replays started at %s", name, written,
             cycle_list(watch_starts));
    if (watch_starts.size() < 3) fail("too few replays after TIMEOUT was lowered");
    if (watch_starts[0] != written)
      fail($sformatf("first replay %0d cycles after TIMEOUT was lowered", watch_starts[0] - written));
    if (watch_starts[1] - watch_starts[0] != 44 || watch_starts[2] - watch_starts[1] != 44)
      fail("replays not 44 cycles apart after TIMEOUT was lowered");
    stall_ack_end("timeout_lowered");
  endtask

  // A nak that reaches node 0 while it stores no flit starts no replay and
  // counts nothing, so with LIMIT 2 the link fails at the second timer
  // replay of a later stall, not the first
  task automatic test_nak_empty();
    replay_timeout = LINK_TIMEOUT_W'(100);
    replay_limit = LINK_LIMIT_W'(2);
    mixed_traffic = 1'b0;
    set_links(3, 0, 0);
    for (int n = 0; n < MAX_NODES; n++) begin
      route[0][n] = ROUTE_PORT0;
      route[1][n] = ROUTE_PORT1;
    end
    source_rate = '{0, 0, 0, 0, 0, 0};
    start(20);
    run_cycles(200);
    failed_at = -1;
    watch_starts.delete();
    watch_on = 1'b1;
    corrupt_once(0, int'(FT_IDLE), 1'b0);
    run_cycles(50);
    $display("%s: idle flit corrupted, %0d CRC logs at node 1, %0d naks back", name, crc_logs[1],
             mon_naks[2]);
    if (crc_logs[1] != 1 || mon_naks[2] != 1) fail("node 1 did not nak the corrupted idle flit once");
    if (watch_starts.size() != 0 || replay_events[0] != 0)
      fail("a nak with no flit stored started a replay");
    if (cfg[0].link_failed[0] || fatal_logs[0] != 0) fail("a nak with no flit stored failed the link");

    // Stall the ack with one flit stored
    link_drop[2] = 1000;
    run_cycles(20);
    watch_sends.delete();
    send_one_stored();
    while (watch_starts.size() < 1) run_cycles(1);
    run_cycles(5);
    if (cfg[0].link_failed[0] || fatal_logs[0] != 0) fail("LIMIT 2 failed the link at the first replay");
    while (watch_starts.size() < 2) run_cycles(1);
    run_cycles(5);
    if (!cfg[0].link_failed[0] || fatal_logs[0] != 1)
      fail($sformatf("LIMIT 2 at the second replay: failed %0b, %0d LINK_FATAL logs",
                     cfg[0].link_failed[0], fatal_logs[0]));
    stall_ack_end("nak_empty");
  endtask

  // A LIMIT lowered under a stall to or below the replays already counted
  // fails the link at the next replay, with one LINK_FATAL log
  task automatic test_limit_lowered();
    localparam int Limit[4] = '{1, 2, 3, 5};
    foreach (Limit[l]) begin
      int counted;
      replay_timeout = LINK_TIMEOUT_W'(40);
      replay_limit = '0;
      stall_ack_setup();
      send_one_stored();
      while (watch_starts.size() < 9 + l) run_cycles(1);
      run_cycles(10);
      @(negedge clk);
      replay_limit = LINK_LIMIT_W'(Limit[l]);
      counted = watch_starts.size();
      run_cycles(300);
      $display("%s: LIMIT %0d written after %0d replays, failed at %0d, replays started at %s",
               name, Limit[l], counted, failed_at, cycle_list(watch_starts));
      if (failed_at < 0) fail($sformatf("LIMIT lowered to %0d never failed the link", Limit[l]));
      else if (watch_starts.size() <= counted || failed_at != watch_starts[counted] + 1)
        fail($sformatf("LIMIT %0d failed the link at %0d, not at the next replay", Limit[l], failed_at));
      if (fatal_logs[0] != 1) fail($sformatf("%0d LINK_FATAL logs, expected 1", fatal_logs[0]));
      stall_ack_end("limit_lowered");
      fatal_logs[0] = 0;
    end
  endtask

  task automatic test_replay();
    set_links(4, 8, 4);
    randomize_routes();
    start(20);
    generate_on = 1'b1;
    run_cycles(4000);

    // Corrupt data heads, tails and the flits that carry naks
    for (int round = 0; round < 6; round++) begin
      corrupt_once(round % LINKS, int'(FT_DHEAD), 1'b0);
      corrupt_once((round + 1) % LINKS, int'(FT_DTAIL), 1'b0);
      corrupt_once((round + 2) % LINKS, 0, 1'b1);
      corrupt_once((round + 3) % LINKS, int'(FT_IDLE), 1'b0);
      run_cycles(300);
    end
    run_cycles(4000);
    set_links(4, 0, 0);
    drain("replay");
    for (int d = 0; d < DUTS; d++) begin
      if (crc_logs[d] == 0) fail($sformatf("dut %0d logged no CRC error", d));
      if (other_logs[d] != 0) fail($sformatf("dut %0d logged an error other than CRC", d));
      if (replay_events[d] == 0) fail($sformatf("dut %0d counted no replay", d));
    end
    $display("%s: CRC logs %0d/%0d, replays %0d/%0d", name, crc_logs[0], crc_logs[1],
             replay_events[0], replay_events[1]);
  endtask

  task automatic test_replay_full();
    int waited;
    set_links(40, 0, 0);
    randomize_routes();
    for (int n = 0; n < MAX_NODES; n++) route[0][n] = ROUTE_PORT0;
    source_rate = '{0, 0, 300, 300, 600, 0};
    sink_ready_permille = 1000;
    pool_ready_permille = 1000;
    outstanding_limit = 100;
    start(20);
    generate_on = 1'b1;

    // Wait for a full replay buffer on port 0 of node 0
    waited = 0;
    while (g_dut[0].u_fpl.g_port[0].u_tx.unacked < 8'(g_dut[0].u_fpl.REPLAY_DEPTH) && waited < 20000) begin
      run_cycles(1);
      waited++;
    end
    if (waited >= 20000) fail("replay buffer never filled");
    $display("%s: replay buffer full at cycle %0d", name, cycle);
    corrupt_once(0, int'(FT_DHEAD), 1'b0);
    corrupt_once(2, 0, 1'b1);
    run_cycles(3000);
    drain("replay_full");
    if (replay_events[0] == 0) fail("no replay after the lost nak");
  endtask

  // Corrupt a DHEAD flit while the replay buffer is full and let the nak
  // through, so that the nak starts the replay of a full buffer
  task automatic test_replay_full_nak();
    int waited;
    set_links(40, 0, 0);
    randomize_routes();
    for (int n = 0; n < MAX_NODES; n++) route[0][n] = ROUTE_PORT0;
    source_rate = '{0, 0, 300, 300, 600, 0};
    sink_ready_permille = 1000;
    pool_ready_permille = 1000;
    outstanding_limit = 100;
    start(20);
    generate_on = 1'b1;

    // Wait for a full replay buffer on port 0 of node 0
    waited = 0;
    while (g_dut[0].u_fpl.g_port[0].u_tx.unacked < 8'(g_dut[0].u_fpl.REPLAY_DEPTH) && waited < 20000) begin
      run_cycles(1);
      waited++;
    end
    if (waited >= 20000) fail("replay buffer never filled");
    $display("%s: replay buffer full at cycle %0d", name, cycle);

    // Corrupt one data head and keep the nak
    corrupt_once(0, int'(FT_DHEAD), 1'b0);
    $display("%s: data head corrupted at cycle %0d", name, cycle);
    run_cycles(3000);
    drain("replay_full_nak");
    $display("%s: %0d replays started by a nak with the replay buffer full", name, full_nak_replays);
    if (full_nak_replays == 0) fail("no nak reached the sender while its replay buffer was full");
    if (replay_events[0] == 0) fail("no replay counted");
  endtask

  task automatic test_reset();
    set_links(3, 0, 0);
    randomize_routes();
    start(20);
    generate_on = 1'b1;
    run_cycles(3000);

    // Reset everything in mid-traffic
    $display("%s: reset with %0d packets outstanding", name, expected.size());
    rst_n <= 1'b0;
    generate_on = 1'b0;
    run_cycles(1);
    scoreboard_reset();
    run_cycles(4);
    scoreboard_reset();

    // Offer a packet on every source in the first cycle after reset
    first_cycle_push = 1'b1;
    for (int s = 0; s < SOURCES; s++) source_rate[s] = 1000;
    rst_n   <= 1'b1;
    running <= 1'b1;
    run_cycles(1);
    @(negedge clk);
    first_cycle_push = 1'b0;
    source_rate = '{150, 100, 100, 150, 150, 100};
    if (expected.size() == 0) fail("no packet offered after reset");
    last_progress = cycle;
    run_cycles(500);
    drain("first packets after reset");
    generate_on = 1'b1;
    run_cycles(3000);
    drain("reset");
  endtask

  // Every poisoned line is logged once, and every replay is counted
  task automatic check_poison_and_replays();
    for (int d = 0; d < DUTS; d++) begin
      if (poison_logs[d] != poison_delivered[d])
        fail($sformatf(
             "dut %0d logged %0d poisoned lines and received %0d",
             d,
             poison_logs[d],
             poison_delivered[d]
             ));
      if (replay_events[d] != replay_starts[d])
        fail($sformatf("dut %0d counted %0d of %0d replays", d, replay_events[d], replay_starts[d]
             ));
    end
    if (mixed_traffic && poison_delivered[0] + poison_delivered[1] == 0)
      fail("no poisoned line was sent");
    $display("%s: poisoned lines logged %0d/%0d, replays counted %0d/%0d", name, poison_logs[0],
             poison_logs[1], replay_events[0], replay_events[1]);
  endtask

  initial begin
    name = test_name();
    $display("%s: start", name);
    if (!crc_known_answer()) fail("testbench CRC-32C fails its known answer");
    replay_timeout = LINK_TIMEOUT_W'(300);
    replay_limit = LINK_LIMIT_W'(0);
    source_rate = '{150, 100, 100, 150, 150, 100};
    for (int l = 0; l < LINKS; l++) begin
      corrupt_now[l] = 1'b0;
      arm_valid[l] = 1'b0;
      arm_type[l] = 0;
      arm_nak[l] = 1'b0;
    end
    for (int d = 0; d < DUTS; d++) begin
      crc_logs[d] = 0;
      other_logs[d] = 0;
      fatal_logs[d] = 0;
      replay_events[d] = 0;
      replay_starts[d] = 0;
      frees[d] = 0;
      shared_frees[d] = 0;
      pool_refuse[d] = 1'b0;
      cancels[d] = 0;
      dry_asks[d] = 0;
      both_ports_data[d] = 0;
      for (int p = 0; p < PORTS; p++) back_to_back[d][p] = 0;
      pool_write_stall[d] = 1'b0;
      for (int p = 0; p < PORTS; p++) crc_port_logs[d][p] = 0;
      for (int s = 0; s < SOURCES; s++) begin
        sink_stall[d][s]   = 1'b0;
        delivered_to[d][s] = 0;
      end
    end
    full_nak_replays = 0;
    scoreboard_reset();
    case (name)
      "fpl_link": test_link();
      "fpl_replay": test_replay();
      "fpl_replay_full": test_replay_full();
      "fpl_replay_full_nak": test_replay_full_nak();
      "fpl_reset": test_reset();
      "fpl_pool_stall": test_pool_stall();
      "fpl_error_count": test_error_count();
      "fpl_alloc_refill": test_alloc_refill();
      "fpl_replay_period": test_replay_period();
      "fpl_timeout_lowered": test_timeout_lowered();
      "fpl_nak_empty": test_nak_empty();
      "fpl_limit_lowered": test_limit_lowered();
      default: fail($sformatf("unknown test %s", name));
    endcase
    check_errors("end of test");
    if (delivered == 0) fail("nothing delivered");
    check_poison_and_replays();
    $display("%s: %0d packets delivered, %0d new flits, %0d replayed flits", name, delivered,
             mon_new[0] + mon_new[1] + mon_new[2] + mon_new[3],
             mon_replayed[0] + mon_replayed[1] + mon_replayed[2] + mon_replayed[3]);
    $display("%s: %0d naks sent", name, mon_naks[0] + mon_naks[1] + mon_naks[2] + mon_naks[3]);
    $display(
        "%s: released buffers freed %0d, %0d of them sent twice, %0d shared sends on two ports",
        name, frees[0] + frees[1], shared_frees[0] + shared_frees[1], cross_port_shares);
    // Check the random mix reached every kind of buffer use
    if (mixed_traffic) begin
      if (frees[0] + frees[1] == 0) fail("no released buffer was freed");
      if (shared_frees[0] + shared_frees[1] == 0) fail("no buffer sent twice was freed");
      if (cross_port_shares == 0) fail("no buffer was sent twice on two ports");
      if (ise_reports == 0) fail("no snoop engine packet was reported read");
    end
    $display("%s: link model corrupted %0d and dropped %0d flits", name,
             corrupted[0] + corrupted[1] + corrupted[2] + corrupted[3],
             dropped[0] + dropped[1] + dropped[2] + dropped[3]);
    pass();
    $finish;
  end

  // End any run that goes on far too long
  initial begin
    #4_000_000;
    fail("cycle limit reached");
  end

endmodule
