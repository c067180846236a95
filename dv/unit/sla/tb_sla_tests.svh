// Socket link agent test sequences

// Clear every model, as a reset of the whole machine does
task automatic model_reset();
  free_tags.delete();
  for (int tag = 0; tag < int'(SocketTags); tag++) begin
    sock_req[tag].active = 1'b0;
    free_tags.push_back(tag);
  end
  for (int tag = 0; tag < int'(SocketTags) * 4; tag++) ht_wait_ack[tag] = 1'b0;
  for (int index = 0; index < 64; index++) sock_snoop_active[index] = 1'b0;
  for (int id = 0; id < int'(PoolEntries); id++) pool_owner[id] = -1;
  for (int channel = 0; channel < 4; channel++) begin
    credit_to_dut[channel] = 0;
    sock_offer_left[channel] = sock_depth[channel];
    dut_credit[channel] = 0;
    dut_offered[channel] = 0;
    reserved_by_dut[channel] = 0;
  end
  socket_outstanding = 0;
  release_time.delete();
  release_chan.delete();
  out_req.delete();
  out_snp.delete();
  out_rsp.delete();
  out_rsp_time.delete();
  out_dat.delete();
  out_wdat.delete();
  wdat_mid_line = 0;
  dat_mid_line  = 0;
  read_queue_id.delete();
  read_queue_beat.delete();
  read_queue_time.delete();
  rrt_jobs.delete();
  ucm_jobs.delete();
  ucm_data_owed.delete();
  rrt_sent_wait.delete();
  ucm_sent_wait.delete();
  rrt_presenting = 0;
  ucm_presenting = 0;
  ht_out.delete();
  ht_active.delete();
  ht_presenting = 0;
  snp_pending.delete();
  snp_presenting = 0;
  ise_out.delete();
  ise_active.delete();
  ise_presenting = 0;
  drop_buffer.delete();
  link_log.delete();
  poison_wr.delete();
  poison_cmp.delete();
  error_cmp.delete();
  poison_snp.delete();
  poisoned_writes.delete();
  rrt_fail.delete();
  use_once.delete();
  compack_unsent.delete();
  compack_line.delete();
  err_seen.delete();
  for (int tag = 0; tag < int'(SocketTags); tag++) cmp_waiting[tag] = 1'b0;
  tokens_reserved = 0;
endtask

task automatic apply_reset(input int cycles, input bit keep_running);
  @(negedge clk);
  rst_n <= 1'b0;
  if (!keep_running) cfg.running <= 1'b0;
  repeat (cycles) @(negedge clk);
  model_reset();
  rst_n <= 1'b1;
endtask

task automatic wait_cycles(input int count);
  repeat (count) @(posedge clk);
endtask

function automatic bit all_idle();
  return socket_outstanding == 0 && ht_active.size() == 0 && ise_active.size() == 0
        && sock_snoop_outstanding() == 0 && out_rsp.size() == 0;
endfunction

function automatic int sock_snoop_outstanding();
  int count;
  count = 0;
  for (int index = 0; index < 64; index++) count += int'(sock_snoop_active[index]);
  return count;
endfunction

// Wait for every transaction to finish, or fail on the watchdog
task automatic drain(input string what);
  last_progress = cycle;
  while (!all_idle()) begin
    @(posedge clk);
    if (cycle - last_progress > longint'(Watchdog)) begin
      fail($sformatf(
           "watchdog in %s: %0d socket requests, %0d home, %0d snoops open",
           what,
           socket_outstanding,
           ht_active.size(),
           ise_active.size()
           ));
    end
  end
  wait_cycles(20);
  $display("  %s drained at cycle %0d", what, cycle);
endtask

// Check that every buffer came back except the link agent's stock
task automatic check_pool();
  int held;
  held = 0;
  for (int id = 0; id < int'(PoolEntries); id++) if (pool_owner[id] >= 0) held++;
  if (held > 2 * int'(bnc_sla_pkg::SLA_STOCK)) fail($sformatf("%0d buffers never freed", held));
  for (int tag = 0; tag < int'(SocketTags) * 4; tag++) begin
    if (ht_wait_ack[tag]) fail($sformatf("no CompAck for socket completion %0d", tag));
  end
endtask

function automatic pa_t random_addr();
  int pick;
  pick = $urandom_range(99);
  if (pick < 70) return region_addr(RegionRemote, $urandom_range(4095));
  if (pick < 85) return region_addr(RegionUncached, $urandom_range(255));
  if (pick < 90) return region_addr(RegionNoMatch, $urandom_range(255));
  if (pick < 95) return region_addr(RegionFirewall, $urandom_range(255));
  return region_addr(RegionLocal, $urandom_range(255));
endfunction

function automatic sl_op_e random_socket_op(input pa_t addr);
  int pick;
  pick = $urandom_range(99);
  if (addr[45:43] == RegionUncached) begin
    return (pick < 45) ? SL_UC_RD : (pick < 90) ? SL_UC_WR : SL_INT_MSG;
  end
  if (pick < 40) return SL_RD_SHARED;
  if (pick < 60) return SL_RD_OWN;
  if (pick < 70) return SL_UPGRADE;
  if (pick < 85) return SL_WB_MTOI;
  return SL_EVICT;
endfunction

// Random traffic from every side
task automatic random_traffic(input int cycles, input int load);
  int tag;
  int index;
  for (int step = 0; step < cycles; step++) begin
    @(posedge clk);
    if (chance(load) && free_tags.size() > 8 && socket_outstanding < 24) begin
      pa_t addr;
      sl_op_e opcode;
      addr = random_addr();
      opcode = random_socket_op(addr);

      // Poison some beats of a write, and clear what an earlier use of the tag left
      poison_wr.delete(int'(free_tags[0]));
      if (opcode inside {SL_WB_MTOI, SL_UC_WR} && chance(write_poison_percent)) begin
        poison_wr[int'(free_tags[0])] = (opcode == SL_UC_WR) ? 1 : $urandom_range(1, 3);
        poisoned_writes.push_back(addr);
      end
      sock_send_request(opcode, addr, tag);
    end
    if (chance(load / 2) && ht_active.size() < 48) begin
      int pick;
      pick = $urandom_range(3);
      ht_request(
          (pick == 0) ? SL_RD_SHARED : (pick == 1) ? SL_RD_OWN : (pick == 2) ? SL_WB_MTOI
                   : SL_WB_MTOS,
          region_addr(RegionLocal, $urandom_range(1023)));
    end
    if (chance(load / 3) && ise_active.size() < 32) begin
      automatic bit inv = chance(50);
      ise_request(inv ? SL_SNP_INV : SL_SNP_DATA, region_addr(
                  RegionRemote, 4096 + $urandom_range(1023)), inv && chance(50));
    end
    if (chance(load / 4) && sock_snoop_outstanding() < 16) begin
      sock_snoop(chance(50) ? SL_SNP_INV : SL_SNP_DATA, region_addr(
                 RegionLocal, 2048 + $urandom_range(1023)), index);
    end
    if (cycle - last_progress > longint'(Watchdog) && !all_idle())
      fail("watchdog in random traffic");
  end
endtask

// Start a run: reset, then running
task automatic start(input int seed);
  void'($urandom(seed));
  cfg.running <= 1'b0;
  cfg.node_id <= 5'(NodeId);
  cfg.enable  <= 1'b0;
  apply_reset(5, 1'b0);
  wait_cycles(3);
  @(negedge clk);
  cfg.running <= 1'b1;
  cfg.enable  <= 1'b1;
  wait_cycles(30);
endtask

// The REQ offer stops where the write stocks no longer cover it
task automatic expect_credit_offer();
  int req_offer;
  req_offer = (bnc_sla_pkg::SLA_STOCK < bnc_sla_pkg::SLA_REQ_DEPTH) ? int'(bnc_sla_pkg::SLA_STOCK)
      : int'(bnc_sla_pkg::SLA_REQ_DEPTH);
  wait_cycles(30);
  if (credit_to_dut[0] != req_offer || credit_to_dut[1] != int'(bnc_sla_pkg::SLA_SNP_DEPTH)
        || credit_to_dut[2] != int'(bnc_sla_pkg::SLA_RSP_DEPTH) || credit_to_dut[3] != int'(bnc_sla_pkg::SLA_DAT_DEPTH))
    fail($sformatf(
         "credit held by the socket is %0d %0d %0d %0d",
         credit_to_dut[0],
         credit_to_dut[1],
         credit_to_dut[2],
         credit_to_dut[3]
         ));
endtask

initial begin
  sl_rx_valid = 1'b0;
  sl_rx_flit = '0;
  cat.query_valid = 1'b0;
  cat.query_inv = 1'b0;
  cat.query_line = '0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "sla_random_1";
  $display("test %s", test_name);
  model_reset();

  if (test_name == "sla_directed") begin
    foreach (directed_cases[index]) run_case(directed_cases[index]);
  end else begin
    run_case(test_name);
  end

  $display("  %0d socket requests, %0d home requests, %0d snoops, %0d socket snoops", completions,
           ht_done, ise_done, sock_snoops_done);
  $display(
      "  longest wait with credit in the link agent: %0d cycles for a tracker Cmp, %0d for a data completion",
      cmp_wait_max, data_wait_max);
  $display("  longest first response from the link agent: %0d cycles with credit, %0d allowed",
           first_wait_max, SL_FIRST_RSP_BOUND);
  $display("  longest CompAck to the socket: %0d cycles with credit, %0d allowed", ack_wait_max,
           SL_FIRST_RSP_BOUND);
  $display("  %0d snoop answers with data dropped", ise_dropped);
  if (test_name.substr(0, 9) == "sla_random" && ise_dropped == 0)
    fail("no snoop answer with data was dropped");
  if (errors == 0) $display("PASS %s", test_name);
  $finish;
end

string directed_cases[] = '{
    "sla_credit",
    "sla_four_requests",
    "sla_defer_bound",
    "sla_decode_error",
    "sla_deferred_data",
    "sla_defer_order",
    "sla_compack",
    "sla_compack_queued",
    "sla_inv_queued",
    "sla_defer_behind_error",
    "sla_refused_write_bound",
    "sla_ht_writeback",
    "sla_snoop",
    "sla_socket_snoop",
    "sla_wb_cross",
    "sla_poison",
    "sla_cmp_bound",
    "sla_rrt_error",
    "sla_stock_exhausted",
    "sla_compack_write_held",
    "sla_tag_reuse",
    "sla_uc_write",
    "sla_queue_limits",
    "sla_snoop_holds_request",
    "sla_answer_passes_answer",
    "sla_cmp_behind_reads",
    "sla_use_once_offer"
};

// Tag of the home request open for an address
function automatic int ht_tag_of(input pa_t addr);
  foreach (ht_active[tag]) if (ht_active[tag].addr == addr) return tag;
  return -1;
endfunction

// Wait until a socket snoop is answered, or fail after a limit
task automatic wait_snoop_answer(input int index, input int limit, input string why);
  longint begin_cycle;
  begin_cycle = cycle;
  while (sock_snoop_active[index]) begin
    @(posedge clk);
    if (cycle - begin_cycle > longint'(limit))
      fail($sformatf("%s: socket snoop %0d unanswered after %0d cycles", why, index, limit));
  end
endtask

// First entry of the order log that begins with a word and names a tag
function automatic int log_index(input string word, input int tag);
  string entry;
  entry = $sformatf("%s %0d", word, tag);
  foreach (link_log[index]) if (link_log[index] == entry) return index;
  return -1;
endfunction

// Send a request with a chosen tag that the socket has finished with
task automatic sock_send_request_tag(input sl_op_e opcode, input pa_t addr, input int want_tag);
  int tag;
  foreach (free_tags[index]) begin
    if (free_tags[index] == want_tag) begin
      free_tags.delete(index);
      break;
    end
  end
  free_tags.push_front(want_tag);
  sock_send_request(opcode, addr, tag);
endtask

// Ask the CompAck table whether a line is busy
task automatic cat_busy(input line_addr_t line, output bit busy);
  @(negedge clk);
  cat_query = 1;
  cat_query_line = line;
  @(negedge clk);
  cat_query = 0;
  @(posedge clk);
  if (!cat.result_valid) fail("CompAck table gave no answer");
  busy = cat.result_busy;
endtask

// Ask the table on behalf of an Inv for the line
task automatic cat_busy_inv(input line_addr_t line, output bit busy);
  @(negedge clk);
  cat_query = 1;
  cat_query_inv = 1;
  cat_query_line = line;
  @(negedge clk);
  cat_query = 0;
  cat_query_inv = 0;
  @(posedge clk);
  if (!cat.result_valid) fail("CompAck table gave no answer");
  busy = cat.result_busy;
endtask

// Wait until the tracker has handed over the completion of a tag
task automatic wait_handed_over(input int tag);
  bit found;
  last_progress = cycle;
  do begin
    @(posedge clk);
    found = 0;
    foreach (rrt_sent_wait[index]) if (int'(rrt_sent_wait[index].tag) == tag) found = 1;
    if (cycle - last_progress > 300) fail($sformatf("completion of tag %0d never accepted", tag));
  end while (!found);
endtask

task automatic run_case(input string name);
  bit known;
  int tag;
  int index;
  int seed;
  seed = 1;
  if (name == "sla_random_2") seed = 7;
  $display("case %s", name);
  completions = 0;
  ht_done = 0;
  ise_done = 0;
  sock_snoops_done = 0;
  err_logged = 0;
  ready_percent = 100;
  grant_percent = 100;
  credit_hold = 0;
  ht_answer_kind = -1;
  sock_answer_kind = -1;
  check_bound = 1;
  check_cmp_bound = 0;
  refuse_rrt_class = 0;
  hold_pool_write = 0;
  read_delay = 0;
  compack_delay = 0;
  write_poison_percent = 0;
  hold_dat_credit = 0;
  rrt_ready_percent = 100;
  hold_req_behind_snoop = 0;
  snoop_delay = -1;
  snoop_any_order = 0;
  rrt_refuse_reads = 0;
  rsp_hold_max = 0;
  dat_hold_max = 0;
  cmp_bound = CmpBound;
  flip_use_once = 0;
  cmp_data_first = 0;
  check_posted_bound = 0;
  tracker_delay_max = 12;
  sock_depth = '{4, 4, 6, 6};
  run_cmp_case(name, known);
  if (known) return;
  case (name)
    "sla_credit": begin
      cfg.running <= 1'b0;
      cfg.node_id <= 5'(NodeId);
      apply_reset(5, 1'b0);

      // No credit while not running, so the request waits
      sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 1), tag);
      wait_cycles(60);
      if (dut_offered[0] + dut_offered[1] + dut_offered[2] + dut_offered[3] != 0)
        fail("credit offered before running");
      if (out_req.size() != 1) fail("request left without credit");
      $display("  no credit before running");

      // Full depth once running
      @(negedge clk);
      cfg.running <= 1'b1;
      drain("first request");
      expect_credit_offer();
      $display("  credit held by the socket %0d %0d %0d %0d", credit_to_dut[0], credit_to_dut[1],
               credit_to_dut[2], credit_to_dut[3]);
    end

    "sla_backpressure": begin
      start(3);

      // Units stall at random here, so the first-response bound is not checked
      check_bound   = 0;
      ready_percent = 30;
      grant_percent = 40;
      credit_hold   = 12;
      random_traffic(1500, 60);
      $display("  slow socket and slow units");
      hold_all_credit = 1;
      random_traffic(300, 60);
      $display("  socket credits withheld");
      hold_all_credit = 0;
      hold_rsp_credit = 1;
      random_traffic(300, 40);
      $display("  socket RSP credits withheld");
      hold_rsp_credit = 0;
      hold_req_credit = 1;
      random_traffic(300, 40);
      hold_req_credit = 0;
      $display("  socket REQ credits withheld");
      drain("backpressure");
      check_pool();
    end

    "sla_four_requests": begin
      start(5);
      for (int slot = 0; slot < 4; slot++)
      sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 16 + slot), tag);
      wait_cycles(3);
      drain("four requests");
      if (completions != 4) fail("four requests did not all complete");
    end

    "sla_defer_bound": begin
      start(9);
      ready_percent = 0;
      for (int count = 0; count < 24; count++) begin
        sock_send_request(SL_RD_OWN, region_addr(RegionRemote, 100 + count), tag);
        wait_cycles(2);
      end
      wait_cycles(200);
      for (int tag_index = 0; tag_index < int'(SocketTags); tag_index++) begin
        if (sock_req[tag_index].active && sock_req[tag_index].sent_out && !sock_req[tag_index].got_defer
              && sock_req[tag_index].wait_cycles > int'(SL_FIRST_RSP_BOUND))
          fail("Defer held back by a stalled tracker");
      end
      $display("  Defers sent while the tracker stalls");
      ready_percent = 100;
      drain("defer bound");
    end

    "sla_decode_error": begin
      start(11);
      sock_send_request(SL_RD_SHARED, region_addr(RegionNoMatch, 1), tag);
      sock_send_request(SL_RD_OWN, region_addr(RegionFirewall, 2), tag);
      sock_send_request(SL_UPGRADE, region_addr(RegionLocal, 3), tag);
      sock_send_request(SL_WB_MTOI, region_addr(RegionNoMatch, 4), tag);
      sock_send_request(SL_EVICT, region_addr(RegionFirewall, 5), tag);
      sock_send_request(SL_UC_RD, region_addr(RegionRemote, 6), tag);
      sock_send_request(SL_UC_WR, region_addr(RegionLocal, 7), tag);
      sock_send_request(SL_INT_MSG, region_addr(RegionNoMatch, 8), tag);
      sock_send_request(SL_RD_SHARED, region_addr(RegionUncached, 9), tag);
      drain("decode errors");
      if (err_logged != 9) fail($sformatf("%0d errors logged, 9 expected", err_logged));

      // Map status in bits 1:0, wrong access kind in bit 2, this node in 12:8
      begin
        logic [APB_DATA_W-1:0] detail[9] = '{1, 2, 3, 1, 2, 4, 3, 1, 4};
        int line[9] = '{1, 2, 3, 4, 5, 6, 7, 8, 9};
        logic [2:0] region[9] = '{
            RegionNoMatch,
            RegionFirewall,
            RegionLocal,
            RegionNoMatch,
            RegionFirewall,
            RegionRemote,
            RegionLocal,
            RegionNoMatch,
            RegionUncached
        };
        for (int entry = 0; entry < 9; entry++) begin
          if (err_seen[entry].err_class != ERR_DECODE
              || err_seen[entry].detail != (detail[entry] | (APB_DATA_W'(NodeId) << 8))
              || err_seen[entry].addr != region_addr(
                  region[entry], line[entry]
              ))
            fail($sformatf(
                 "decode error %0d logged as class %0d detail %h address %h",
                 entry,
                 err_seen[entry].err_class,
                 err_seen[entry].detail,
                 err_seen[entry].addr
                 ));
        end
      end
      $display("  decode details match");
      check_pool();
    end

    "sla_deferred_data": begin
      start(13);
      sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 40), tag);
      sock_send_request(SL_UC_RD, region_addr(RegionUncached, 41), tag);
      sock_send_request(SL_RD_OWN, region_addr(RegionRemote, 42), tag);
      drain("deferred data");
      check_pool();
    end

    "sla_defer_order": begin
      // Without RSP credit the Defer waits, and so must the deferred data
      hold_rsp_credit = 1;
      start(29);
      sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 60), tag);
      sock_send_request(SL_UC_RD, region_addr(RegionUncached, 61), tag);
      wait_cycles(100);
      if (completions != 0) fail("deferred response sent ahead of its Defer");
      $display("  deferred responses wait for their Defer");
      hold_rsp_credit = 0;
      drain("defer order");
    end

    "sla_compack": begin
      pa_t addr;
      bit  busy;
      start(15);
      addr = region_addr(RegionRemote, 77);
      sock_send_request(SL_RD_SHARED, addr, tag);
      while (sock_req[tag].active) @(posedge clk);

      // Hold the CompAck back and ask the table
      out_rsp_time[out_rsp.size()-1] = cycle + 100;
      @(negedge clk);
      cat_query = 1;
      cat_query_line = line_of(addr);
      @(negedge clk);
      cat_query = 0;
      @(posedge clk);
      if (!cat.result_valid || !cat.result_busy) fail("line not busy while its CompAck is out");
      $display("  line busy before CompAck");
      wait_cycles(120);
      @(negedge clk);
      cat_query = 1;
      @(negedge clk);
      cat_query = 0;
      @(posedge clk);
      if (!cat.result_valid || cat.result_busy) fail("line still busy after its CompAck");
      $display("  line free after CompAck");
      drain("compack");

      // A writeback completion is not acknowledged, so its line is free at once
      addr = region_addr(RegionRemote, 78);
      sock_send_request(SL_WB_MTOI, addr, tag);
      while (sock_req[tag].active) @(posedge clk);
      cat_busy(line_of(addr), busy);
      if (busy) fail("line of a completed writeback busy in the CompAck table");
      $display("  line of a completed writeback free");
      drain("writeback completion");
    end

    "sla_compack_queued": begin
      pa_t addr;
      bit  busy;

      // Hold the Defer back, so that the completion the tracker hands over
      // waits inside the link agent, and ask the table about its line
      hold_rsp_credit = 1;
      start(31);
      addr = region_addr(RegionRemote, 83);
      sock_send_request(SL_RD_SHARED, addr, tag);
      last_progress = cycle;
      while (rrt_sent_wait.size() == 0) begin
        @(posedge clk);
        if (cycle - last_progress > 200) fail("tracker completion never accepted");
      end
      wait_cycles(5);
      if (completions != 0) fail("deferred response sent ahead of its Defer");
      cat_busy(line_of(addr), busy);
      if (!busy) fail("line not busy while its accepted completion waits");
      $display("  line busy while its completion waits in the link agent");
      hold_rsp_credit = 0;
      drain("compack queued");
      wait_cycles(120);
      cat_busy(line_of(addr), busy);
      if (busy) fail("line still busy after its CompAck");
      $display("  line free after CompAck");
    end

    "sla_inv_queued": begin
      pa_t addr_a;
      pa_t addr_b;
      pa_t addr_c;
      int  tag_a;
      int  tag_b;
      bit  busy;

      // The socket gives no RSP or DAT credit, so Defers and data wait
      hold_rsp_credit = 1;
      hold_dat_credit = 1;
      start(47);

      // A read completion waits in the input queue behind its Defer. An Inv
      // finds the line free and turns the completion into a use-once grant.
      addr_a = region_addr(RegionRemote, 1600);
      sock_send_request(SL_RD_SHARED, addr_a, tag_a);
      wait_handed_over(tag_a);
      wait_cycles(5);
      cat_busy(line_of(addr_a), busy);
      if (!busy) fail("line free for a forward while its completion waits");
      cat_busy_inv(line_of(addr_a), busy);
      if (busy) fail("Inv waits for a completion that has not left");
      use_once[tag_a] = 1;
      $display("  completion behind its Defer passed by an Inv");

      // With RSP credit the completions move on and wait for data credit
      hold_rsp_credit = 0;
      addr_b = region_addr(RegionRemote, 1601);
      sock_send_request(SL_RD_SHARED, addr_b, tag_b);
      wait_handed_over(tag_b);
      wait_cycles(20);
      if (!sock_req[tag_b].got_defer) fail("Defer not sent with RSP credit");
      if (u_dut.u_cat.valid_q == '0) fail("completions not in the CompAck table");
      cat_busy_inv(line_of(addr_b), busy);
      if (busy) fail("Inv waits for a completion held for data credit");
      cat_busy(line_of(addr_b), busy);
      if (!busy) fail("line free for a forward while its completion waits for data credit");
      use_once[tag_b] = 1;
      cat_busy_inv(line_of(addr_a), busy);
      if (busy) fail("Inv waits for a use-once grant held for data credit");
      $display("  completion held for data credit passed by an Inv");

      // A grant of ownership is never downgraded, so its line stays busy
      addr_c = region_addr(RegionRemote, 1602);
      sock_send_request(SL_RD_OWN, addr_c, tag);
      wait_handed_over(tag);
      wait_cycles(10);
      cat_busy_inv(line_of(addr_c), busy);
      if (!busy) fail("Inv passes a queued grant of ownership");
      hold_dat_credit = 0;
      drain("completions held for data credit");
      $display("  use-once grants and the ownership grant delivered");

      // A completion that has left keeps the line busy for an Inv until its CompAck
      compack_delay = 100;
      addr_a = region_addr(RegionRemote, 1603);
      sock_send_request(SL_RD_SHARED, addr_a, tag);
      while (sock_req[tag].active) @(posedge clk);
      cat_busy_inv(line_of(addr_a), busy);
      if (!busy) fail("Inv passes a completion that has left and is not acknowledged");
      compack_delay = 0;
      drain("sent completion");
      wait_cycles(120);
      cat_busy_inv(line_of(addr_a), busy);
      if (busy) fail("line busy for an Inv after its CompAck");
      $display("  sent completion keeps the line busy for an Inv until its CompAck");

      // A snoop waits in the link agent behind a sent completion of its line
      compack_delay = 60;
      addr_a = region_addr(RegionRemote, 1604);
      sock_send_request(SL_RD_SHARED, addr_a, tag);
      while (sock_req[tag].active) @(posedge clk);
      ise_request(SL_SNP_INV, addr_a);
      compack_delay = 0;
      drain("snoop behind a sent completion");
      $display("  snoop left only after the CompAck of its line");
      check_pool();
    end

    "sla_defer_behind_error": begin
      int refused;
      int evict;
      start(49);

      // Use up the controller's data credit, then hold it back
      hold_dat_credit = 1;
      wait_cycles(20);
      while (dut_credit[3] > 0) begin
        sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 1700 + dut_credit[3]), tag);
        while (sock_req[tag].active) @(posedge clk);
      end

      // An error line waits for data credit, and a Defer and an error Cmp
      // behind it must not
      sock_send_request(SL_RD_SHARED, region_addr(RegionNoMatch, 1710), refused);
      sock_send_request(SL_RD_OWN, region_addr(RegionRemote, 1711), tag);
      sock_send_request(SL_EVICT, region_addr(RegionFirewall, 1712), evict);
      wait_cycles(2 * int'(SL_FIRST_RSP_BOUND));
      if (sock_req[refused].got_first) fail("error line sent without data credit");
      if (!sock_req[tag].got_defer) fail("Defer waits behind an error line for data credit");
      if (sock_req[evict].active) fail("error Cmp waits behind an error line for data credit");
      $display("  Defer and error Cmp passed an error line held for data credit");
      hold_dat_credit = 0;
      drain("error line held for data credit");
      check_pool();
    end

    "sla_refused_write_bound": begin
      int refused[2];
      start(51);

      // The tracker takes no request, so a writeback waits at the head of dispatch
      rrt_ready_percent = 0;
      sock_send_request(SL_WB_MTOI, region_addr(RegionRemote, 1800), tag);
      sock_send_request(SL_WB_MTOI, region_addr(RegionNoMatch, 1801), refused[0]);
      sock_send_request(SL_WB_MTOI, region_addr(RegionLocal, 1802), refused[1]);
      wait_cycles(2 * int'(SL_FIRST_RSP_BOUND));
      if (!sock_req[tag].active) fail("writeback completed while the tracker takes nothing");
      foreach (refused[index]) begin
        if (sock_req[refused[index]].active)
          fail($sformatf("refused write of tag %0d waits behind a request in dispatch",
                         refused[index]));
      end
      $display("  refused writes completed while the tracker stalls");
      rrt_ready_percent = 100;
      drain("refused writes behind a stalled tracker");
      check_pool();
    end

    "sla_ht_writeback": begin
      start(17);
      ht_request(SL_RD_SHARED, region_addr(RegionLocal, 1));
      ht_request(SL_WB_MTOI, region_addr(RegionLocal, 2));
      ht_request(SL_WB_MTOS, region_addr(RegionLocal, 3));
      ht_request(SL_RD_OWN, region_addr(RegionLocal, 4));
      drain("home tracker requests");
      if (ht_done != 4) fail("home tracker requests incomplete");
      check_pool();
    end

    "sla_snoop": begin
      start(19);
      for (int kind = 0; kind < 3; kind++) begin
        sock_answer_kind = kind;
        ise_request(SL_SNP_DATA, region_addr(RegionRemote, 300 + kind));
        drain($sformatf("snoop answered %0d", kind));
      end
      if (ise_done != 3) fail("snoops incomplete");
      check_pool();
    end

    "sla_socket_snoop": begin
      start(21);
      // Kind 3 is RspI with the error flag, for an unknown directory lookup
      for (int kind = 0; kind < 4; kind++) begin
        ht_answer_kind = kind;
        sock_snoop(SL_SNP_DATA, region_addr(RegionLocal, 500 + kind), index);
        drain($sformatf("socket snoop answered %0d", kind));
      end
      if (sock_snoops_done != 4) fail("socket snoops incomplete");
      check_pool();
    end

    "sla_wb_cross": begin
      pa_t   addr;
      string first;
      start(25);

      // The writeback waits in the link agent for REQ credit
      hold_req_credit = 1;
      wait_cycles(10);
      while (dut_credit[0] > 0) begin
        ht_request(SL_RD_SHARED, region_addr(RegionLocal, 900 + dut_credit[0]));
        wait_cycles(10);
      end
      addr = region_addr(RegionLocal, 600);
      ht_request(SL_WB_MTOI, addr);
      wait_cycles(10);

      // The socket snoops the line and the home answers with data
      ht_answer_kind = 2;
      link_log.delete();
      sock_snoop(SL_SNP_INV, addr, index);
      wait_cycles(30);
      hold_req_credit = 0;
      drain("writeback crossing a socket snoop");
      first = "";
      foreach (link_log[entry]) begin
        if (link_log[entry].substr(0, 1) == "wb" || link_log[entry].substr(0, 3) == "snoo") begin
          first = link_log[entry];
          break;
        end
      end
      if (first.substr(0, 1) != "wb")
        fail($sformatf("snoop answer overtook the writeback: %s", first));
      $display("  writeback message ahead of the snoop data");
      check_pool();
    end

    "sla_poison": begin
      pa_t wb_addr;
      pa_t uc_addr;
      pa_t cmp_addr;
      pa_t err_cmp_addr;
      pa_t snp_addr;
      bit  err_cmp_seen;
      bit  cmp_seen;
      bit  snp_seen;
      int  wb_tag;
      int  uc_tag;
      int  count;
      bit  wb_seen;
      bit  uc_seen;
      start(31);

      // Poisoned writes from the socket, one beat each
      wb_addr = region_addr(RegionRemote, 700);
      uc_addr = region_addr(RegionUncached, 701);
      poison_wr[int'(free_tags[0])] = 2;
      sock_send_request(SL_WB_MTOI, wb_addr, wb_tag);
      poison_wr[int'(free_tags[0])] = 1;
      sock_send_request(SL_UC_WR, uc_addr, uc_tag);

      // A poisoned completion to the home tracker and a poisoned snoop answer
      cmp_addr = region_addr(RegionLocal, 702);
      snp_addr = region_addr(RegionRemote, 703);
      poison_cmp[ht_next_tag] = 1;
      ht_request(SL_RD_SHARED, cmp_addr);
      poison_snp[512]  = 3;
      sock_answer_kind = 2;
      ise_request(SL_SNP_DATA, snp_addr);

      // A completion whose second beat carries the error flag counts as poisoned
      err_cmp_addr = region_addr(RegionLocal, 706);
      error_cmp[ht_next_tag] = 2;
      ht_request(SL_RD_SHARED, err_cmp_addr);

      // Clean lines of each kind beside them
      sock_send_request(SL_WB_MTOI, region_addr(RegionRemote, 704), tag);
      ht_request(SL_RD_OWN, region_addr(RegionLocal, 705));
      drain("poisoned lines");

      // Every poisoned line logs the line of its own request or snoop
      count   = 0;
      wb_seen = 0;
      uc_seen = 0;
      cmp_seen = 0;
      err_cmp_seen = 0;
      snp_seen = 0;
      foreach (err_seen[report]) begin
        if (err_seen[report].err_class != ERR_POISON) continue;
        count++;
        if (err_seen[report].detail != '0) fail("poison from the socket logged as from the fabric");
        if (err_seen[report].addr == wb_addr) wb_seen = 1;
        else if (err_seen[report].addr == uc_addr) uc_seen = 1;
        else if (err_seen[report].addr == cmp_addr) cmp_seen = 1;
        else if (err_seen[report].addr == err_cmp_addr) err_cmp_seen = 1;
        else if (err_seen[report].addr == snp_addr) snp_seen = 1;
        else fail($sformatf("poison logged with address %h", err_seen[report].addr));
      end
      if (count != 5) fail($sformatf("%0d poisoned lines logged, 5 expected", count));
      if (!wb_seen || !uc_seen) fail("poisoned write logged without its address");
      if (!cmp_seen) fail("poisoned completion logged without the line of its request");
      if (!err_cmp_seen) fail("completion with the error flag not logged as poisoned");
      if (!snp_seen) fail("poisoned snoop answer logged without the line of its snoop");
      $display("  five poisoned lines logged with their addresses and delivered poisoned");
      check_pool();
    end

    "sla_cmp_bound": begin
      // Bursts of requests that trackers complete with Cmp, against every
      // kind of other traffic, with the socket returning credits at once
      start(33);
      check_cmp_bound = 1;
      cmp_wait_max = 0;
      for (int burst = 0; burst < 6; burst++) begin
        for (int count = 0; count < 12; count++) begin
          int pick;
          pick = $urandom_range(3);
          if (pick == 0) sock_send_request(SL_WB_MTOI, region_addr(RegionRemote, 800 + count), tag);
          else if (pick == 1)
            sock_send_request(SL_EVICT, region_addr(RegionRemote, 820 + count), tag);
          else if (pick == 2)
            sock_send_request(SL_UC_WR, region_addr(RegionUncached, 840 + count), tag);
          else sock_send_request(SL_INT_MSG, region_addr(RegionUncached, 860 + count), tag);
        end
        random_traffic(150, 30);
      end
      drain("tracker Cmp bursts");
      $display("  tracker Cmps left within %0d cycles with credit, %0d allowed", cmp_wait_max,
               CmpBound);
      check_pool();
    end

    "sla_rrt_error": begin
      int failed[3];
      start(45);

      // Reads that the tracker fails complete with poisoned beats, a writeback with an error Cmp
      failed[0] = int'(free_tags[0]);
      rrt_fail[failed[0]] = 1;
      sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 1500), tag);
      failed[1] = int'(free_tags[0]);
      rrt_fail[failed[1]] = 1;
      sock_send_request(SL_RD_OWN, region_addr(RegionRemote, 1501), tag);
      failed[2] = int'(free_tags[0]);
      rrt_fail[failed[2]] = 1;
      sock_send_request(SL_UPGRADE, region_addr(RegionRemote, 1502), tag);
      sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 1503), tag);
      drain("reads failed by the tracker");
      foreach (failed[index]) begin
        if (sock_req[failed[index]].beats != 2)
          fail($sformatf("failed read of tag %0d got %0d beats", failed[index],
                         sock_req[failed[index]].beats));
      end
      $display("  failed reads completed with two poisoned beats and acknowledged");
      rrt_fail.delete();
      check_pool();
    end

    "sla_stock_exhausted": begin
      int written;
      int waiting;
      start(35);

      // The pool grants no more RRT buffers, and writebacks use up the stock
      refuse_rrt_class = 1;
      for (int count = 0; count < 8; count++)
      sock_send_request(SL_WB_MTOI, region_addr(RegionRemote, 1000 + count), tag);
      wait_cycles(100);

      // Socket data for the home tracker still arrives
      for (int count = 0; count < 6; count++)
      ht_request(SL_RD_SHARED, region_addr(RegionLocal, 1100 + count));
      last_progress = cycle;
      while (ht_active.size() != 0) begin
        @(posedge clk);
        if (cycle - last_progress > 500)
          fail("socket data for the home tracker blocked while the RRT class is exhausted");
      end
      $display("  home tracker reads completed with the RRT class exhausted");

      // Writebacks beyond the stock wait at the socket for REQ credit
      waiting = out_req.size();
      written = 8 - waiting;
      if (written != int'(bnc_sla_pkg::SLA_STOCK))
        fail($sformatf(
             "%0d writebacks sent against %0d RRT stock buffers", written, bnc_sla_pkg::SLA_STOCK));
      if (credit_to_dut[0] != 0) fail("REQ credit offered with the RRT stock empty");
      $display("  %0d writebacks sent, %0d held at the socket for lack of REQ credit", written,
               waiting);

      // The stock refills once the pool grants again
      refuse_rrt_class = 0;
      drain("stock refilled");
      check_pool();
    end

    "sla_compack_write_held": begin
      int held_reads;
      start(39);

      // Hold every beat at the pool write port, then queue two writebacks
      // and, behind their data, the data of two home tracker reads
      hold_pool_write = 1;
      for (int count = 0; count < 2; count++)
      sock_send_request(SL_WB_MTOI, region_addr(RegionRemote, 1300 + count), tag);
      wait_cycles(20);
      for (int count = 0; count < 2; count++)
      ht_request(SL_RD_SHARED, region_addr(RegionLocal, 1400 + count));
      wait_cycles(4 * int'(SL_FIRST_RSP_BOUND));

      // Every CompAck has left although the read data is still queued
      held_reads = ht_active.size();
      if (held_reads != 2) fail($sformatf("%0d of 2 reads held behind the write beats", held_reads));
      if (socket_outstanding != 2) fail("writebacks completed while their data was held");
      for (int index = 0; index < int'(SocketTags) * 4; index++) begin
        if (ht_wait_ack[index]) fail($sformatf("CompAck for tag %0d still owed", index));
      end
      $display("  %0d reads held behind write beats, every CompAck sent, longest wait %0d cycles",
               held_reads, ack_wait_max);

      hold_pool_write = 0;
      drain("write beats released");
      check_pool();
    end

    "sla_tag_reuse": begin
      pa_t    addr_a;
      pa_t    addr_b;
      int     reused;
      longint ack_time;
      bit     busy;
      start(37);
      addr_a = region_addr(RegionRemote, 1200);
      addr_b = region_addr(RegionRemote, 1201);
      compack_delay = 150;
      sock_send_request(SL_RD_SHARED, addr_a, reused);
      while (sock_req[reused].active) @(posedge clk);

      // Hold A's CompAck and reuse its tag for a read of line B
      ack_time = out_rsp_time[out_rsp.size()-1];
      compack_delay = 100;
      sock_send_request_tag(SL_RD_SHARED, addr_b, reused);
      last_progress = cycle;
      while (sock_req[reused].active) begin
        @(posedge clk);
        if (cycle - last_progress > longint'(Watchdog)) fail("read of line B never completed");
      end
      if (cycle <= ack_time)
        fail("second completion with one tag sent before the first was acknowledged");
      $display("  completion of the reused tag waited for the first CompAck");

      // B's CompAck is held: line B is busy, line A is free
      compack_delay = 0;
      cat_busy(line_of(addr_b), busy);
      if (!busy) fail("line B not busy while its CompAck is out");
      cat_busy(line_of(addr_a), busy);
      if (busy) fail("line A still busy after its CompAck");
      $display("  line B busy and line A free");
      drain("tag reuse");
      check_pool();
    end

    "sla_uc_write": begin
      int uc_count;
      start(39);

      // UcWr carries one beat, mixed with two-beat writebacks
      uc_count = 0;
      for (int count = 0; count < 12; count++) begin
        if (count % 3 == 1) begin
          sock_send_request(SL_WB_MTOI, region_addr(RegionRemote, 1300 + count), tag);
        end else begin
          if (count == 4) poison_wr[int'(free_tags[0])] = 1;
          sock_send_request(SL_UC_WR, region_addr(RegionUncached, 1300 + count), tag);
          uc_count++;
        end
      end
      sock_send_request(SL_UC_RD, region_addr(RegionUncached, 1320), tag);
      sock_send_request(SL_UC_RD, region_addr(RegionRemote, 1321), tag);
      drain("single-beat uncached writes");
      if (completions != 14) fail($sformatf("%0d of 14 requests completed", completions));
      $display("  %0d uncached writes of one beat completed", uc_count);
      check_pool();
    end

    "sla_queue_limits": begin
      int beat_peak;
      int stock_peak;
      start(41);

      // Slow pool reads fill the beat queues, and the stock refills to the top
      read_delay = 12;
      beat_peak  = 0;
      stock_peak = 0;
      for (int step = 0; step < 600; step++) begin
        if (step % 3 == 0 && free_tags.size() > 8 && socket_outstanding < 24)
          sock_send_request((step % 2 == 0) ? SL_RD_SHARED : SL_WB_MTOI, region_addr(
                            RegionRemote, 1400 + step), tag);
        if (step % 7 == 0 && ht_active.size() < 32)
          ht_request(SL_WB_MTOS, region_addr(RegionLocal, 1400 + step));
        @(posedge clk);
        if (int'(u_dut.u_tx.u_beat.pending_count) + int'(u_dut.u_tx.u_beat.beat_count) > beat_peak)
          beat_peak = int'(u_dut.u_tx.u_beat.pending_count) + int'(u_dut.u_tx.u_beat.beat_count);
        for (int cls = 0; cls < 2; cls++) begin
          if (int'(u_dut.u_rx.u_data.u_stock.stock_count[cls]) > stock_peak)
            stock_peak = int'(u_dut.u_rx.u_data.u_stock.stock_count[cls]);
        end
      end
      drain("queue limits");
      if (beat_peak != int'(bnc_sla_pkg::SLA_BEAT_DEPTH))
        fail($sformatf("beat queues peaked at %0d of %0d", beat_peak, bnc_sla_pkg::SLA_BEAT_DEPTH));
      if (stock_peak != int'(bnc_sla_pkg::SLA_STOCK))
        fail($sformatf("stock peaked at %0d of %0d", stock_peak, bnc_sla_pkg::SLA_STOCK));
      $display("  beat queues and stock reached their depth");
      check_pool();
    end

    "sla_snoop_holds_request": begin
      pa_t snooped;
      int  other;
      sock_depth[0] = 1;
      start(45);
      hold_req_behind_snoop = 1;
      snoop_any_order = 1;

      // The socket snoops a line, and the home answers late
      snooped = region_addr(RegionLocal, 1500);
      snoop_delay = 150;
      sock_snoop(SL_SNP_INV, snooped, index);
      wait_cycles(20);
      snoop_delay = -1;

      // A home read of that line takes the socket's only REQ buffer, which
      // the socket keeps until its snoop is answered
      ht_request(SL_RD_SHARED, snooped);
      wait_cycles(20);
      if (held_req_line.size() != 1) fail("socket did not keep the home read behind its snoop");

      // A home writeback of another line waits for REQ credit, and a second
      // socket snoop must not wait behind it
      ht_request(SL_WB_MTOS, region_addr(RegionLocal, 1501));
      wait_cycles(10);
      sock_snoop(SL_SNP_DATA, region_addr(RegionLocal, 1502), other);
      wait_snoop_answer(other, 100, "answer behind a writeback without REQ credit");
      wait_snoop_answer(index, 400, "answer to the snoop that holds the REQ buffer");
      $display("  socket snoops answered with the only REQ buffer held");
      drain("home requests behind a held REQ buffer");
      check_pool();
    end

    "sla_answer_passes_answer": begin
      pa_t written;
      pa_t snooped;
      int  held_index;
      int  wb_tag;
      sock_depth[0] = 1;
      start(47);
      hold_req_behind_snoop = 1;
      snoop_any_order = 1;

      // The socket keeps a home read behind its own late-answered snoop
      snooped = region_addr(RegionLocal, 1600);
      snoop_delay = 200;
      sock_snoop(SL_SNP_INV, snooped, held_index);
      wait_cycles(20);
      snoop_delay = -1;
      ht_request(SL_RD_SHARED, snooped);
      wait_cycles(20);

      // A home writeback waits for REQ credit when the socket snoops its line
      written = region_addr(RegionLocal, 1601);
      ht_request(SL_WB_MTOI, written);
      wb_tag = ht_tag_of(written);
      wait_cycles(10);
      link_log.delete();
      sock_snoop(SL_SNP_INV, written, index);

      // The answer for the written line waits for the writeback, and the
      // later answer that frees the REQ buffer passes it
      wait_cycles(60);
      if (!sock_snoop_active[index]) fail("snoop answer left ahead of the writeback of its line");
      wait_snoop_answer(held_index, 300, "answer behind an answer that waits for a writeback");
      wait_snoop_answer(index, 200, "answer behind its writeback");
      drain("answers around a held writeback");
      if (log_index("wb", wb_tag) < 0) fail("writeback never reached the socket");
      if (log_index("answer", int'(SnoopTagBase) + index) >= 0
          && log_index("answer", int'(SnoopTagBase) + index) < log_index("wb", wb_tag))
        fail("snoop answer overtook the writeback of its line");
      if (log_index("snoopdata", int'(SnoopTagBase) + index) >= 0
          && log_index("snoopdata", int'(SnoopTagBase) + index) < log_index("wb", wb_tag))
        fail("snoop data overtook the writeback of its line");
      $display("  writeback ahead of its line's answer, later answer passed both");
      check_pool();
    end

    "sla_cmp_behind_reads": begin
      int reads[2];
      int others[4];
      sl_op_e kinds[4] = '{SL_INT_MSG, SL_UC_WR, SL_WB_MTOI, SL_EVICT};
      start(49);

      // Reads wait at the remote tracker, as with every request entry busy.
      // The knob feeds the tracker's ready directly, so it changes between edges.
      @(negedge clk);
      rrt_refuse_reads = 1;
      for (int read = 0; read < 2; read++)
        sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 1700 + read), reads[read]);
      wait_cycles(10);

      // Requests answered by Cmp alone pass them in dispatch
      for (int other = 0; other < 4; other++) begin
        sock_send_request(kinds[other], region_addr(
                          (other < 2) ? RegionUncached : RegionRemote, 1710 + other), others[other]);
      end
      wait_cycles(120);
      foreach (others[other]) begin
        if (sock_req[others[other]].active)
          fail($sformatf("request of opcode %0d waited in dispatch behind reads", kinds[other]));
      end
      foreach (reads[read]) if (!sock_req[reads[read]].got_defer) fail("read got no Defer");
      $display("  IntMsg, UcWr, WbMtoI and Evict completed behind waiting reads");
      @(negedge clk);
      rrt_refuse_reads = 0;
      drain("reads after the tracker takes them");
      check_pool();
    end

    "sla_use_once_offer": begin
      start(51);

      // Evict Cmps fill the Cmp queues while the socket holds RSP credit, so
      // that shared grants stay offered, and an Inv turns an offered shared
      // grant into a use-once grant
      hold_dat_credit = 1;
      hold_rsp_credit = 1;
      for (int evict = 0; evict < 24 && (rrt_cmp.ready || rrt_presenting); evict++) begin
        sock_send_request(SL_EVICT, region_addr(RegionRemote, 1840 + evict), tag);
        wait_cycles(30);
      end
      if (rrt_cmp.ready || rrt_presenting) fail("Evict Cmps did not fill the Cmp queues");
      flip_use_once = 1;
      use_once_flips = 0;
      for (int read = 0; read < 24; read++)
        sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 1800 + read), tag);
      wait_cycles(300);
      hold_dat_credit = 0;
      hold_rsp_credit = 0;
      drain("use-once grants changed while offered");
      flip_use_once = 0;
      if (use_once_flips == 0) fail("no offered grant was changed to use-once");
      $display("  %0d offered grants changed to use-once", use_once_flips);
      check_pool();
    end

    "sla_rsp_one_credit": begin
      int seeds[$];

      // Run the default stimulus seeds, or the one chosen with +stim=N
      if ($value$plusargs("stim=%d", seed)) seeds = '{seed};
      else seeds = '{53, 2, 3, 4, 6, 7, 10, 29};
      foreach (seeds[index]) begin
        sock_depth[2] = 1;
        start(seeds[index]);

        // The socket has one RSP buffer and frees it up to 20 cycles late. A
        // tracker Cmp is held to the first-response bound from its offer.
        rsp_hold_max = 20;
        check_cmp_bound = 1;
        cmp_bound = int'(SL_FIRST_RSP_BOUND);
        random_traffic(4000, 50);
        drain($sformatf("random traffic with one late RSP credit, stimulus %0d", seeds[index]));
        check_pool();
      end
    end

    "sla_cmp_behind_data": begin
      sock_depth[3] = 2;
      start(57);

      // The socket has two DAT buffers and frees each up to 20 cycles late, so
      // deferred data piles up in the link agent while remote-tracker Cmps
      // come between the lines
      dat_hold_max = 20;
      check_cmp_bound = 1;
      cmp_bound = int'(SL_FIRST_RSP_BOUND);
      cmp_wait_max = 0;
      for (int round = 0; round < 24; round++) begin
        while (free_tags.size() < 12) wait_cycles(1);
        for (int read = 0; read < 3; read++)
          sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 1900 + 4 * round + read), tag);
        sock_send_request((round % 2 == 0) ? SL_WB_MTOI : SL_EVICT, region_addr(
                          RegionRemote, 1900 + 4 * round + 3), tag);
        random_traffic(40, 30);
      end
      drain("tracker Cmps between lines short of DAT credit");
      $display("  tracker Cmps left within %0d cycles with RSP credit, %0d allowed", cmp_wait_max,
               cmp_bound);
      check_pool();
    end

    "sla_credit_hold": begin
      start(43);

      // Random traffic with backpressure on every side
      ready_percent = 80;
      grant_percent = 80;
      credit_hold   = 2;
      random_traffic(3000, 50);
      drain("random traffic with backpressure");
      check_pool();

      // First responses keep their bound while the socket holds data credit
      // and while the tracker takes no request
      hold_dat_credit = 1;
      random_traffic(400, 50);
      hold_dat_credit = 0;
      $display("  socket DAT credits withheld");
      random_traffic(200, 50);
      rrt_ready_percent = 0;
      random_traffic(400, 50);
      rrt_ready_percent = 100;
      $display("  remote tracker stalled");
      drain("first responses with data credit held and the tracker stalled");
      check_pool();
    end

    "sla_posted_behind_write": posted_behind_write(SL_UC_WR, SL_INT_MSG);

    "sla_evict_behind_writeback": posted_behind_write(SL_WB_MTOI, SL_EVICT);

    "sla_reset": begin
      start(27);
      random_traffic(400, 70);
      $display("  reset in mid-traffic at cycle %0d", cycle);
      apply_reset(3, 1'b1);

      // A request in the first cycle after reset waits for its credit
      sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 55), tag);
      @(posedge clk);
      if (sl_tx_valid) fail("flit sent in the first cycle after reset");
      drain("first request after reset");
      random_traffic(400, 70);
      drain("traffic after reset");
      check_pool();
    end

    default: begin
      int logged;
      start(seed);
      ready_percent = 80;
      grant_percent = 80;
      credit_hold = 2;
      write_poison_percent = 10;
      random_traffic(4000, 50);
      drain("random traffic");
      check_pool();

      // Each poisoned write is logged once, and a report names one of them
      logged = 0;
      foreach (err_seen[report]) begin
        if (err_seen[report].err_class != ERR_POISON) continue;
        logged++;
        if (!(err_seen[report].addr inside {poisoned_writes}))
          fail($sformatf("poison logged for address %h, which had no poisoned write",
                         err_seen[report].addr));
      end
      if (logged != poisoned_writes.size())
        fail($sformatf("%0d poison reports for %0d poisoned writes", logged, poisoned_writes.size()));
      $display("  %0d poisoned writes logged", logged);
    end
  endcase
endtask

// Cycle watchdog for the whole run
initial begin
  #(10 * 200000);
  fail("run did not finish");
end
