// Socket link agent testbench

module tb_sla;
  import bnc_pkg::*;

  localparam int unsigned NodeId = 1;
  localparam int unsigned SocketTags = 256;
  localparam int unsigned SnoopTagBase = 900;
  localparam int unsigned Watchdog = 4000;
  localparam int unsigned PoolEntries = 256;

  // Address regions, chosen by bits 45:43
  localparam logic [2:0] RegionRemote = 3'd0;
  localparam logic [2:0] RegionUncached = 3'd1;
  localparam logic [2:0] RegionNoMatch = 3'd2;
  localparam logic [2:0] RegionFirewall = 3'd3;
  localparam logic [2:0] RegionLocal = 3'd4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sl_rx_valid;
  sl_flit_t sl_rx_flit;
  logic sl_tx_valid;
  sl_flit_t sl_tx_flit;

  bnc_cfg_if cfg ();
  bnc_amap_if amap ();
  bnc_sreq_if rrt_req ();
  bnc_wb_token_if rrt_token ();
  bnc_rrt_look_if rrt_look ();
  bnc_sreq_if ucm_req ();
  bnc_scmp_if rrt_cmp ();
  bnc_scmp_if ucm_cmp ();
  bnc_sl_txn_if ht_sock ();
  bnc_sl_txn_if ise_sock ();
  bnc_uc_sock_if uc_sock ();
  bnc_sl_txn_if sock_snp ();
  logic sock_snp_arriving;
  bnc_cat_if cat ();
  bnc_lb_ctl_if lb ();
  bnc_lb_wr_if lb_wr ();
  bnc_lb_rd_if lb_rd ();
  bnc_err_if err ();

  bnc_sla #(
      .NUM_NODES(32)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .sl_rx_valid(sl_rx_valid),
      .sl_rx_flit (sl_rx_flit),
      .sl_tx_valid(sl_tx_valid),
      .sl_tx_flit (sl_tx_flit),
      .cfg        (cfg),
      .amap       (amap),
      .rrt_req    (rrt_req),
      .rrt_token  (rrt_token),
      .rrt_look   (rrt_look),
      .ucm_req    (ucm_req),
      .rrt_cmp    (rrt_cmp),
      .ucm_cmp    (ucm_cmp),
      .ht_sock    (ht_sock),
      .ise_sock   (ise_sock),
      .uc_sock    (uc_sock),
      .sock_snp   (sock_snp),
      .sock_snp_arriving(sock_snp_arriving),
      .cat        (cat),
      .lb         (lb),
      .lb_wr      (lb_wr),
      .lb_rd      (lb_rd),
      .err        (err)
  );

  always #5 clk = !clk;

  // The uncached target's socket port stays idle here
  assign uc_sock.req_valid = 1'b0;
  assign uc_sock.req_opcode = SL_UC_RD;
  assign uc_sock.req_tag = '0;
  assign uc_sock.req_addr = '0;
  assign uc_sock.req_info = '0;
  assign uc_sock.req_has_data = 1'b0;
  assign uc_sock.req_buffer = '0;
  assign uc_sock.rsp_ready = 1'b1;

  // The uncached stand-in frees each operation's entry with its completion
  assign uc_sock.source_freed = 2'(ucm_cmp.valid && ucm_cmp.ready);

  // -----------------------------------------------------------------
  // Run state and knobs
  // -----------------------------------------------------------------

  string  test_name;
  longint cycle = 0;
  longint last_progress = 0;
  int     errors = 0;
  int     ready_percent = 100;  // readiness of the stand-ins
  int     credit_hold = 0;  // cycles the socket keeps each receive buffer
  int     grant_percent = 100;  // pool reservation grants
  bit     hold_rsp_credit = 0;  // socket withholds RSP credit
  bit     hold_dat_credit = 0;  // socket withholds DAT credit
  int     rrt_ready_percent = 100;  // readiness of the remote tracker for requests
  bit     hold_all_credit = 0;  // socket withholds every credit
  bit     refuse_rrt_class = 0;  // pool grants no RRT reservation
  bit     hold_pool_write = 0;  // pool takes no write beat
  int     read_delay = 0;  // extra pool read latency
  int     compack_delay = 0;  // extra cycles before the socket sends CompAck
  int     ht_answer_kind = -1;  // -1 random, 0 RspI, 1 RspS, 2 data, 3 RspI with error
  int     sock_answer_kind = -1;
  int     completions = 0;
  int     write_poison_percent = 0;  // random writes sent with poisoned beats
  bit     hold_req_behind_snoop = 0;  // socket keeps a REQ buffer while its snoop of the line is open
  int     snoop_delay = -1;  // cycles the home takes to answer a socket snoop, random if negative
  bit     snoop_any_order = 0;  // home answers socket snoops in the order they fall due
  bit     rrt_refuse_reads = 0;  // remote tracker takes no read, as with every entry busy
  int     token_grant_percent = 100;  // readiness of the remote tracker for token reservations
  int     tokens_reserved = 0;  // writeback tokens the link agent holds, as seen at the port
  int     rsp_hold_max = 0;  // socket frees each RSP buffer up to this many cycles late
  int     dat_hold_max = 0;  // socket frees each DAT buffer up to this many cycles late
  bit     cmp_data_first = 0;  // socket sends completion data ahead of write data
  bit     check_posted_bound = 0;  // hold Cmp-only requests to the first-response bound too
  int     tracker_delay_max = 12;  // most cycles a tracker stand-in takes to complete
  bit     flip_use_once = 0;  // tracker turns an offered shared grant into a use-once grant
  int     use_once_flips = 0;
  pa_t    poisoned_writes[$];

  // Beats the socket sends poisoned, by tag, bit b for beat b
  int     poison_wr                                                          [int];
  int     poison_cmp                                                         [int];
  // Completion beats the socket sends with the error flag, which the
  // controller must treat as poisoned
  int     error_cmp                                                          [int];
  int     poison_snp                                                         [int];

  // Socket reads that the remote request tracker completes with an error, by tag
  bit     rrt_fail                                                           [int];

  // Reads whose deferred response must be a use-once grant, by tag
  bit     use_once                                                           [int];

  // Error reports as seen at the port
  typedef struct {
    err_class_e err_class;
    pa_t addr;
    logic [APB_DATA_W-1:0] detail;
  } err_seen_t;
  err_seen_t err_seen[$];

  // Cycles each completion from a tracker waits in the link agent while it
  // could be sent: the controller holds the channel's credit and the Defer
  // has reached the socket
  localparam int unsigned CmpBound = 16;
  int cmp_bound = CmpBound;
  bit cmp_waiting[SocketTags];
  bit cmp_with_data[SocketTags];
  int cmp_wait[SocketTags];
  int cmp_wait_max = 0;
  int first_wait_max = 0;
  bit check_cmp_bound = 0;
  int data_wait_max = 0;

  task automatic fail(input string why);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, why, cycle);
    $fatal(1, "test failed");
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Expected data, independent of the design
  function automatic beat_t pattern(input byte kind, input int tag, input pa_t addr,
                                    input int beat);
    beat_t value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = {kind, 8'(tag), 8'(beat), 8'(addr[13:6] + 8'(word))};
    end
    return value;
  endfunction

  function automatic pa_t region_addr(input logic [2:0] region, input int line);
    return {region, 37'(line), 6'd0};
  endfunction

  // -----------------------------------------------------------------
  // Pool model
  // -----------------------------------------------------------------

  beat_t pool_data[PoolEntries][2];
  bit pool_poison[PoolEntries][2];
  int pool_owner[PoolEntries];  // -1 free, else class
  int reserved_by_dut[LB_CLASSES];
  lb_class_e grant_class_q;
  logic reserve_asked_q = 1'b0;
  lb_class_e reserve_asked_class_q;

  always @(posedge clk) begin
    reserve_asked_q <= lb.reserve_valid;
    reserve_asked_class_q <= lb.reserve_class;
  end
  int stock_taken = 0;
  int read_queue_id[$];
  int read_queue_beat[$];
  longint read_queue_time[$];

  function automatic int pool_take(input int cls);
    for (int id = 0; id < PoolEntries; id++) begin
      if (pool_owner[id] < 0) begin
        pool_owner[id] = cls;
        return id;
      end
    end
    return -1;
  endfunction

  task automatic pool_release(input int id, input int cls, input string who);
    if (pool_owner[id] < 0) fail($sformatf("%s frees buffer %0d twice", who, id));
    if (pool_owner[id] != cls)
      fail($sformatf("%s frees buffer %0d of class %0d as %0d", who, id, pool_owner[id], cls));
    pool_owner[id] = -1;
  endtask

  // -----------------------------------------------------------------
  // Address map model
  // -----------------------------------------------------------------

  logic map_valid[2];
  pa_t  map_addr [2];

  always @(posedge clk) begin
    map_valid[1] <= map_valid[0];
    map_addr[1]  <= map_addr[0];
    map_valid[0] <= rst_n && amap.lookup_valid;
    map_addr[0]  <= amap.lookup_addr;
    if (!rst_n) begin
      map_valid[0] <= 1'b0;
      map_valid[1] <= 1'b0;
    end
  end

  always_comb begin
    amap.result_valid = map_valid[1];
    amap.result_home = 5'd2;
    amap.result_uncached = 1'b0;
    amap.result_status = AMAP_OK;
    case (map_addr[1][45:43])
      RegionRemote: ;
      RegionUncached: begin
        amap.result_uncached = 1'b1;
        amap.result_home = 5'd3;
      end
      RegionNoMatch: amap.result_status = AMAP_NO_MATCH;
      RegionFirewall: amap.result_status = AMAP_FIREWALL;
      default: amap.result_status = AMAP_LOCAL;
    endcase
  end

  // -----------------------------------------------------------------
  // Socket model
  // -----------------------------------------------------------------

  typedef enum int {
    EXPECT_DEFER_DATA,
    EXPECT_DEFER_CMP,
    EXPECT_CMP,
    EXPECT_ERR_DATA,
    EXPECT_ERR_CMP
  } expect_e;

  typedef struct {
    bit active;
    sl_op_e opcode;
    pa_t addr;
    expect_e outcome_kind;
    bit got_defer;
    bit got_first;
    bit sent_out;
    int beats;
    int data_beats;
    int wait_cycles;
  } sock_req_t;

  sock_req_t sock_req[SocketTags];
  int free_tags[$];
  int socket_outstanding = 0;

  // Socket's credits for sending to the controller
  int credit_to_dut[4];
  // Socket's own buffers: credits it has offered and may still offer
  int sock_offer_left[4];
  int sock_depth[4] = '{4, 4, 6, 6};
  longint release_time[$];
  int release_chan[$];
  // Controller's own credits as seen by the socket
  int dut_credit[4];
  int dut_offered[4];
  bit hold_req_credit = 0;
  bit cat_query = 0;
  bit cat_query_inv = 0;
  line_addr_t cat_query_line;
  int err_logged = 0;

  sl_msg_t out_req[$];
  sl_msg_t out_snp[$];
  sl_msg_t out_rsp[$];
  sl_dat_t out_dat[$];
  sl_dat_t out_wdat[$];
  bit wdat_mid_line = 0;
  bit dat_mid_line = 0;
  bit check_bound = 1;
  longint out_rsp_time[$];

  // Controller requests seen at the socket
  sl_op_e ht_seen_op[SocketTags * 4];
  pa_t ht_seen_addr[SocketTags * 4];
  int ht_seen_beats[SocketTags * 4];
  bit ht_wait_ack[SocketTags * 4];
  // Cycles each CompAck owed to the socket has waited while the controller
  // held RSP credit
  int ack_wait[SocketTags * 4];
  int ack_wait_max = 0;
  int ise_seen[$];

  // Socket snoops to the controller
  pa_t sock_snoop_addr[64];
  bit sock_snoop_active[64];
  // Answers the home tracker stand-in gave with the error flag, by tag
  bit snoop_error_expected[int];
  int sock_snoop_beats[64];
  int sock_snoops_done = 0;

  // Order log for the writeback-crossing test
  string link_log[$];

  function automatic int channel_index(input sl_op_e opcode);
    return int'(sl_chan_of(opcode));
  endfunction

  task automatic sock_send_request(input sl_op_e opcode, input pa_t addr, output int tag);
    expect_e outcome;
    logic [2:0] region;
    tag = free_tags.pop_front();
    region = addr[45:43];
    if ((region == RegionRemote && opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_WB_MTOI, SL_EVICT})
        || (region == RegionUncached && opcode inside {SL_UC_RD, SL_UC_WR})
        || (region inside {RegionRemote, RegionUncached} && opcode == SL_INT_MSG)) begin
      if (opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UC_RD}) outcome = EXPECT_DEFER_DATA;
      else if (opcode == SL_UPGRADE) outcome = EXPECT_DEFER_CMP;
      else outcome = EXPECT_CMP;
    end else begin
      outcome = (opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_UC_RD}) ? EXPECT_ERR_DATA
          : EXPECT_ERR_CMP;
    end
    sock_req[tag] = '{
        active: 1'b1,
        opcode: opcode,
        addr: addr,
        outcome_kind: outcome,
        got_defer: 1'b0,
        got_first: 1'b0,
        sent_out: 1'b0,
        beats: 0,
        data_beats: (opcode == SL_UC_RD) ? 1 : 2,
        wait_cycles: 0
    };
    socket_outstanding++;
    out_req.push_back('{valid: 1'b1, opcode: opcode, tag: sl_tag_t'(tag), addr: addr,
                      state: MESI_I, info: 8'hff, error: 1'b0});
  endtask

  task automatic sock_complete(input int tag);
    sock_req[tag].active = 1'b0;
    socket_outstanding--;
    completions++;
    last_progress = cycle;

    // Only the completion of a read is acknowledged
    if (sock_req[tag].opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE}) begin
      compack_queued(tag);
      out_rsp.push_back('{valid: 1'b1, opcode: SL_COMP_ACK, tag: sl_tag_t'(tag), addr: '0,
                        state: MESI_I, info: '0, error: 1'b0});
      out_rsp_time.push_back(cycle + longint'($urandom_range(6)) + longint'(compack_delay));
    end
    free_tags.push_back(tag);
  endtask

  task automatic sock_first(input int tag);
    if (!sock_req[tag].got_first) begin
      sock_req[tag].got_first = 1'b1;
      if (sock_req[tag].outcome_kind != EXPECT_CMP && sock_req[tag].wait_cycles > first_wait_max)
        first_wait_max = sock_req[tag].wait_cycles;
      if (check_bound && sock_req[tag].wait_cycles > int'(SL_FIRST_RSP_BOUND)) begin
        fail($sformatf(
             "first response to tag %0d (opcode %0d, outcome %0d) after %0d cycles with credit",
             tag,
             sock_req[tag].opcode,
             sock_req[tag].outcome_kind,
             sock_req[tag].wait_cycles
             ));
      end
    end
  endtask

  // Socket receives one controller flit
  task automatic sock_receive(input sl_flit_t flit);
    for (int channel = 0; channel < 4; channel++) begin
      dut_offered[channel] += (channel == 0) ? int'(flit.credit.req) : (channel == 1) ? int'(flit.credit.snp)
          : (channel == 2) ? int'(flit.credit.rsp) : int'(flit.credit.dat);
    end
    credit_to_dut[0] += int'(flit.credit.req);
    credit_to_dut[1] += int'(flit.credit.snp);
    credit_to_dut[2] += int'(flit.credit.rsp);
    credit_to_dut[3] += int'(flit.credit.dat);
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      sl_msg_t message;
      int tag;
      message = flit.msg[slot];
      if (!message.valid) continue;
      tag = int'(message.tag);
      if (hold_req_behind_snoop && channel_index(message.opcode) == 0
          && sock_snoop_open(line_of(message.addr))) begin
        held_req_line.push_back(line_of(message.addr));
      end else begin
        sock_depth_use(channel_index(message.opcode));
      end
      dut_credit[channel_index(message.opcode)]--;
      if (dut_credit[channel_index(message.opcode)] < 0) fail("controller sent without credit");
      case (message.opcode)
        SL_RD_SHARED, SL_RD_OWN: begin
          link_log.push_back($sformatf("req %0d", tag));
          if (ht_wait_ack[tag]) fail($sformatf("tag %0d reused before its CompAck", tag));
          ht_seen_op[tag]   = message.opcode;
          ht_seen_addr[tag] = message.addr;
          out_dat.push_back('{valid: 1'b1, opcode: SL_DAT_CMP, tag: message.tag, beat: 1'b0,
                            state: (message.opcode == SL_RD_OWN) ? MESI_M : MESI_S,
                            poison: poison_cmp.exists(tag) && poison_cmp[tag][0],
                            error: error_cmp.exists(tag) && error_cmp[tag][0],
                            data: pattern("C", tag, message.addr, 0)});
          out_dat.push_back('{valid: 1'b1, opcode: SL_DAT_CMP, tag: message.tag, beat: 1'b1,
                            state: (message.opcode == SL_RD_OWN) ? MESI_M : MESI_S,
                            poison: poison_cmp.exists(tag) && poison_cmp[tag][1],
                            error: error_cmp.exists(tag) && error_cmp[tag][1],
                            data: pattern("C", tag, message.addr, 1)});
        end
        SL_WB_MTOI, SL_WB_MTOS: begin
          link_log.push_back($sformatf("wb %0d", tag));
          if (ht_wait_ack[tag]) fail($sformatf("tag %0d reused before its CompAck", tag));
          ht_seen_op[tag] = message.opcode;
          ht_seen_addr[tag] = message.addr;
          ht_seen_beats[tag] = 0;
        end
        SL_SNP_INV, SL_SNP_DATA: begin
          int kind;
          ise_seen.push_back(tag);
          if (compack_unsent.exists(line_of(message.addr)))
            fail($sformatf("snoop of line %h before the socket sent its CompAck", message.addr));
          kind = (sock_answer_kind < 0) ? $urandom_range(2) : sock_answer_kind;
          if (kind == 2) begin
            for (int beat = 0; beat < 2; beat++) begin
              out_dat.push_back('{valid: 1'b1, opcode: SL_DAT_SNP, tag: message.tag,
                                beat: 1'(beat),
                                state: (message.opcode == SL_SNP_DATA) ? MESI_S : MESI_I,
                                poison: poison_snp.exists(tag) && poison_snp[tag][beat],
                                error: 1'b0, data: pattern("S", tag, message.addr, beat)});
            end
          end else begin
            out_rsp.push_back('{valid: 1'b1, opcode: (kind == 1) ? SL_RSP_S : SL_RSP_I,
                              tag: message.tag, addr: '0, state: (kind == 1) ? MESI_S : MESI_I,
                              info: '0, error: 1'b0});
            out_rsp_time.push_back(cycle);
          end
        end
        SL_DEFER: begin
          if (tag >= int'(SocketTags) || !sock_req[tag].active)
            fail($sformatf("Defer for idle tag %0d", tag));
          if (!(sock_req[tag].outcome_kind inside {EXPECT_DEFER_DATA, EXPECT_DEFER_CMP}))
            fail($sformatf("Defer for tag %0d that is not deferred", tag));
          if (sock_req[tag].got_defer) fail($sformatf("second Defer for tag %0d", tag));
          sock_req[tag].got_defer = 1'b1;
          sock_first(tag);
        end
        SL_CMP: begin
          if (tag < int'(SocketTags)) begin
            if (!sock_req[tag].active) fail($sformatf("Cmp for idle tag %0d", tag));
            case (sock_req[tag].outcome_kind)
              EXPECT_DEFER_CMP: begin
                if (!sock_req[tag].got_defer)
                  fail($sformatf("deferred Cmp before Defer, tag %0d", tag));
                if (message.state != MESI_M || message.error) fail("Upgrade grant is not M");
              end
              EXPECT_CMP: if (message.error) fail($sformatf("Cmp with error for tag %0d", tag));
              EXPECT_ERR_CMP:
              if (!message.error) fail($sformatf("error Cmp without error, tag %0d", tag));
              default: fail($sformatf("Cmp for tag %0d that expects data", tag));
            endcase
            sock_first(tag);
            cmp_arrived(tag);
            sock_complete(tag);
          end else begin
            fail($sformatf("Cmp with tag %0d", tag));
          end
        end
        SL_COMP_ACK: begin
          if (!ht_wait_ack[tag]) fail($sformatf("CompAck for tag %0d without a completion", tag));
          ht_wait_ack[tag] = 1'b0;
          if (ack_wait[tag] > ack_wait_max) ack_wait_max = ack_wait[tag];
          if (ack_wait[tag] > int'(SL_FIRST_RSP_BOUND))
            fail($sformatf("CompAck for tag %0d sent after %0d cycles with credit, %0d allowed", tag,
                           ack_wait[tag], SL_FIRST_RSP_BOUND));
        end
        SL_RSP_I, SL_RSP_S: begin
          link_log.push_back($sformatf("answer %0d", tag));
          if (tag < int'(SnoopTagBase) || !sock_snoop_active[tag-SnoopTagBase])
            fail($sformatf("snoop answer for tag %0d", tag));
          if (message.error != (snoop_error_expected.exists(tag) && snoop_error_expected[tag]))
            fail($sformatf("snoop answer for tag %0d has error flag %0d", tag, message.error));
          sock_snoop_active[tag-SnoopTagBase] = 1'b0;
          sock_snoop_answered(tag - int'(SnoopTagBase));
          sock_snoops_done++;
          last_progress = cycle;
        end
        default: fail($sformatf("unexpected opcode %0d from the controller", message.opcode));
      endcase
    end
    if (flit.dat.valid) begin
      sl_dat_t dat;
      int tag;
      dat = flit.dat;
      tag = int'(dat.tag);
      sock_depth_use(3);
      dut_credit[3]--;
      if (dut_credit[3] < 0) fail("controller sent data without credit");
      case (dat.opcode)
        SL_DAT_CMP: begin
          if (tag >= int'(SocketTags) || !sock_req[tag].active)
            fail($sformatf("data for idle tag %0d", tag));
          if (int'(dat.beat) != sock_req[tag].beats) fail($sformatf("beat order, tag %0d", tag));
          if (dat.beat == 1'b0 && sock_req[tag].data_beats == 2 && !dat.error && dut_credit[3] < 1)
            fail($sformatf("deferred data of tag %0d started without credit for both beats", tag));
          if (sock_req[tag].outcome_kind == EXPECT_DEFER_DATA) begin
            if (!sock_req[tag].got_defer)
              fail($sformatf("deferred data before Defer, tag %0d", tag));
            if (rrt_fail.exists(tag)) begin
              if (!dat.poison || !dat.error || dat.state != MESI_I)
                fail($sformatf("failed read of tag %0d completed without poisoned error data", tag));
            end else if (dat.data != pattern("R", tag, sock_req[tag].addr, int'(dat.beat))
                || dat.poison) begin
              fail($sformatf("wrong deferred data for tag %0d", tag));
            end else if (dat.state != granted_state(tag)) begin
              fail($sformatf("deferred data for tag %0d grants state %0d, %0d expected", tag,
                             dat.state, granted_state(tag)));
            end
          end else if (sock_req[tag].outcome_kind == EXPECT_DEFER_CMP && rrt_fail.exists(tag)) begin
            if (!sock_req[tag].got_defer)
              fail($sformatf("failed Upgrade data before Defer, tag %0d", tag));
            if (!dat.poison || !dat.error || dat.state != MESI_I)
              fail($sformatf("failed Upgrade of tag %0d completed without poisoned error data", tag));
          end else if (sock_req[tag].outcome_kind == EXPECT_ERR_DATA) begin
            if (!dat.poison || !dat.error) fail($sformatf("error data not poisoned, tag %0d", tag));
          end else begin
            fail($sformatf("data for tag %0d that expects Cmp", tag));
          end
          sock_first(tag);
          cmp_arrived(tag);
          sock_req[tag].beats++;
          if (sock_req[tag].beats == sock_req[tag].data_beats) sock_complete(tag);
        end
        SL_DAT_WR: begin
          link_log.push_back($sformatf("wbdata %0d", tag));
          if (dat.data != pattern("W", tag, ht_seen_addr[tag], int'(dat.beat)))
            fail($sformatf("wrong writeback data for tag %0d", tag));
          if (int'(dat.beat) != ht_seen_beats[tag]) fail("writeback beat order");
          ht_seen_beats[tag]++;
          if (ht_seen_beats[tag] == 2) begin
            out_rsp.push_back('{valid: 1'b1, opcode: SL_CMP, tag: dat.tag, addr: '0,
                              state: MESI_I, info: '0, error: 1'b0});
            out_rsp_time.push_back(cycle);
          end
        end
        default: begin
          link_log.push_back($sformatf("snoopdata %0d", tag));
          if (tag < int'(SnoopTagBase) || !sock_snoop_active[tag-SnoopTagBase])
            fail($sformatf("snoop data for tag %0d", tag));
          if (dat.data != pattern("H", tag, sock_snoop_addr[tag-SnoopTagBase], int'(dat.beat)))
            fail($sformatf("wrong snoop data for tag %0d", tag));
          if (int'(dat.beat) != sock_snoop_beats[tag-SnoopTagBase]) fail("snoop data beat order");
          sock_snoop_beats[tag-SnoopTagBase]++;
          if (sock_snoop_beats[tag-SnoopTagBase] == 2) begin
            sock_snoop_active[tag-SnoopTagBase] = 1'b0;
            sock_snoop_answered(tag - int'(SnoopTagBase));
            sock_snoops_done++;
            last_progress = cycle;
          end
        end
      endcase
    end
  endtask

  // State a deferred response grants: M for ownership, S for a shared read
  // unless an Inv turned it into a use-once grant, I for uncached data
  function automatic mesi_e granted_state(input int tag);
    case (sock_req[tag].opcode)
      SL_RD_OWN, SL_UPGRADE: return MESI_M;
      SL_RD_SHARED: return use_once.exists(tag) ? MESI_I : MESI_S;
      default: return MESI_I;
    endcase
  endfunction

  // Lines whose CompAck the socket has not yet sent, counted per line
  int compack_unsent[line_addr_t];
  line_addr_t compack_line[int];

  task automatic compack_queued(input int tag);
    line_addr_t line;
    line = line_of(sock_req[tag].addr);
    compack_line[tag] = line;
    if (compack_unsent.exists(line)) compack_unsent[line]++;
    else compack_unsent[line] = 1;
  endtask

  task automatic compack_sent(input int tag);
    line_addr_t line;
    line = compack_line[tag];
    compack_line.delete(tag);
    compack_unsent[line]--;
    if (compack_unsent[line] == 0) compack_unsent.delete(line);
  endtask

  // End the wait of a tracker completion at the socket
  task automatic cmp_arrived(input int tag);
    if (!cmp_waiting[tag]) return;
    cmp_waiting[tag] = 1'b0;
    if (cmp_with_data[tag]) begin
      if (cmp_wait[tag] > data_wait_max) data_wait_max = cmp_wait[tag];
    end else begin
      if (cmp_wait[tag] > cmp_wait_max) cmp_wait_max = cmp_wait[tag];
      if (check_cmp_bound && cmp_wait[tag] > cmp_bound)
        fail($sformatf(
             "Cmp for tag %0d waited %0d cycles in the link agent with credit", tag, cmp_wait[tag]
             ));
    end
  endtask

  // Socket buffer taken by a controller message, released later
  task automatic sock_depth_use(input int channel);
    longint late;
    late = (channel == 2 && rsp_hold_max > 0) ? longint'($urandom_range(rsp_hold_max))
        : (channel == 3 && dat_hold_max > 0) ? longint'($urandom_range(dat_hold_max)) : 0;
    release_time.push_back(cycle + longint'(credit_hold) + late);
    release_chan.push_back(channel);
  endtask

  // Controller requests the socket keeps until its own snoop of the line is answered
  line_addr_t held_req_line[$];

  function automatic bit sock_snoop_open(input line_addr_t line);
    for (int index = 0; index < 64; index++) begin
      if (sock_snoop_active[index] && line_of(sock_snoop_addr[index]) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic sock_snoop_answered(input int index);
    line_addr_t line;
    line = line_of(sock_snoop_addr[index]);
    for (int entry = 0; entry < held_req_line.size(); entry++) begin
      if (held_req_line[entry] == line) begin
        sock_depth_use(0);
        held_req_line.delete(entry);
        entry--;
      end
    end
  endtask

  task automatic sock_snoop(input sl_op_e opcode, input pa_t addr, output int index);
    index = -1;
    for (int slot = 0; slot < 64; slot++) begin
      if (!sock_snoop_active[slot]) begin
        index = slot;
        break;
      end
    end
    sock_snoop_active[index] = 1'b1;
    sock_snoop_addr[index]   = addr;
    sock_snoop_beats[index]  = 0;
    out_snp.push_back('{valid: 1'b1, opcode: opcode, tag: sl_tag_t'(SnoopTagBase + index),
                      addr: addr, state: MESI_I, info: '0, error: 1'b0});
  endtask

  // Build the socket's next flit
  sl_flit_t next_flit;
  int write_data_tags[$];

  task automatic sock_build();
    int used;
    next_flit = '0;
    used = 0;

    // Responses first, then snoops, then requests
    for (int index = 0; index < out_rsp.size() && used < 4; index++) begin
      if (out_rsp_time[index] > cycle || credit_to_dut[2] == 0) continue;
      if (out_rsp[index].opcode == SL_CMP
          && ht_seen_op[out_rsp[index].tag] inside {SL_RD_SHARED, SL_RD_OWN})
      begin
        ht_wait_ack[out_rsp[index].tag] = 1'b1;
        ack_wait[out_rsp[index].tag] = 0;
      end
      if (out_rsp[index].opcode == SL_COMP_ACK) compack_sent(int'(out_rsp[index].tag));
      next_flit.msg[used++] = out_rsp[index];
      credit_to_dut[2]--;
      out_rsp.delete(index);
      out_rsp_time.delete(index);
      index--;
    end
    while (out_snp.size() > 0 && used < 4 && credit_to_dut[1] > 0) begin
      next_flit.msg[used++] = out_snp.pop_front();
      credit_to_dut[1]--;
    end
    while (out_req.size() > 0 && used < 4 && credit_to_dut[0] > 0) begin
      sl_msg_t message;
      message = out_req.pop_front();
      next_flit.msg[used++] = message;
      credit_to_dut[0]--;
      // The first-response count of a write starts at its last beat
      sock_req[int'(message.tag)].sent_out = !(message.opcode inside {SL_WB_MTOI, SL_UC_WR});
      if (message.opcode inside {SL_WB_MTOI, SL_UC_WR}) begin
        for (int beat = 0; beat < ((message.opcode == SL_UC_WR) ? 1 : 2); beat++) begin
          out_wdat.push_back(
              '{valid: 1'b1, opcode: SL_DAT_WR, tag: message.tag, beat: 1'(beat),
              state: MESI_I,
              poison: poison_wr.exists(int'(message.tag)) && poison_wr[int'(message.tag)][beat],
              error: 1'b0, data: pattern("W", int'(message.tag), message.addr, beat)});
        end
      end
    end

    // One data beat, write data first at a line boundary
    if (out_wdat.size() > 0 && credit_to_dut[3] > 0 && !dat_mid_line
        && !(cmp_data_first && out_dat.size() > 0)) begin
      next_flit.dat = out_wdat.pop_front();
      wdat_mid_line = next_flit.dat.beat == 1'b0
          && sock_req[int'(next_flit.dat.tag)].opcode != SL_UC_WR;
      if (!wdat_mid_line) sock_req[int'(next_flit.dat.tag)].sent_out = 1'b1;
      credit_to_dut[3]--;
    end else if (out_dat.size() > 0 && credit_to_dut[3] > 0 && !wdat_mid_line) begin
      next_flit.dat = out_dat.pop_front();
      dat_mid_line  = next_flit.dat.beat == 1'b0;
      if (next_flit.dat.opcode == SL_DAT_CMP) begin
        ht_wait_ack[next_flit.dat.tag] = next_flit.dat.beat;
        ack_wait[next_flit.dat.tag] = 0;
      end
      credit_to_dut[3]--;
    end

    // Return credits for released buffers
    for (int index = 0; index < release_time.size(); index++) begin
      if (release_time[index] <= cycle) begin
        sock_offer_left[release_chan[index]]++;
        release_time.delete(index);
        release_chan.delete(index);
        index--;
      end
    end
    if (!hold_all_credit) begin
      next_flit.credit.req = 3'(sock_offer_left[0] > 7 ? 7 : sock_offer_left[0]);
      next_flit.credit.snp = 3'(sock_offer_left[1] > 7 ? 7 : sock_offer_left[1]);
      next_flit.credit.rsp = hold_rsp_credit ? 3'd0 : 3'(sock_offer_left[2] > 7 ? 7 : sock_offer_left[2]);
      next_flit.credit.dat = hold_dat_credit ? 2'd0 : 2'(sock_offer_left[3] > 3 ? 3 : sock_offer_left[3]);
      sock_offer_left[0] -= int'(next_flit.credit.req);
      sock_offer_left[1] -= int'(next_flit.credit.snp);
      sock_offer_left[2] -= int'(next_flit.credit.rsp);
      sock_offer_left[3] -= int'(next_flit.credit.dat);
      if (hold_req_credit) begin
        sock_offer_left[0] += int'(next_flit.credit.req);
        next_flit.credit.req = '0;
      end
      for (int channel = 0; channel < 4; channel++) begin
        dut_credit[channel] += (channel == 0) ? int'(next_flit.credit.req)
            : (channel == 1) ? int'(next_flit.credit.snp) : (channel == 2) ? int'(next_flit.credit.rsp)
            : int'(next_flit.credit.dat);
      end
    end
  endtask


  // -----------------------------------------------------------------
  // Remote request tracker and uncached path stand-ins
  // -----------------------------------------------------------------

  typedef struct {
    sl_tag_t tag;
    pa_t addr;
    sl_op_e opcode;
    logic has_data;
    lb_id_t buffer;
    longint due;
  } tracker_job_t;

  tracker_job_t rrt_jobs[$];
  tracker_job_t ucm_jobs[$];
  tracker_job_t rrt_sent_wait[$];
  tracker_job_t ucm_sent_wait[$];
  bit rrt_presenting = 0;
  bit ucm_presenting = 0;
  tracker_job_t rrt_current;
  tracker_job_t ucm_current;

  task automatic tracker_accept(input int unit, input sl_op_e opcode, input sl_tag_t tag,
                                input pa_t addr, input logic has_data, input lb_id_t buffer);
    tracker_job_t job;
    job = '{
        tag: tag,
        addr: addr,
        opcode: opcode,
        has_data: has_data,
        buffer: buffer,
        due: cycle + longint'($urandom_range(1, tracker_delay_max))
    };
    if (has_data) begin
      int expected_class;
      int beats;
      beat_t mask;
      expected_class = (unit == 0) ? int'(LB_CLS_RRT) : int'(LB_CLS_UC);

      // Uncached data is one beat with its eight bytes in bits 63:0
      beats = (opcode == SL_UC_WR) ? 1 : 2;
      mask = (opcode == SL_UC_WR) ? beat_t'(64'hffff_ffff_ffff_ffff) : '1;
      for (int beat = 0; beat < beats; beat++) begin
        if ((pool_data[buffer][beat] & mask) != (pattern("W", int'(tag), addr, beat) & mask))
          fail($sformatf("write data of tag %0d wrong in the pool", tag));
        if (pool_poison[buffer][beat] != (poison_wr.exists(
                int'(tag)
            ) && poison_wr[int'(tag)][beat]))
          fail($sformatf("write data of tag %0d beat %0d poison wrong in the pool", tag, beat));
      end
      pool_release(int'(buffer), expected_class, "tracker");
    end
    if (opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UC_RD} && !(unit == 0 && rrt_fail.exists(
            int'(tag)
        ))) begin
      job.buffer = lb_id_t'(pool_take((unit == 0) ? int'(LB_CLS_RRT) : int'(LB_CLS_UC_RD)));
      for (int beat = 0; beat < 2; beat++) begin
        pool_data[job.buffer][beat]   = pattern("R", int'(tag), addr, beat);
        pool_poison[job.buffer][beat] = 1'b0;
      end
    end
    if (unit == 0) rrt_jobs.push_back(job);
    else ucm_jobs.push_back(job);
  endtask

  // The uncached unit takes a UcWr without data, and its buffer later
  bit ucm_data_owed[int];

  task automatic ucm_accept();
    int tag;
    tag = int'(ucm_req.tag);
    if (ucm_req.has_data) begin
      if (ucm_req.opcode != SL_UC_WR || !ucm_data_owed.exists(tag))
        fail($sformatf("buffer offered for tag %0d, which the uncached unit does not hold", tag));
      ucm_data_owed.delete(tag);
      tracker_accept(1, SL_UC_WR, ucm_req.tag, ucm_req.addr, 1'b1, ucm_req.buffer);
    end else if (ucm_req.opcode == SL_UC_WR) begin
      ucm_data_owed[tag] = 1'b1;
    end else begin
      tracker_accept(1, ucm_req.opcode, ucm_req.tag, ucm_req.addr, 1'b0, '0);
    end
  endtask

  // -----------------------------------------------------------------
  // Home tracker and snoop engine stand-ins
  // -----------------------------------------------------------------

  typedef struct {
    sl_op_e opcode;
    int tag;
    pa_t addr;
    int buffer;
  } ht_txn_t;

  ht_txn_t ht_out[$];
  ht_txn_t ht_active[int];
  int ht_done = 0;
  bit ht_presenting = 0;
  ht_txn_t ht_current;
  int ht_next_tag = 0;

  typedef struct {
    int tag;
    pa_t addr;
    sl_op_e opcode;
    longint due;
  } snoop_t;

  snoop_t snp_pending[$];
  bit snp_presenting = 0;
  snoop_t snp_current;
  int snp_answer_kind;
  int snp_answer_buffer;
  int ht_snoops_seen = 0;

  ht_txn_t ise_out[$];
  ht_txn_t ise_active[int];
  int ise_done = 0;
  bit ise_presenting = 0;
  ht_txn_t ise_current;

  task automatic ht_request(input sl_op_e opcode, input pa_t addr);
    ht_txn_t txn;
    int tag;
    tag = -1;
    for (int probe = 0; probe < 64; probe++) begin
      int candidate;
      candidate = (ht_next_tag + probe) % 64;
      if (!ht_active.exists(candidate)) begin
        tag = candidate;
        break;
      end
    end
    if (tag < 0) return;
    ht_next_tag = (tag + 1) % 64;
    txn.opcode = opcode;
    txn.tag = tag;
    txn.addr = addr;
    txn.buffer = pool_take(int'(LB_CLS_HT));
    if (opcode inside {SL_WB_MTOI, SL_WB_MTOS}) begin
      for (int beat = 0; beat < 2; beat++) begin
        pool_data[txn.buffer][beat]   = pattern("W", tag, addr, beat);
        pool_poison[txn.buffer][beat] = 1'b0;
      end
    end
    ht_active[tag] = txn;
    ht_out.push_back(txn);
  endtask

  // Buffers of snoops whose tag asks for the answer's data to be dropped
  bit drop_buffer[int];

  task automatic ise_request(input sl_op_e opcode, input pa_t addr, input bit drop = 0);
    ht_txn_t txn;
    int index;
    index = -1;
    for (int probe = 0; probe < 64; probe++) begin
      if (!ise_active.exists(probe) && (probe[SL_SNOOP_DROP_BIT] == drop)) begin
        index = probe;
        break;
      end
    end
    if (index < 0) return;
    txn.opcode = opcode;
    txn.tag = 512 + index;
    txn.addr = addr;
    txn.buffer = pool_take(int'(LB_CLS_ISE));
    if (drop) drop_buffer[txn.buffer] = 1'b1;
    ise_active[index] = txn;
    ise_out.push_back(txn);
  endtask

  // -----------------------------------------------------------------
  // Drive inputs on the falling edge
  // -----------------------------------------------------------------

  // The remote tracker has a ready for reads and one for token takers
  logic rrt_ready_draw = 1'b0;
  logic rrt_taken;

  assign rrt_req.ready = rrt_ready_draw && !rrt_refuse_reads;
  assign rrt_token.spend_ready = rrt_ready_draw;
  assign rrt_taken = rrt_req.valid
      && (sl_takes_wb_token(rrt_req.opcode) ? rrt_token.spend_ready : rrt_req.ready);

  // The remote tracker grants writeback tokens at random
  logic token_grant_draw = 1'b0;

  assign rrt_token.grant = token_grant_draw;

  bit snp_started = 0;

  // Cycles the current tracker completion has been offered
  int rrt_offer_age = 0;

  always @(negedge clk) begin
    cycle++;

    // Socket, which leaves reset with the controller
    if (sock_live) begin
      sock_build();
      sl_rx_valid <= next_flit.msg[0].valid || next_flit.dat.valid || next_flit.credit != '0;
      sl_rx_flit  <= next_flit;
    end else begin
      sl_rx_valid <= 1'b0;
    end

    // Pool, which answers a reservation request in the next cycle
    lb.reserve_grant <= reserve_asked_q && chance(
        grant_percent
    ) && !(refuse_rrt_class && reserve_asked_class_q == LB_CLS_RRT);
    grant_class_q <= reserve_asked_class_q;
    lb.alloc_grant <= 1'b0;
    lb.alloc_id <= '0;
    if (lb.alloc_valid && reserved_by_dut[int'(lb.alloc_class)] > 0) begin
      int id;
      id = pool_take(int'(lb.alloc_class));
      if (id >= 0) begin
        lb.alloc_grant <= 1'b1;
        lb.alloc_id <= lb_id_t'(id);
      end
    end
    lb_wr.ready <= chance(ready_percent) && !hold_pool_write;
    lb_rd.req_ready <= chance(ready_percent);
    if (read_queue_id.size() > 0 && read_queue_time[0] <= cycle) begin
      lb_rd.rsp_valid  <= 1'b1;
      lb_rd.rsp_data   <= pool_data[read_queue_id[0]][read_queue_beat[0]];
      lb_rd.rsp_poison <= pool_poison[read_queue_id[0]][read_queue_beat[0]];
    end else begin
      lb_rd.rsp_valid <= 1'b0;
    end

    // Trackers take requests
    rrt_ready_draw <= chance(ready_percent) && chance(rrt_ready_percent);
    token_grant_draw <= chance(token_grant_percent);
    ucm_req.ready <= chance(ready_percent);

    // Tracker completions
    if (!rrt_presenting) rrt_presenting = tracker_pick(0, rrt_jobs, rrt_current);
    rrt_cmp.valid <= rrt_presenting;
    if (rrt_presenting) tracker_drive(0, rrt_current);

    // An Inv reaches the entry while its shared grant is offered
    rrt_offer_age = rrt_presenting ? rrt_offer_age + 1 : 0;
    if (rrt_presenting && flip_use_once && rrt_offer_age > 3 && rrt_current.opcode == SL_RD_SHARED
        && !rrt_fail.exists(int'(rrt_current.tag))) begin
      if (!use_once.exists(int'(rrt_current.tag))) use_once_flips++;
      use_once[int'(rrt_current.tag)] = 1'b1;
      rrt_cmp.state <= MESI_I;
    end
    if (!ucm_presenting) ucm_presenting = tracker_pick(1, ucm_jobs, ucm_current);
    ucm_cmp.valid <= ucm_presenting;
    if (ucm_presenting) tracker_drive(1, ucm_current);

    // Home tracker requests
    if (!ht_presenting && ht_out.size() > 0) begin
      ht_current = ht_out.pop_front();
      ht_presenting = 1;
    end
    ht_sock.req_valid <= ht_presenting;
    ht_sock.req_opcode <= ht_current.opcode;
    ht_sock.req_tag <= sl_tag_t'(ht_current.tag);
    ht_sock.req_addr <= ht_current.addr;
    ht_sock.req_has_data <= ht_current.opcode inside {SL_WB_MTOI, SL_WB_MTOS};
    ht_sock.req_buffer <= lb_id_t'(ht_current.buffer);
    ht_sock.rsp_ready <= chance(ready_percent);

    // Home tracker snoop answers
    sock_snp.req_ready <= chance(ready_percent);
    snp_started = 0;
    if (!snp_presenting) begin
      for (int entry = 0; entry < snp_pending.size(); entry++) begin
        if (snp_pending[entry].due <= cycle) begin
          snp_current = snp_pending[entry];
          snp_pending.delete(entry);
          snp_presenting = 1;
          snp_started = 1;
          break;
        end
        if (!snoop_any_order) break;
      end
    end
    if (snp_started) begin
      snp_answer_kind = (ht_answer_kind < 0) ? $urandom_range(2) : ht_answer_kind;
      if (snp_answer_kind == 2) begin
        snp_answer_buffer = pool_take(int'(LB_CLS_HT));
        for (int beat = 0; beat < 2; beat++) begin
          pool_data[snp_answer_buffer][beat] =
              pattern("H", snp_current.tag, snp_current.addr, beat);
          pool_poison[snp_answer_buffer][beat] = 1'b0;
        end
      end
    end
    if (snp_presenting) snoop_error_expected[snp_current.tag] = snp_answer_kind == 3;
    sock_snp.rsp_valid <= snp_presenting;
    sock_snp.rsp_opcode <= (snp_answer_kind == 1) ? SL_RSP_S : SL_RSP_I;
    sock_snp.rsp_tag <= sl_tag_t'(snp_current.tag);
    sock_snp.rsp_addr <= snp_current.addr;
    sock_snp.rsp_state <= (snp_answer_kind == 1) ? MESI_S : MESI_I;
    sock_snp.rsp_has_data <= snp_answer_kind == 2;
    sock_snp.rsp_poison <= 1'b0;
    sock_snp.rsp_error <= snp_answer_kind == 3;
    sock_snp.rsp_buffer <= lb_id_t'(snp_answer_buffer);

    // Snoop engine
    if (!ise_presenting && ise_out.size() > 0) begin
      ise_current = ise_out.pop_front();
      ise_presenting = 1;
    end
    ise_sock.req_valid <= ise_presenting;
    ise_sock.req_opcode <= ise_current.opcode;
    ise_sock.req_tag <= sl_tag_t'(ise_current.tag);
    ise_sock.req_addr <= ise_current.addr;
    ise_sock.req_has_data <= 1'b0;
    ise_sock.req_buffer <= lb_id_t'(ise_current.buffer);
    ise_sock.rsp_ready <= chance(ready_percent);
    cat.query_valid <= cat_query;
    cat.query_inv <= cat_query_inv;
    cat.query_line <= cat_query_line;
  end

  // Like the trackers, load a completion with data or an error only while the
  // link agent reports room for it, and let a Cmp due later pass it
  function automatic bit tracker_pick(input int unit, ref tracker_job_t jobs[$],
                                      ref tracker_job_t current);
    bit room;
    room = (unit == 0) ? rrt_cmp.data_room : ucm_cmp.data_room;
    for (int index = 0; index < jobs.size(); index++) begin
      if (jobs[index].due > cycle) continue;
      if (!room && (jobs[index].opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UC_RD}
          || (unit == 0 && rrt_fail.exists(int'(jobs[index].tag))))) continue;
      current = jobs[index];
      jobs.delete(index);
      return 1;
    end
    return 0;
  endfunction

  task automatic tracker_drive(input int unit, input tracker_job_t job);
    logic  data;
    mesi_e state;
    logic  failed;
    failed = unit == 0 && rrt_fail.exists(int'(job.tag));
    data = job.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UC_RD} && !failed;
    state = failed ? MESI_I : (job.opcode == SL_RD_OWN || job.opcode == SL_UPGRADE) ? MESI_M
        : (job.opcode == SL_RD_SHARED) ? MESI_S : MESI_I;
    if (unit == 0) begin
      rrt_cmp.tag <= job.tag;
      rrt_cmp.addr <= job.addr;
      rrt_cmp.state <= state;
      rrt_cmp.error <= failed;
      rrt_cmp.has_data <= data;
      rrt_cmp.buffer <= job.buffer;
      rrt_cmp.buffer_class <= LB_CLS_RRT;
    end else begin
      ucm_cmp.tag <= job.tag;
      ucm_cmp.addr <= job.addr;
      ucm_cmp.state <= state;
      ucm_cmp.error <= 1'b0;
      ucm_cmp.has_data <= data;
      ucm_cmp.buffer <= job.buffer;
      ucm_cmp.buffer_class <= LB_CLS_UC_RD;
    end
  endtask

  // -----------------------------------------------------------------
  // Sample handshakes on the rising edge
  // -----------------------------------------------------------------

  bit sock_live = 0;

  always @(posedge clk) begin
    sock_live <= rst_n;
    if (rst_n) begin
      // Socket side
      if (sl_tx_valid) sock_receive(sl_tx_flit);
      if ($test$plusargs("trace")) begin
        if (sl_rx_valid)
          $display(
              "%0d socket m0 %0d/%0d.%0d m1 %0d/%0d.%0d d %0d/%0d credit rsp %0d dat %0d",
              cycle,
              sl_rx_flit.msg[0].valid,
              sl_rx_flit.msg[0].opcode,
              sl_rx_flit.msg[0].tag,
              sl_rx_flit.msg[1].valid,
              sl_rx_flit.msg[1].opcode,
              sl_rx_flit.msg[1].tag,
              sl_rx_flit.dat.valid,
              sl_rx_flit.dat.tag,
              sl_rx_flit.credit.rsp,
              sl_rx_flit.credit.dat
          );
        if (sl_tx_valid)
          $display(
              "%0d controller m0 %0d/%0d.%0d m1 %0d/%0d.%0d d %0d/%0d credit req %0d held rsp %0d",
              cycle,
              sl_tx_flit.msg[0].valid,
              sl_tx_flit.msg[0].opcode,
              sl_tx_flit.msg[0].tag,
              sl_tx_flit.msg[1].valid,
              sl_tx_flit.msg[1].opcode,
              sl_tx_flit.msg[1].tag,
              sl_tx_flit.dat.valid,
              sl_tx_flit.dat.tag,
              sl_tx_flit.credit.req,
              dut_credit[2]
          );
        if (rrt_req.valid) $display("%0d rrt_req %0d tag %0d", cycle, rrt_taken, rrt_req.tag);
        if (rrt_cmp.valid) $display("%0d rrt_cmp %0d tag %0d", cycle, rrt_cmp.ready, rrt_cmp.tag);
      end
      // Count the wait of each CompAck owed to the socket
      for (int tag = 0; tag < int'(SocketTags) * 4; tag++) begin
        if (ht_wait_ack[tag] && dut_credit[2] > 0) ack_wait[tag]++;
      end

      for (int tag = 0; tag < int'(SocketTags); tag++) begin
        // The link agent owns the bound for Defer and for its own error completions only
        if (sock_req[tag].active && sock_req[tag].sent_out && !sock_req[tag].got_first
            && (sock_req[tag].outcome_kind != EXPECT_CMP || check_posted_bound)
            && first_credit_ok(sock_req[tag].outcome_kind))
          sock_req[tag].wait_cycles++;
      end

      // Pool
      if (lb.reserve_grant) reserved_by_dut[int'(grant_class_q)]++;
      if (lb.alloc_valid && lb.alloc_grant) begin
        reserved_by_dut[int'(lb.alloc_class)]--;
        stock_taken++;
      end
      if (lb.free_valid) pool_release(int'(lb.free_id), int'(lb.free_class), "link agent");
      if (lb_wr.valid && lb_wr.ready) begin
        if (pool_owner[lb_wr.id] < 0) fail($sformatf("write to free buffer %0d", lb_wr.id));
        if (drop_buffer.exists(lb_wr.id))
          fail($sformatf("data of a snoop answer to drop written to buffer %0d", lb_wr.id));
        pool_data[lb_wr.id][lb_wr.beat]   = lb_wr.data;
        pool_poison[lb_wr.id][lb_wr.beat] = lb_wr.poison;
      end
      if (lb_rd.req_valid && lb_rd.req_ready) begin
        if (pool_owner[lb_rd.req_id] < 0) fail($sformatf("read of free buffer %0d", lb_rd.req_id));
        read_queue_id.push_back(int'(lb_rd.req_id));
        read_queue_beat.push_back(int'(lb_rd.req_beat));
        read_queue_time.push_back(cycle + longint'($urandom_range(1, 3)) + longint'(read_delay));
      end
      if (lb_rd.rsp_valid && lb_rd.rsp_ready) begin
        void'(read_queue_id.pop_front());
        void'(read_queue_beat.pop_front());
        void'(read_queue_time.pop_front());
      end

      // Trackers
      if (rrt_taken)
        tracker_accept(0, rrt_req.opcode, rrt_req.tag, rrt_req.addr, rrt_req.has_data,
                       rrt_req.buffer);
      if (ucm_req.valid && ucm_req.ready) ucm_accept();
      if (rrt_req.valid && rrt_req.home != 5'd2) fail("wrong home on a coherent request");

      // Track the writeback tokens reserved at the port
      if (rrt_req.valid && sl_takes_wb_token(rrt_req.opcode) && tokens_reserved == 0)
        fail("token taker offered to the remote tracker without a reserved token");
      tokens_reserved += int'(rrt_token.ask && rrt_token.grant) - int'(rrt_token.give_back)
          - int'(rrt_taken && sl_takes_wb_token(rrt_req.opcode));
      if (tokens_reserved < 0) fail("writeback token given back or spent without a reservation");
      if (rrt_cmp.valid && rrt_cmp.ready) begin
        rrt_sent_wait.push_back(rrt_current);
        rrt_presenting = 0;
        rrt_offer_age  = 0;
      end
      if (ucm_cmp.valid && ucm_cmp.ready) begin
        ucm_sent_wait.push_back(ucm_current);
        ucm_presenting = 0;
      end
      if (rrt_cmp.sent) sent_match(rrt_sent_wait, rrt_cmp.sent_tag, "rrt_cmp");
      if (ucm_cmp.sent) sent_match(ucm_sent_wait, ucm_cmp.sent_tag, "ucm_cmp");

      // Home tracker
      if (ht_sock.req_valid && ht_sock.req_ready) ht_presenting = 0;
      if (ht_sock.rsp_valid && ht_sock.rsp_ready) ht_response();
      if (sock_snp.req_valid && sock_snp.req_ready) begin
        snp_pending.push_back('{tag: int'(sock_snp.req_tag), addr: sock_snp.req_addr,
                              opcode: sock_snp.req_opcode,
                              due: cycle + ((snoop_delay < 0) ? longint'($urandom_range(0, 5))
                                  : longint'(snoop_delay))});
        ht_snoops_seen++;
      end
      if (sock_snp.rsp_valid && sock_snp.rsp_ready) snp_presenting = 0;

      // Errors logged
      if (err.err_valid) begin
        if (!(err.err_class inside {ERR_DECODE, ERR_POISON}))
          fail("error logged with the wrong class");
        err_seen.push_back('{err_class: err.err_class, addr: err.err_addr, detail: err.err_detail
                           });
        if (err.err_class == ERR_DECODE) err_logged++;
      end

      // Completions from the trackers wait in the link agent
      if (rrt_cmp.valid && int'(rrt_cmp.tag) < int'(SocketTags)
          && !cmp_waiting[int'(rrt_cmp.tag)]) begin
        cmp_waiting[int'(rrt_cmp.tag)] = 1'b1;
        cmp_with_data[int'(rrt_cmp.tag)] = rrt_cmp.has_data;
        cmp_wait[int'(rrt_cmp.tag)] = 0;
      end
      if (ucm_cmp.valid && int'(ucm_cmp.tag) < int'(SocketTags)
          && !cmp_waiting[int'(ucm_cmp.tag)]) begin
        cmp_waiting[int'(ucm_cmp.tag)] = 1'b1;
        cmp_with_data[int'(ucm_cmp.tag)] = ucm_cmp.has_data;
        cmp_wait[int'(ucm_cmp.tag)] = 0;
      end
      for (int tag = 0; tag < int'(SocketTags); tag++) begin
        if (cmp_waiting[tag] && (sock_req[tag].got_defer
            || !(sock_req[tag].outcome_kind inside {EXPECT_DEFER_DATA, EXPECT_DEFER_CMP}))
            && dut_credit[cmp_with_data[tag] ? 3 : 2] > 0)
          cmp_wait[tag]++;
      end

      // Snoop engine
      if (ise_sock.req_valid && ise_sock.req_ready) ise_presenting = 0;
      if (ise_sock.rsp_valid && ise_sock.rsp_ready) ise_response();
    end
  end

  // Count an edge only while the controller holds credit on the channel of
  // the first response it owes: DAT for an error line, RSP otherwise
  function automatic bit first_credit_ok(input expect_e outcome);
    return (outcome == EXPECT_ERR_DATA) ? dut_credit[3] > 0 : dut_credit[2] > 0;
  endfunction


  // A sent pulse names a completion that was handed over and not yet sent
  task automatic sent_match(ref tracker_job_t waiting[$], input sl_tag_t tag, input string port);
    for (int index = 0; index < waiting.size(); index++) begin
      if (waiting[index].tag == tag) begin
        waiting.delete(index);
        return;
      end
    end
    fail($sformatf("sent pulse on %s for tag %0d that was not handed over", port, tag));
  endtask

  task automatic ht_response();
    int tag;
    ht_txn_t txn;
    tag = int'(ht_sock.rsp_tag);
    if (!ht_active.exists(tag)) fail($sformatf("home tracker response for idle tag %0d", tag));
    txn = ht_active[tag];
    if (txn.opcode inside {SL_RD_SHARED, SL_RD_OWN}) begin
      if (!ht_sock.rsp_has_data || int'(ht_sock.rsp_buffer) != txn.buffer)
        fail("read response without its buffer");
      for (int beat = 0; beat < 2; beat++) begin
        if (pool_data[txn.buffer][beat] != pattern("C", tag, txn.addr, beat))
          fail($sformatf("socket data for home tracker tag %0d wrong", tag));
        if (pool_poison[txn.buffer][beat] != (poison_cmp.exists(tag) && poison_cmp[tag][beat]
            || error_cmp.exists(tag) && error_cmp[tag][beat]))
          fail($sformatf("socket data for home tracker tag %0d beat %0d poison wrong", tag, beat));
      end
      if (ht_sock.rsp_poison != (poison_cmp.exists(tag) && poison_cmp[tag] != 0
          || error_cmp.exists(tag) && error_cmp[tag] != 0))
        fail($sformatf("home tracker response %0d poison flag wrong", tag));
    end else if (ht_sock.rsp_has_data || ht_sock.rsp_opcode != SL_CMP) begin
      fail("writeback response is not Cmp");
    end
    pool_release(txn.buffer, int'(LB_CLS_HT), "home tracker");
    ht_active.delete(tag);
    ht_done++;
    last_progress = cycle;
  endtask

  int ise_dropped = 0;

  task automatic ise_response();
    int index;
    ht_txn_t txn;
    index = int'(ise_sock.rsp_tag) - 512;
    if (index < 0 || !ise_active.exists(index)) fail("snoop engine response for idle tag");
    txn = ise_active[index];
    if (drop_buffer.exists(txn.buffer)) begin
      drop_buffer.delete(txn.buffer);
      if (ise_sock.rsp_has_data) ise_dropped++;
    end else if (ise_sock.rsp_has_data) begin
      if (int'(ise_sock.rsp_buffer) != txn.buffer) fail("snoop data in the wrong buffer");
      for (int beat = 0; beat < 2; beat++) begin
        if (pool_data[txn.buffer][beat] != pattern("S", txn.tag, txn.addr, beat))
          fail("snoop data wrong");
        if (pool_poison[txn.buffer][beat] != (poison_snp.exists(
                txn.tag
            ) && poison_snp[txn.tag][beat]))
          fail($sformatf("snoop data of tag %0d beat %0d poison wrong", txn.tag, beat));
      end
      if (ise_sock.rsp_poison != (poison_snp.exists(txn.tag) && poison_snp[txn.tag] != 0))
        fail($sformatf("snoop engine response %0d poison flag wrong", txn.tag));
    end
    pool_release(txn.buffer, int'(LB_CLS_ISE), "snoop engine");
    ise_active.delete(index);
    ise_done++;
    last_progress = cycle;
  endtask

  `include "tb_sla_tests.svh"
  `include "tb_sla_tests_dispatch.svh"
  `include "tb_sla_tests_cmp.svh"

endmodule
