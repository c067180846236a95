// Remote request tracker test cases, included by tb_rrt

bit trace_on = 0;
initial trace_on = $test$plusargs("trace");

// Record an Inv from another writer once the probe is answered
function automatic void inv_applied(input int line);
  if (trace_on)
    $display("%0d inv line %0d mem %0d -> %0d", cycle, line, mem_version[line], next_version);
  mem_version[line] = next_version++;
  min_version[line] = mem_version[line];
  sharer[line] = 1'b0;
  snoop_pending[line] = 1'b1;
endfunction

task automatic expect_result(input logic [2:0] got, input logic [2:0] want, input string what);
  if (got != want) fail($sformatf("%s: probe result %0d, expected %0d", what, got, want));
endtask

task automatic expect_quiet(input int line, input int cycles, input string what);
  wait_cycles(cycles);
  if (pkt_seen(line)) fail($sformatf("%s: request sent for line %0d", what, line));
endtask

task automatic case_merge();
  sl_tag_t tags[3];
  cmp_rec_t c;
  pkt_t p;
  lb_id_t buffer;
  int last = 0;
  $display("case merge: three reads of one line from different tags");
  auto_home = 0;
  for (int i = 0; i < 3; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, 1, tags[i]);
  end
  wait_pkt(F_RD_SHARED, 1, p);
  // The packet waits for the early lookup, which left two cycles ahead of the request
  if (first_pkt_cycle - first_req_cycle > RLD_LATENCY + 2) begin
    fail($sformatf(
         "unloaded read took %0d cycles from request to packet", first_pkt_cycle - first_req_cycle
         ));
  end
  $display("  request to packet: %0d cycles", first_pkt_cycle - first_req_cycle);
  expect_quiet(1, 40, "merge");
  respond(F_DATA_S, p);
  for (int i = 0; i < 3; i++) begin
    wait_cmp(tags[i], c);
    if (c.state != MESI_S || !c.has_data) fail("merged read not granted S with data");
    if (i == 0) buffer = c.buffer;
    if (c.buffer != buffer) fail("merged reads answered from different buffers");
    if (!c.keep) last++;
  end
  if (last != 1) fail($sformatf("%0d completions release the buffer, expected 1", last));
  if (reads_sent != 1) fail("merged reads sent more than one request");
endtask

task automatic case_park();
  sl_tag_t tag = new_tag();
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int accepted;
  $display("case park: forward before the grant is released once the link agent takes the deferred response");
  auto_home = 0;
  sock_issue(SL_RD_OWN, 2, tag);
  wait_pkt(F_RD_OWN, 2, p);
  send_probe(F_FWD_RD_OWN, 2, result, buffer);
  expect_result(result, PROBE_PARKED, "forward before grant");
  wait_cycles(20);
  if (releases.size() != 0) fail("parked forward released before the grant");
  accepted = cmp_accepted;
  respond(F_DATA_M, p);
  while (cmp_accepted == accepted) begin
    if (releases.size() != 0) fail("parked forward released before the link agent took the deferred response");
    @(posedge clk);
  end
  wait_cmp(tag, c);
  if (c.state != MESI_M) fail("RdOwn not granted M");
  wait_cycles(20);
  if (releases.size() != 1) fail("parked forward not released");
  if (releases[0].opcode != F_FWD_RD_OWN || releases[0].req_node != OTHER ||
      releases[0].req_txn != 8'd42 || releases[0].home_txn != 8'd9 ||
      line_of(
          releases[0].addr
      ) != line_n(
          2
      )) begin
    fail("released forward differs from the parked one");
  end
  sock_state[2] = SK_I;
endtask

task automatic case_use_once();
  sl_tag_t tag = new_tag();
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  $display("case use-once: Inv before the grant");
  auto_home = 0;
  sock_issue(SL_RD_SHARED, 3, tag);
  wait_pkt(F_RD_SHARED, 3, p);
  version = mem_version[3];
  send_probe(F_INV, 3, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv before grant");
  inv_applied(3);
  respond(F_DATA_S, p, 0, 0, version);
  wait_cmp(tag, c);
  if (c.state != MESI_I || !c.has_data) fail("read after Inv not granted use-once I");
  wait_cycles(40);
  if (rld_holds(3)) fail("directory keeps a use-once line");
endtask

// Two reads of one line, the first without an early lookup, merge and an Inv
// makes both grants use-once. The first read takes over the second read's
// lookup by its line, so the way the lookup installed is its own.
task automatic case_merge_look_use_once();
  sl_tag_t first = new_tag();
  sl_tag_t second = new_tag();
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  $display("case merge-look-use-once: two reads, the first without a lookup, then an Inv");
  auto_home = 0;
  // Keep the port ready, so that the second read's lookup is issued
  rld_steady = 1;
  skip_next_look = 1;

  // Keep the directory port ready, because a lookup that finds it busy is
  // dropped and the case needs the second read's lookup
  rld_steady = 1;
  sock_issue(SL_RD_SHARED, 2, first);
  sock_issue(SL_RD_SHARED, 2, second);
  wait_pkt(F_RD_SHARED, 2, p);
  rld_steady = 0;
  if (!look_installed[2])
    fail("merge-look-use-once: the second read's lookup did not install the way");
  version = mem_version[2];
  send_probe(F_INV, 2, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv of the merged reads");
  inv_applied(2);
  respond(F_DATA_S, p, 0, 0, version);
  wait_cmp(first, c);
  if (c.state != MESI_I) fail("first read after Inv not granted use-once I");
  wait_cmp(second, c);
  if (c.state != MESI_I) fail("merged read after Inv not granted use-once I");
  if (reads_sent != 1) fail("merge-look-use-once: the second read was not merged");
  wait_cycles(40);
  if (rld_holds(2)) fail("directory keeps the way of a line granted only use-once");
endtask

// The first read resolves while the directory port is held, so its own
// allocation waits for the bubble. The second read's lookup is issued after
// that resolve, so the first read cannot take it over, and installs the way
// at I before the first read's allocation hits it. The second read merges,
// and an Inv makes both grants use-once.
task automatic case_late_look_use_once();
  sl_tag_t first = new_tag();
  sl_tag_t second = new_tag();
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  int limit = 200;
  $display("case late-look-use-once: merged read's lookup after the first read resolved");
  auto_home = 0;
  skip_next_look = 1;
  rld_stall = 1;
  rld_steady = 1;
  sock_issue(SL_RD_SHARED, 6, first);
  while (open_cycle[6] < 0 && limit > 0) begin
    @(posedge clk);
    limit--;
  end
  if (open_cycle[6] < 0) fail("late-look-use-once: the first read never resolved");

  // Open the port in the cycle the second read's lookup is presented
  rld_stall = 0;
  sock_issue(SL_RD_SHARED, 6, second);
  wait_pkt(F_RD_SHARED, 6, p);
  rld_steady = 0;
  if (!look_installed[6])
    fail("late-look-use-once: the second read's lookup did not install the way");
  if (look_cycle[6] <= open_cycle[6])
    fail($sformatf("late-look-use-once: lookup at cycle %0d, not after the resolve at %0d",
                   look_cycle[6], open_cycle[6]));
  if (!alloc_hit_empty[6])
    fail("late-look-use-once: the first read's allocation did not hit the way at I");
  $display("  resolve at %0d, lookup at %0d, allocation hit the way at I", open_cycle[6],
           look_cycle[6]);

  // Make both grants use-once
  version = mem_version[6];
  send_probe(F_INV, 6, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv of the merged reads");
  inv_applied(6);
  respond(F_DATA_S, p, 0, 0, version);
  wait_cmp(first, c);
  if (c.state != MESI_I) fail("first read after Inv not granted use-once I");
  wait_cmp(second, c);
  if (c.state != MESI_I) fail("merged read after Inv not granted use-once I");
  if (reads_sent != 1) fail("late-look-use-once: the second read was not merged");
  wait_cycles(40);
  if (rld_holds(6)) fail("directory keeps the way of a line granted only use-once");
endtask

task automatic case_inv_after_data();
  sl_tag_t tag = new_tag();
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  $display("case inv-after-data: Inv after DataS before the deferred response");
  auto_home = 0;
  cmp_hold  = 1;
  sock_issue(SL_RD_SHARED, 4, tag);
  wait_pkt(F_RD_SHARED, 4, p);
  version = mem_version[4];
  respond(F_DATA_S, p, 0, 0, version);
  wait_cycles(30);
  send_probe(F_INV, 4, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv after data");
  inv_applied(4);
  cmp_hold = 0;
  wait_cmp(tag, c);
  if (c.state != MESI_I) fail("deferred response after Inv not use-once");
endtask

task automatic case_no_merge_after_inv();
  sl_tag_t first = new_tag();
  sl_tag_t second = new_tag();
  cmp_rec_t c;
  pkt_t p;
  pkt_t p2;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  $display("case no-merge: a read after the Inv is not merged");
  auto_home = 0;
  sock_issue(SL_RD_SHARED, 5, first);
  wait_pkt(F_RD_SHARED, 5, p);
  version = mem_version[5];
  send_probe(F_INV, 5, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv before merge");
  inv_applied(5);
  sock_issue(SL_RD_SHARED, 5, second);
  expect_quiet(5, 40, "read behind an Inv'd entry");
  respond(F_DATA_S, p, 0, 0, version);
  wait_cmp(first, c);
  if (c.state != MESI_I) fail("first read not use-once");
  wait_pkt(F_RD_SHARED, 5, p2);
  respond(F_DATA_S, p2);
  wait_cmp(second, c);
  if (c.state != MESI_S || buffer_version[c.buffer] != mem_version[5]) begin
    fail("read after Inv did not get the new data");
  end
endtask

// A use-once read ends while reads of its line stream through the resolve
// stage one a cycle. Its free needs a resolve cycle on another line, so the
// starved bubble work must hold the stream back within a few cycles.
task automatic case_release_in_stream();
  int line = 15;
  int stream = 30;
  sl_tag_t first = new_tag();
  sl_tag_t tags[$];
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  int head;
  int done_cycle = -1;
  int free_cycle = -1;
  int queued_at_free = 0;
  $display("case release-in-stream: a use-once entry is freed while reads of its line arrive every cycle");
  auto_home = 0;
  sock_issue(SL_RD_SHARED, line, first);
  wait_pkt(F_RD_SHARED, line, p);
  head = int'(p.hdr.req_txn);
  version = mem_version[line];
  send_probe(F_INV, line, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv before the grant");
  inv_applied(line);

  // Hold the use-once completion until the stream runs
  cmp_hold = 1;
  respond(F_DATA_S, p, 0, 0, version);
  wait_cycles(20);
  req_steady = 1;
  for (int i = 0; i < stream; i++) begin
    tags.push_back(new_tag());
    sock_issue(SL_RD_SHARED, line, tags[i]);
  end
  while (req_queue.size() > stream - 2) @(posedge clk);
  cmp_hold = 0;

  // Time the head entry from its last step to its free
  for (int i = 0; i < 200 && free_cycle < 0; i++) begin
    @(negedge clk);
    if (done_cycle < 0 && u_dut.state_q[head] == bnc_rrt_pkg::ST_DONE) done_cycle = cycle;
    if (done_cycle >= 0 && !u_dut.valid_q[head]) begin
      free_cycle = cycle;
      queued_at_free = req_queue.size();
    end
  end
  req_steady = 0;
  if (done_cycle < 0 || free_cycle < 0) fail("release-in-stream: the head entry was not freed");
  if (queued_at_free == 0) fail("release-in-stream: the stream ended before the head entry was freed");
  $display("  freed %0d cycles after its last step, with %0d reads still queued",
           free_cycle - done_cycle, queued_at_free);
  if (free_cycle - done_cycle > 8)
    fail($sformatf("release-in-stream: the head entry waited %0d cycles behind reads of its line",
                   free_cycle - done_cycle));

  // Let the stand-in home answer the reads that follow
  auto_home = 1;
  wait_cmp(first, c);
  if (c.state != MESI_I) fail("release-in-stream: read after the Inv not granted use-once I");
  foreach (tags[i]) begin
    wait_cmp(tags[i], c);
    if (c.state != MESI_S) fail("release-in-stream: read of the stream not granted S");
  end
endtask

// A read waits behind its line's writeback entry, so its own early lookup
// installs the way at I and nobody takes the lookup over. Once promoted, the
// read's allocation finds that way, which no entry ahead of it granted, and
// an Inv then makes the read use-once. The read must take the way as its
// own and remove it.
task automatic case_use_once_behind_wb();
  int line = 16;
  sl_tag_t wb_tag;
  sl_tag_t rd_tag;
  cmp_rec_t c;
  pkt_t put;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  $display("case use-once-behind-wb: a read behind a writeback, with its lookup's way, ends use-once");
  establish(line, SL_RD_OWN);
  auto_home = 0;
  rld_steady = 1;
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, line, wb_tag);
  wait_pkt(F_PUTM, line, put);
  wait_cmp(wb_tag, c);
  wait_cycles(20);
  if (rld_holds(line)) fail("use-once-behind-wb: the writeback left its way in the directory");

  look_installed[line] = 1'b0;
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, line, rd_tag);
  expect_quiet(line, 40, "read behind a writeback");
  if (!look_installed[line]) fail("use-once-behind-wb: the read's lookup did not install the way");
  respond(F_WB_ACK, put);
  wait_pkt(F_RD_SHARED, line, p);
  version = mem_version[line];
  send_probe(F_INV, line, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv before the grant");
  inv_applied(line);
  respond(F_DATA_S, p, 0, 0, version);
  wait_cmp(rd_tag, c);
  if (c.state != MESI_I) fail("use-once-behind-wb: read after the Inv not granted use-once I");
  wait_cycles(40);
  if (rld_holds(line)) fail("use-once-behind-wb: directory keeps a way of a line granted only use-once");
endtask

task automatic case_upgrade_inv();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  $display("case upgrade-inv: Upgrade that took an Inv goes as RdOwn and gets data");
  establish(6, SL_RD_SHARED);
  auto_home = 0;
  rld_stall = 1;
  tag = new_tag();
  sock_issue(SL_UPGRADE, 6, tag);
  wait_cycles(12);
  send_probe(F_INV, 6, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv before Upgrade sent");
  inv_applied(6);
  rld_stall = 0;
  wait_pkt(F_RD_OWN, 6, p);
  respond(F_DATA_M, p);
  wait_cmp(tag, c);
  if (c.state != MESI_M || !c.has_data) fail("Upgrade after Inv not completed with data");

  $display("case upgrade-inv: Inv after the Upgrade is sent, home answers with data");
  establish(7, SL_RD_SHARED);
  auto_home = 0;
  tag = new_tag();
  sock_issue(SL_UPGRADE, 7, tag);
  wait_pkt(F_UPGRADE, 7, p);
  send_probe(F_INV, 7, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv after Upgrade sent");
  inv_applied(7);
  respond(F_DATA_M, p);
  wait_cmp(tag, c);
  if (c.state != MESI_M || !c.has_data) fail("Upgrade with DataM not completed with data");
endtask

task automatic case_upgrade_miss();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  int w;
  $display("case upgrade-miss: Upgrade whose line misses in the directory goes as RdOwn");
  establish(8, SL_RD_SHARED);
  wait_cycles(20);
  w = rld_find(line_n(8));
  if (w < 0) fail("established line missing from the directory");
  rld_row[set_of(line_n(8))][w].valid = 1'b0;
  auto_home = 0;
  tag = new_tag();
  sock_issue(SL_UPGRADE, 8, tag);
  wait_pkt(F_RD_OWN, 8, p);
  respond(F_DATA_M, p);
  wait_cmp(tag, c);
  if (c.state != MESI_M) fail("Upgrade sent as RdOwn not granted M");
endtask

// The snoop engine finishes an Inv of a shared line, leaving its way at I,
// before the socket's Upgrade of the line reaches the tracker. That is the
// order of an Upgrade that the socket sent ahead of the snoop and that the
// link agent held. The Upgrade must go as RdOwn, with an early lookup, without
// one, and with a lookup whose answer arrives once the entry is open and sends
// the request straight from the answer.
task automatic case_late_upgrade();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int w;
  for (int variant = 0; variant < 3; variant++) begin
    int line = (variant == 2) ? 33 : 11 + variant;
    int fast_before;
    if (variant == 0) $display("case late-upgrade: Upgrade after the snoop engine's Inv, with a lookup");
    else if (variant == 1) $display("case late-upgrade: Upgrade after the snoop engine's Inv, without a lookup");
    else $display("case late-upgrade: Upgrade after the snoop engine's Inv, sent from the lookup's answer");
    establish(line, SL_RD_SHARED);
    wait_cycles(20);
    w = rld_find(line_n(line));
    if (w < 0) fail("late-upgrade: established line missing from the directory");
    auto_home = 0;

    // Take the Inv in the snoop engine and apply its directory update
    send_probe(F_INV, line, result, buffer);
    expect_result(result, PROBE_MISS, "Inv of a line with no entry");
    inv_applied(line);
    wait_cycles(4);
    rld_row[set_of(line_n(line))][w].state[1:0] = RLD_INVALID;
    snooped_out[line] = 1'b1;
    if (sock_state[line] != SK_I) fail("late-upgrade: Inv did not reach the socket");

    tag = new_tag();
    if (variant == 1) skip_next_look = 1;

    // Hold the lookup's answer until the Upgrade has its entry. The directory
    // port is kept ready so that the lookup is not dropped for a busy port.
    if (variant == 2) begin
      rld_steady = 1;
      rld_rsp_hold <= 1'b1;
    end
    fast_before = fast_sends;
    sock_issue(SL_UPGRADE, line, tag);
    if (variant == 2) begin
      wait_cycles(20);
      if (req_queue.size() != 0) fail("late-upgrade: Upgrade not taken while the lookup is held");
      if (pkt_seen(line)) fail("late-upgrade: request sent before the lookup answered");
      rld_rsp_hold <= 1'b0;
      rld_steady = 0;
    end
    wait_pkt(F_RD_OWN, line, p);
    if ((variant == 2) && (fast_sends == fast_before))
      fail("late-upgrade: request not sent straight from the lookup's answer");
    respond(F_DATA_M, p);
    wait_cmp(tag, c);
    if (c.state != MESI_M || !c.has_data) fail("late Upgrade not completed M with data");
    snooped_out[line] = 1'b0;
  end
endtask

// As late-upgrade, but the link agent holds the Upgrade until its early
// lookup has been answered, so the request is sent from the resolve stage
// with the answer the lookup kept. The lookup hits the way at I, which is no
// copy to upgrade, and the Upgrade must go as RdOwn.
task automatic case_upgrade_look_empty();
  int line = 13;
  int look_before;
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int w;
  $display("case upgrade-look-empty: Upgrade whose lookup, answered before the resolve, hits a way at I");
  establish(line, SL_RD_SHARED);
  wait_cycles(20);
  w = rld_find(line_n(line));
  if (w < 0) fail("upgrade-look-empty: established line missing from the directory");
  auto_home = 0;

  // Take the Inv in the snoop engine and apply its directory update
  send_probe(F_INV, line, result, buffer);
  expect_result(result, PROBE_MISS, "Inv of a line with no entry");
  inv_applied(line);
  wait_cycles(4);
  rld_row[set_of(line_n(line))][w].state[1:0] = RLD_INVALID;
  snooped_out[line] = 1'b1;
  if (sock_state[line] != SK_I) fail("upgrade-look-empty: Inv did not reach the socket");

  // Let the lookup go and be answered while the request is held back
  rld_steady = 1;
  req_hold = 1;
  look_before = look_cycle[line];
  tag = new_tag();
  sock_issue(SL_UPGRADE, line, tag);
  wait_cycles(20);
  if (look_cycle[line] == look_before) fail("upgrade-look-empty: no lookup issued");
  if (rld_rsp_q.size() != 0) fail("upgrade-look-empty: lookup not answered while the request was held");
  if (pkt_seen(line)) fail("upgrade-look-empty: request sent while the link agent held it");
  req_hold = 0;
  wait_cycles(30);
  if (fab_log.size() != 1) fail("upgrade-look-empty: no single request sent");
  p = fab_log.pop_front();
  if (p.hdr.opcode != F_RD_OWN)
    fail($sformatf("upgrade-look-empty: Upgrade of a way at I sent as %s, not RdOwn", p.hdr.opcode.name()));
  respond(F_DATA_M, p);
  wait_cmp(tag, c);
  if (c.state != MESI_M || !c.has_data) fail("upgrade-look-empty: Upgrade not completed M with data");
  snooped_out[line] = 1'b0;
endtask

// The Upgrade's early lookup hits the line in S. The snoop engine then
// takes an Inv, snoops the socket and leaves the way at I before the
// Upgrade reaches the tracker, as when the link agent holds the request.
// The lookup's answer is not made stale by that update, so the request may
// go as Upgrade. The home no longer lists the node and answers with data.
task automatic case_upgrade_after_look_inv();
  int line = 14;
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int w;
  $display("case upgrade-after-look-inv: Upgrade whose lookup hit S before the snoop engine's Inv");
  establish(line, SL_RD_SHARED);
  wait_cycles(20);
  w = rld_find(line_n(line));
  if (w < 0) fail("upgrade-after-look-inv: established line missing from the directory");
  auto_home = 0;
  rld_steady = 1;

  // Let the lookup go and keep the request back
  req_hold = 1;
  tag = new_tag();
  sock_issue(SL_UPGRADE, line, tag);
  wait_cycles(20);
  if (look_cycle[line] < 0) fail("upgrade-after-look-inv: no lookup issued");

  // The snoop engine's Inv finds no entry and snoops the socket's copy
  send_probe(F_INV, line, result, buffer);
  expect_result(result, PROBE_MISS, "Inv ahead of the Upgrade's request");
  inv_applied(line);
  wait_cycles(4);
  rld_row[set_of(line_n(line))][w].state[1:0] = RLD_INVALID;
  wait_cycles(10);
  if (sock_state[line] != SK_I) fail("upgrade-after-look-inv: Inv did not reach the socket");

  req_hold = 0;
  wait_cycles(30);
  if (fab_log.size() != 1) fail("upgrade-after-look-inv: no single request sent");
  p = fab_log.pop_front();
  if (!(p.hdr.opcode inside {F_UPGRADE, F_RD_OWN}))
    fail($sformatf("upgrade-after-look-inv: sent as %s", p.hdr.opcode.name()));
  $display("  sent as %s", p.hdr.opcode.name());

  // The home removed the node with the Inv, so it answers with data
  respond(F_DATA_M, p);
  wait_cmp(tag, c);
  if (c.state != MESI_M || !c.has_data) fail("upgrade-after-look-inv: Upgrade not completed M with data");
endtask

// The first read installs its line's way through its lookup and is granted
// S. A second read arrives once the first has its data, waits behind it and
// takes the way over without an update. The home refuses the second read,
// so the socket keeps the first read's S, and the way must say so.
task automatic case_error_behind_grant();
  int line = 18;
  sl_tag_t first = new_tag();
  sl_tag_t second = new_tag();
  cmp_rec_t c;
  pkt_t p;
  pkt_t p2;
  int w;
  $display("case error-behind-grant: a refused read behind a granted one leaves the way at S");
  auto_home = 0;
  rld_steady = 1;
  sock_issue(SL_RD_SHARED, line, first);
  wait_pkt(F_RD_SHARED, line, p);
  if (!look_installed[line]) fail("error-behind-grant: the first read's lookup did not install the way");

  // Hold the first completion, so that the second read links behind it
  cmp_hold = 1;
  respond(F_DATA_S, p);
  wait_cycles(20);
  sock_issue(SL_RD_SHARED, line, second);
  expect_quiet(line, 30, "read behind a granted read");
  cmp_hold = 0;
  wait_cmp(first, c);
  if (c.state != MESI_S) fail("error-behind-grant: first read not granted S");

  wait_pkt(F_RD_SHARED, line, p2);
  respond(F_ERR_RSP, p2);
  err_sent[line]++;
  wait_cmp(second, c);
  if (!c.error) fail("error-behind-grant: refused read not completed with an error");
  wait_cycles(40);
  if (sock_state[line] != SK_S) fail("error-behind-grant: the socket lost the first grant");
  w = rld_find(line_n(line));
  if (w < 0) fail("error-behind-grant: no way for a line the socket holds");
  if (rld_row[set_of(line_n(line))][w].state[1:0] != RLD_SHARED)
    fail($sformatf("error-behind-grant: the way of a line the socket holds in S is at %0d",
                   rld_row[set_of(line_n(line))][w].state[1:0]));
endtask

// As error-behind-grant, but an Inv reaches the second read before its data.
// The Inv's snoop takes the first read's S, the second read is granted
// use-once, and the way it took over must leave the directory.
task automatic case_inv_behind_grant();
  int line = 19;
  sl_tag_t first = new_tag();
  sl_tag_t second = new_tag();
  cmp_rec_t c;
  pkt_t p;
  pkt_t p2;
  logic [2:0] result;
  lb_id_t buffer;
  $display("case inv-behind-grant: a use-once read behind a granted one removes the way");
  auto_home = 0;
  rld_steady = 1;
  sock_issue(SL_RD_SHARED, line, first);
  wait_pkt(F_RD_SHARED, line, p);
  if (!look_installed[line]) fail("inv-behind-grant: the first read's lookup did not install the way");

  // Hold the first completion, so that the second read links behind it
  cmp_hold = 1;
  respond(F_DATA_S, p);
  wait_cycles(20);
  sock_issue(SL_RD_SHARED, line, second);
  expect_quiet(line, 30, "read behind a granted read");
  cmp_hold = 0;
  wait_cmp(first, c);
  if (c.state != MESI_S) fail("inv-behind-grant: first read not granted S");

  // Invalidate before the second read's data
  wait_pkt(F_RD_SHARED, line, p2);
  send_probe(F_INV, line, result, buffer);
  expect_result(result, PROBE_INV_MARKED, "Inv behind a granted read");
  inv_applied(line);
  respond(F_DATA_S, p2);
  wait_cmp(second, c);
  if (c.state != MESI_I || !c.has_data) fail("inv-behind-grant: read after the Inv not granted use-once I");
  wait_cycles(40);
  if (sock_state[line] != SK_I) fail("inv-behind-grant: the socket kept a copy after the Inv");
  if (rld_holds(line)) fail("inv-behind-grant: the directory keeps the way of a line the socket gave up");
endtask

// A read waits behind its line's writeback entry, installs the way with its
// own early lookup and is refused by the home. The socket holds nothing, so
// the read must remove the way it installed.
task automatic case_error_behind_wb();
  int line = 17;
  sl_tag_t wb_tag;
  sl_tag_t rd_tag;
  cmp_rec_t c;
  pkt_t put;
  pkt_t p;
  $display("case error-behind-wb: a refused read behind a writeback removes the way it installed");
  establish(line, SL_RD_OWN);
  auto_home = 0;
  rld_steady = 1;
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, line, wb_tag);
  wait_pkt(F_PUTM, line, put);
  wait_cmp(wb_tag, c);
  wait_cycles(20);
  if (rld_holds(line)) fail("error-behind-wb: the writeback left its way in the directory");

  look_installed[line] = 1'b0;
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, line, rd_tag);
  expect_quiet(line, 40, "read behind a writeback");
  if (!look_installed[line]) fail("error-behind-wb: the read's lookup did not install the way");
  respond(F_WB_ACK, put);
  wait_pkt(F_RD_SHARED, line, p);
  respond(F_ERR_RSP, p);
  err_sent[line]++;
  wait_cmp(rd_tag, c);
  if (!c.error) fail("error-behind-wb: refused read not completed with an error");
  wait_cycles(40);
  if (sock_state[line] != SK_I) fail("error-behind-wb: the socket holds a line it wrote back");
  if (rld_holds(line)) fail("error-behind-wb: the directory keeps the way of a refused read");
endtask

// Two reads of one line merge into one entry, whose lookup installs the way.
// The first read's grant reaches the socket while the second's completion is
// held, and the socket's Upgrade of its new S copy waits behind the entry
// and takes the way over without an update. The home refuses the Upgrade.
// The socket keeps its S copy, so the way must end at S.
task automatic case_error_upgrade_behind_grant();
  int line = 20;
  sl_tag_t first = new_tag();
  sl_tag_t second = new_tag();
  sl_tag_t upgrade = new_tag();
  cmp_rec_t c;
  pkt_t p;
  pkt_t p2;
  int w;
  $display("case error-upgrade-behind-grant: a refused Upgrade behind a granting read leaves the way at S");
  auto_home = 0;
  rld_steady = 1;
  sock_issue(SL_RD_SHARED, line, first);
  sock_issue(SL_RD_SHARED, line, second);
  wait_pkt(F_RD_SHARED, line, p);
  if (!look_installed[line]) fail("error-upgrade-behind-grant: the first read's lookup did not install the way");

  // Hold the second completion, so that the Upgrade links behind the entry
  cmp_hold_tag <= second;
  cmp_hold_one <= 1'b1;
  respond(F_DATA_S, p);
  wait_cmp(first, c);
  if (c.state != MESI_S) fail("error-upgrade-behind-grant: first read not granted S");
  if (sock_state[line] != SK_S) fail("error-upgrade-behind-grant: the socket did not take the S grant");
  sock_issue(SL_UPGRADE, line, upgrade);
  expect_quiet(line, 30, "Upgrade behind a granting read");
  cmp_hold_one <= 1'b0;
  wait_cmp(second, c);

  // Refuse the Upgrade, which may go as Upgrade or RdOwn
  for (int waited = 0; !pkt_seen(line); waited++) begin
    if (waited > 400) fail("error-upgrade-behind-grant: Upgrade never sent");
    @(posedge clk);
  end
  p2 = fab_log.pop_front();
  if (!(p2.hdr.opcode inside {F_UPGRADE, F_RD_OWN}))
    fail($sformatf("error-upgrade-behind-grant: Upgrade sent as %s", p2.hdr.opcode.name()));
  respond(F_ERR_RSP, p2);
  err_sent[line]++;
  wait_cmp(upgrade, c);
  if (!c.error) fail("error-upgrade-behind-grant: refused Upgrade not completed with an error");
  wait_cycles(40);
  if (sock_state[line] != SK_S) fail("error-upgrade-behind-grant: the socket lost its S copy");
  w = rld_find(line_n(line));
  if (w < 0) fail("error-upgrade-behind-grant: no way for a line the socket holds");
  if (rld_row[set_of(line_n(line))][w].busy) fail("error-upgrade-behind-grant: the way is left busy");
  if (rld_row[set_of(line_n(line))][w].state[1:0] != RLD_SHARED)
    fail($sformatf("error-upgrade-behind-grant: the way of a line the socket holds in S is at %0d",
                   rld_row[set_of(line_n(line))][w].state[1:0]));
endtask

task automatic case_stale_wback();
  sl_tag_t wb_tag;
  sl_tag_t rd_tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t p2;
  logic [2:0] result;
  lb_id_t buffer;
  $display("case stale-wback: stale WbAck holds the data until the forward is served");
  establish(9, SL_RD_OWN);
  auto_home = 0;
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, 9, wb_tag);
  wait_pkt(F_PUTM, 9, p);
  wait_cmp(wb_tag, c);
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 9, rd_tag);
  respond(F_WB_ACK, p, 0, 1);
  expect_quiet(9, 40, "read behind a stale writeback");
  send_probe(F_FWD_RD_OWN, 9, result, buffer);
  expect_result(result, PROBE_WRITEBACK, "forward to a writeback entry");
  if (buffer != p.buffer) fail("forward served from another buffer");
  expect_quiet(9, 30, "read before the forward is served");
  if (!buffer_used[p.buffer]) fail("writeback data freed before the forward was served");
  // The forward moved the line to the requester, which then wrote it
  mem_version[9] = next_version++;
  min_version[9] = mem_version[9];
  pulse_served(9);
  putm_open[9] = 1'b0;
  wait_pkt(F_RD_SHARED, 9, p2);
  respond(F_DATA_S, p2);
  wait_cmp(rd_tag, c);
  if (c.state != MESI_S) fail("read after the served forward not granted S");
  wait_cycles(20);
  if (buffer_used[p.buffer]) fail("writeback buffer not freed");
endtask

task automatic case_wait_behind_wb();
  sl_tag_t wb_tag;
  sl_tag_t rd_tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t p2;
  $display("case wait-behind-wb: a read waits for the WbAck of its line");
  establish(10, SL_RD_OWN);
  auto_home = 0;
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, 10, wb_tag);
  wait_pkt(F_PUTM, 10, p);
  wait_cmp(wb_tag, c);
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 10, rd_tag);
  expect_quiet(10, 50, "read behind a writeback");
  respond(F_WB_ACK, p);
  wait_pkt(F_RD_SHARED, 10, p2);
  respond(F_DATA_S, p2);
  wait_cmp(rd_tag, c);
  if (buffer_version[c.buffer] != sock_version[10] && c.state == MESI_S) begin
    fail("read after the writeback did not see the written data");
  end
endtask

task automatic case_recall();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t put;
  int data_before;
  $display("case recall: a read into a full set recalls a victim and sends its PutM");
  establish(0, SL_RD_OWN);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  data_before = recall_data;
  auto_home = 0;
  tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, tag);
  wait_pkt(F_RD_SHARED, 16, p);
  wait_pkt(F_PUTM, 0, put);
  if (put.hdr.req_txn < txn_t'(128)) fail("recall PutM not from a recall entry");
  if (recall_data != data_before + 1) fail("recall did not bring the dirty data");
  if (buffer_version[put.buffer] != sock_version[0]) fail("recall PutM carries other data");
  respond(F_WB_ACK, put);
  respond(F_DATA_S, p);
  wait_cmp(tag, c);
  wait_cycles(40);
  if (rld_holds(0)) fail("victim still in the directory");
  if (!rld_holds(16)) fail("new line not in the directory");
  if (buffer_used[put.buffer]) fail("recall buffer not freed");
endtask

task automatic case_crossing();
  sl_tag_t tag;
  cmp_rec_t c;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  $display("case crossing: a WbMtoI under the snoop-pending mark is completed at once and keeps its data");
  establish(11, SL_RD_OWN);
  wait_cycles(20);
  rld_mark(11, 1'b1);
  auto_home = 0;
  version = sock_version[11];
  tag = new_tag();
  sock_issue(SL_WB_MTOI, 11, tag);
  wait_cmp(tag, c, SL_FIRST_RSP_BOUND);
  if (c.state != MESI_I) fail("crossing writeback not completed with state I");
  wait_cycles(20);
  if (pkt_seen(11)) fail("PutM sent while the line is marked");

  // The completion overtook the snoop, so the socket answered without data
  // and the forward is served from the kept buffer
  send_probe(F_FWD_RD_OWN, 11, result, buffer);
  expect_result(result, PROBE_WRITEBACK, "forward after a crossing writeback");
  if (!buffer_used[buffer] || buffer_version[buffer] != version)
    fail("crossing writeback's buffer does not hold its data");
  mem_version[11] = next_version++;
  min_version[11] = mem_version[11];
  pulse_served(11);
  rld_mark(11, 1'b0);
  begin
    int w = rld_find(line_n(11));
    if (w >= 0) rld_row[set_of(line_n(11))][w].valid = 1'b0;
  end
  wait_cycles(60);
  if (pkt_seen(11)) fail("PutM sent for a crossing writeback");
  if (buffer_used[buffer]) fail("kept writeback buffer not freed after the forward");
endtask

task automatic case_crossing_answered();
  sl_tag_t tag;
  cmp_rec_t c;
  $display("case crossing-answered: the snoop answer carries the data and the kept copy is dropped");
  establish(20, SL_RD_OWN);
  wait_cycles(20);
  rld_mark(20, 1'b1);
  auto_home = 0;
  tag = new_tag();
  sock_issue(SL_WB_MTOI, 20, tag);
  wait_cmp(tag, c, SL_FIRST_RSP_BOUND);
  wait_cycles(20);
  if (pkt_seen(20)) fail("PutM sent while the line is marked");
  // The snoop met the writeback at the socket and took the data, which clears the line
  rld_mark(20, 1'b0);
  begin
    int w = rld_find(line_n(20));
    if (w >= 0) rld_row[set_of(line_n(20))][w].valid = 1'b0;
  end
  wait_cycles(80);
  if (pkt_seen(20)) fail("PutM sent for a crossing writeback");
endtask

task automatic case_wb_after_answer();
  sl_tag_t tag;
  sl_tag_t rd_tag;
  cmp_rec_t c;
  pkt_t p;
  $display("case wb-after-answer: a WbMtoI checked after a snoop answer left its way at I is dropped");
  establish(21, SL_RD_OWN);
  wait_cycles(20);

  // Leave the way at I, as the snoop engine does after a data answer that
  // the socket gave from this WbMtoI before the tracker took it
  begin
    int w = rld_find(line_n(21));
    if (w < 0) fail("owned line not in the directory");
    else rld_row[set_of(line_n(21))][w].state[1:0] = RLD_INVALID;
  end
  mem_version[21] = sock_version[21];
  auto_home = 0;
  tag = new_tag();
  sock_issue(SL_WB_MTOI, 21, tag);
  wait_cmp(tag, c, SL_FIRST_RSP_BOUND);
  if (c.state != MESI_I) fail("writeback after the answer not completed with state I");
  wait_cycles(80);
  if (pkt_seen(21)) fail("PutM sent for a writeback whose data the snoop answer took");

  // Check the line is free for the next request
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 21, rd_tag);
  wait_pkt(F_RD_SHARED, 21, p);
  respond(F_DATA_S, p);
  wait_cmp(rd_tag, c);
  if (c.state != MESI_S) fail("read after the dropped writeback not granted S");
endtask

// Request timeout window from "Interface", Response bounds. ERR_STATUS is set
// three cycles after the tracker reports, so the tracker's own report comes
// 26 to 1,118 cycles past the bound, counted from the entry's opening.
localparam int unsigned TIMEOUT_FIRST = REQ_COMPLETION_BOUND + 26;
localparam int unsigned TIMEOUT_LAST = REQ_COMPLETION_BOUND + 1118;

int timeout_tag = -1;
int timeout_taken = -1;
int timeout_logged = 0;
int timeout_at = -1;
pa_t timeout_addr;
logic [APB_DATA_W-1:0] timeout_detail;
err_class_e timeout_class;

// Record the request's acceptance and every report in the cycle they happen
always @(posedge clk) begin
  if (rst_n && (timeout_tag >= 0)) begin
    if (req.valid && req.ready && (int'(req.tag) == timeout_tag)) timeout_taken = cycle;
    if (err.err_valid) begin
      timeout_logged++;
      if (timeout_at < 0) begin
        timeout_at = cycle;
        timeout_class = err.err_class;
        timeout_addr = err.err_addr;
        timeout_detail = err.err_detail;
      end
    end
  end
end

task automatic case_timeout();
  sl_tag_t tag = new_tag();
  cmp_rec_t c;
  pkt_t p;
  int opened;
  $display("case timeout: a read the home never answers logs one timeout past the bound");
  auto_home = 0;
  timeout_logged = 0;
  timeout_at = -1;
  timeout_taken = -1;
  timeout_tag = int'(tag);
  open_cycle[14] = -1;
  sock_issue(SL_RD_SHARED, 14, tag);
  wait_pkt(F_RD_SHARED, 14, p);
  opened = open_cycle[14];
  if (opened < 0 || timeout_taken < 0) fail("the request entry was not seen opening");

  // Wait past the window and keep the watchdog quiet
  while (cycle - opened <= TIMEOUT_LAST + 200) begin
    @(posedge clk);
    last_progress <= cycle;
    if (timeout_at >= 0 && cycle - opened < TIMEOUT_FIRST)
      fail($sformatf("timeout logged %0d cycles after the entry opened", timeout_at - opened));
  end
  timeout_tag = -1;
  $display("  request taken at %0d, entry opened at %0d, timeout logged at %0d (%0d after opening)",
           timeout_taken, opened, timeout_at, timeout_at - opened);
  if (timeout_logged != 1) fail($sformatf("%0d timeouts logged, expected 1", timeout_logged));
  if (timeout_at - opened < TIMEOUT_FIRST || timeout_at - opened > TIMEOUT_LAST)
    fail($sformatf("timeout logged %0d cycles after the entry opened, outside %0d to %0d",
                   timeout_at - opened, TIMEOUT_FIRST, TIMEOUT_LAST));
  if (timeout_class != ERR_TIMEOUT) fail("timeout logged in the wrong class");
  if (timeout_detail != APB_DATA_W'(p.hdr.req_txn)) fail("timeout names another entry");
  if (line_of(timeout_addr) != line_n(14)) fail("timeout logs another address");
  respond(F_DATA_S, p);
  wait_cmp(tag, c);
endtask

task automatic case_evict();
  sl_tag_t  tag;
  cmp_rec_t c;
  $display("case evict: Evict clears the directory and completes");
  establish(13, SL_RD_SHARED);
  tag = new_tag();
  sock_issue(SL_EVICT, 13, tag);
  wait_cmp(tag, c);
  wait_cycles(20);
  if (rld_holds(13)) fail("evicted line still in the directory");
endtask

task automatic case_busy_set();
  sl_tag_t tags[5];
  cmp_rec_t c;
  pkt_t p[5];
  int lines[5] = '{0, 4, 8, 12, 16};
  $display("case busy-set: a read into a set whose ways are all busy waits unsent");
  auto_home = 0;
  for (int i = 0; i < 4; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, lines[i], tags[i]);
    wait_pkt(F_RD_SHARED, lines[i], p[i]);
  end
  tags[4] = new_tag();
  sock_issue(SL_RD_SHARED, lines[4], tags[4]);
  expect_quiet(lines[4], 80, "read into a set of busy ways");

  // Finish one read, which frees its way for the waiting one
  respond(F_DATA_S, p[0]);
  wait_cmp(tags[0], c);
  wait_pkt(F_RD_SHARED, lines[4], p[4]);
  respond(F_DATA_S, p[4]);
  wait_cmp(tags[4], c);
  if (c.state != MESI_S) fail("read after the set freed not granted S");
  for (int i = 1; i < 4; i++) begin
    respond(F_DATA_S, p[i]);
    wait_cmp(tags[i], c);
  end
  wait_cycles(40);
  if (!rld_holds(lines[4])) fail("waiting read's line not in the directory");
endtask

task automatic case_recall_wait();
  sl_tag_t tags[16];
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p[16];
  pkt_t last;
  $display("case recall-wait: a read into a full set waits unsent while every recall entry is busy");
  for (int l = 0; l < 16; l++) establish(l, SL_RD_SHARED);
  wait_cycles(40);

  // Sixteen reads into the full sets leave sixteen recalls open at the socket
  recall_hold = 1;
  auto_home = 0;
  for (int i = 0; i < 16; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, 16 + i, tags[i]);
  end
  for (int i = 0; i < 16; i++) wait_pkt(F_RD_SHARED, 16 + i, p[i], 800);
  for (int i = 0; i < 16; i++) begin
    respond(F_DATA_S, p[i]);
    wait_cmp(tags[i], c);
  end
  wait_cycles(40);
  if (recall_queue.size() != 0) fail("a recall reached the socket while the socket held them");
  for (int l = 0; l < 16; l++) begin
    if (!recall_expected[l]) fail($sformatf("line %0d was not taken as a victim", l));
  end

  // The next read needs a victim and finds no free recall entry
  tag = new_tag();
  sock_issue(SL_RD_SHARED, 32, tag);
  expect_quiet(32, 200, "read while every recall entry is busy");
  if (req_queue.size() != 0) fail("read not taken by the tracker");

  // Once the recalls finish, the read takes a victim and is sent
  recall_hold = 0;
  wait_pkt(F_RD_SHARED, 32, last, 800);
  respond(F_DATA_S, last);
  wait_cmp(tag, c);
  if (c.state != MESI_S) fail("read after the recalls not granted S");
  for (int l = 0; l < 16; l++) begin
    if (rld_holds(l)) fail($sformatf("recalled line %0d still in the directory", l));
  end
  wait_idle(2000);
  if (!rld_holds(32)) fail("waiting read's line not in the directory");
endtask

// A writeback whose line is the last of a burst of victims, so that its
// directory check answers a miss while the victim is still queued
task automatic case_victim_behind_check(input int extra, input int release_delay);
  int others[$] = '{17, 18, 19, 21, 22, 23, 25, 26, 27, 29, 30, 31};
  sl_tag_t wb_tag;
  cmp_rec_t c;
  int version;
  int start;
  $display("case victim-behind-check: %0d victims ahead, responses released after %0d cycles",
           extra, release_delay);
  establish(0, SL_RD_OWN);
  for (int l = 1; l < 16; l++) establish(l, SL_RD_SHARED);
  wait_cycles(40);

  // Queue the victims' allocations with their answers held. The hold drives
  // the directory's response valid directly, so it changes with the clock.
  rld_rsp_hold <= 1'b1;
  for (int i = 0; i < extra; i++) sock_issue(SL_RD_SHARED, others[i], new_tag());
  sock_issue(SL_RD_SHARED, 16, new_tag());
  start = cycle;
  while (!recall_expected[0]) begin
    @(posedge clk);
    last_progress <= cycle;
    if (cycle - start > 2000) fail("line 0 never taken as a victim");
  end

  // The writeback's check enters the directory after the allocation
  version = sock_version[0];
  wb_tag  = new_tag();
  sock_issue(SL_WB_MTOI, 0, wb_tag);
  wait_cycles(30);
  last_progress <= cycle;
  wait_cycles(release_delay);
  rld_rsp_hold <= 1'b0;
  wait_cmp(wb_tag, c, 2000);
  wait_idle(4000);

  // A writeback held on its victims may still be polling once the socket's
  // traffic has drained, so wait for the tracker to empty
  start = cycle;
  while (u_dut.valid_q != '0) begin
    @(posedge clk);
    if (cycle - start > 4000) fail("victim-behind-check: tracker entries still valid");
  end
  if (mem_version[0] != version) begin
    fail($sformatf("written-back line 0 lost: home holds version %0d, the writeback carried %0d",
                   mem_version[0], version));
  end
endtask

// A writeback whose line is the last of eleven victims answered back to
// back, while three Evicts keep asking for bubbles. The Evicts take
// writeback slots, which the writeback and the victims leave just enough
// recall tokens for. Every fifth victim is then held for two cycles, so line 11's victim is still queued when the
// writeback's retry window opens in the second bubble. The directory answers
// in one cycle here, so a poll issued in that bubble would be answered
// before the victim flags the writeback.
task automatic case_poll_behind_victims();
  int reads[11] = '{17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27};
  int evicts[3] = '{12, 13, 14};
  int wb_line = 11;
  int wb_entry = RRT_ENTRIES;
  sl_tag_t read_tags[11];
  sl_tag_t wb_tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t put;
  int version;
  int start;
  int phase;
  bit held_back = 0;
  $display("case poll-behind-victims: a writeback poll in a retry window with its victim still queued");

  // Try each phase of the retry counter at the release, the one that
  // reaches the order first, until a retry window finds the victim queued
  for (int attempt = 0; attempt < 16 && !held_back; attempt++) begin
    bit entered_hold = 0;
    phase = (15 + attempt) % 16;
    if (attempt != 0) begin
      $display("  no window with the victim queued at release phase %0d, starting again",
               (phase + 15) % 16);
      reset_all();
      wait_cycles(5);
    end

    // Fill every way. Line 11 is the third way of set 3, and each set's
    // fourth way holds a line that is evicted later.
    for (int l = 0; l < 16; l++) establish(l, (l == wb_line) ? SL_RD_OWN : SL_RD_SHARED);
    wait_cycles(40);
    auto_home = 0;
    rld_latency = 1;
    rld_steady = 1;

    // Queue eleven allocations with their answers held. They take the first
    // ways of each set in turn, so line 11 is the last victim.
    rld_rsp_hold <= 1'b1;
    foreach (reads[i]) begin
      read_tags[i] = new_tag();
      sock_issue(SL_RD_SHARED, reads[i], read_tags[i]);
    end
    start = cycle;
    while ((req_queue.size() != 0) || !recall_expected[wb_line]) begin
      @(posedge clk);
      if (cycle - start > 400) fail("poll-behind-victims: the reads did not all allocate");
    end
    wait_cycles(10);

    // The writeback's check queues behind the allocations and will miss
    version = sock_version[wb_line];
    wb_tag = new_tag();
    sock_issue(SL_WB_MTOI, wb_line, wb_tag);
    while (!(u_dut.valid_q[wb_entry] && u_dut.rld_pending_q[wb_entry])) begin
      @(posedge clk);
      if (cycle - start > 800) fail("poll-behind-victims: the writeback's check was not issued");
    end

    // Hold the port, so that the Evicts' directory clears wait for bubbles.
    // Their completions and the recall snoops are held too, so that no
    // Evict or recall entry asks to be freed in the windows below.
    rld_stall = 1;
    cmp_hold = 1;
    recall_hold = 1;
    foreach (evicts[i]) sock_issue(SL_EVICT, evicts[i], new_tag());
    while (req_queue.size() != 0) @(posedge clk);
    wait_cycles(10);
    last_progress <= cycle;

    // Release the answers, and open the port at the first forced bubble.
    // At phase 15 the writeback's retry window falls on the second bubble
    // of the third forced pair.
    do @(negedge clk); while (int'(u_dut.u_dirq.retry_count_q) != phase);
    rld_rsp_hold = 1'b0;
    fork
      begin
        do @(negedge clk); while (!u_dut.u_res.bubble_forced);
        rld_stall = 0;
      end
      begin
        for (int i = 0; i < 60; i++) begin
          @(negedge clk);
          if (u_dut.state_q[wb_entry] == bnc_rrt_pkg::ST_WB_HOLD) entered_hold = 1;
          // Note a poll that the wait alone keeps from a forced bubble
          if ((u_dut.state_q[wb_entry] == bnc_rrt_pkg::ST_WB_HOLD) && u_dut.u_dirq.retry_pick &&
              u_dut.u_res.bubble_forced && !u_dut.u_dirq.now_found &&
              !u_dut.rld_pending_q[wb_entry] && !u_dut.u_dirq.victims_clear_q[0] &&
              u_dut.victim_valid)
            held_back = 1;
        end
      end
    join
    if (!entered_hold) fail("poll-behind-victims: the writeback's check did not leave it held");
  end
  if (!held_back)
    fail("poll-behind-victims: no retry window opened while the writeback's victim was queued");
  $display("  the writeback was held in a retry window while its victim was queued (phase %0d)", phase);
  cmp_hold = 0;
  recall_hold = 0;

  // The victim flags the writeback, which sends its data home
  wait_pkt(F_PUTM, wb_line, put, 400);
  if (buffer_version[put.buffer] != version) fail("poll-behind-victims: PutM carries other data");
  respond(F_WB_ACK, put);
  wait_cmp(wb_tag, c);
  foreach (reads[i]) begin
    wait_pkt(F_RD_SHARED, reads[i], p, 800);
    respond(F_DATA_S, p);
    wait_cmp(read_tags[i], c);
  end
  rld_steady = 0;
  wait_idle(4000);
  if (mem_version[wb_line] != version) fail("poll-behind-victims: written-back line lost");
endtask

task automatic case_wb_behind_recall();
  sl_tag_t rd_tag;
  sl_tag_t wb_tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t put;
  $display("case wb-behind-recall: a WbMtoI that finds a recall of its line completes at once");
  establish(0, SL_RD_OWN);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;

  // Hold the recall's snoop so that the writeback meets the recall entry
  recall_hold = 1;
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, rd_tag);
  wait_pkt(F_RD_SHARED, 16, p);
  wait_cycles(10);
  if (!recall_expected[0]) fail("the read did not recall line 0");
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, 0, wb_tag);
  wait_cmp(wb_tag, c, 64);
  if (pkt_seen(0)) fail("PutM sent before the recall's snoop was answered");

  // The snoop now finds no writeback, so the writeback's data goes home
  recall_hold = 0;
  wait_pkt(F_PUTM, 0, put);
  if (buffer_version[put.buffer] != sock_version[0]) fail("PutM carries other data");
  respond(F_WB_ACK, put);
  respond(F_DATA_S, p);
  wait_cmp(rd_tag, c);
  wait_cycles(60);
  if (pkt_seen(0)) fail("a second packet sent for the written-back line");
endtask

// A recall whose snoop found the socket in S stays behind the Upgrade that
// was opened before its victim reached the tracker. The Upgrade then gets M,
// and a forward marks the line before the socket writes it back. The WbMtoI
// that finds the answered recall cannot have crossed its snoop, so it must
// see the mark, keep its data for the forward and send no PutM.
task automatic case_wb_behind_answered_recall();
  sl_tag_t up_tag;
  sl_tag_t rd_tag;
  sl_tag_t wb_tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t rd;
  logic [2:0] result;
  lb_id_t buffer;
  int version;
  $display("case wb-behind-answered-recall: a WbMtoI behind a recall answered without data sees the mark");
  establish(0, SL_RD_SHARED);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;

  // Hold the directory's answers so that the Upgrade opens before line 0's
  // victim reaches the tracker
  rld_rsp_hold <= 1'b1;
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, rd_tag);
  wait_cycles(20);
  if (!recall_expected[0]) fail("wb-behind-answered-recall: the read did not take line 0 as victim");
  up_tag = new_tag();
  sock_issue(SL_UPGRADE, 0, up_tag);
  wait_cycles(20);
  last_progress <= cycle;
  rld_rsp_hold <= 1'b0;

  // The recall finds the socket in S and gets no data
  wait_pkt(F_RD_SHARED, 16, rd);
  respond(F_DATA_S, rd);
  wait_cmp(rd_tag, c);
  wait_pkt(F_RD_OWN, 0, p, 800);
  for (int i = 0; i < 400 && recall_expected[0]; i++) @(posedge clk);
  if (recall_expected[0]) fail("wb-behind-answered-recall: recall of line 0 not answered before the grant");
  respond(F_DATA_M, p);
  wait_cmp(up_tag, c);
  if (c.state != MESI_M || !c.has_data) fail("wb-behind-answered-recall: Upgrade not completed M with data");

  // Mark the line for a forward, and keep the Upgrade entry from leaving
  // until the WbMtoI has found the recall behind it
  rld_mark(0, 1'b1);
  rld_stall = 1;
  version = sock_version[0];
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, 0, wb_tag);
  wait_cycles(20);
  rld_stall = 0;
  wait_cmp(wb_tag, c, SL_FIRST_RSP_BOUND + 100);
  if (c.state != MESI_I) fail("wb-behind-answered-recall: writeback not completed with state I");
  wait_cycles(60);
  if (pkt_seen(0)) fail("wb-behind-answered-recall: PutM sent while the line is marked");

  // The forward is served from the kept data
  send_probe(F_FWD_RD_OWN, 0, result, buffer);
  expect_result(result, PROBE_WRITEBACK, "forward after a writeback behind an answered recall");
  if (!buffer_used[buffer] || buffer_version[buffer] != version)
    fail("wb-behind-answered-recall: kept buffer does not hold the written-back data");
  mem_version[0] = next_version++;
  min_version[0] = mem_version[0];
  pulse_served(0);
  rld_mark(0, 1'b0);
  begin
    int w = rld_find(line_n(0));
    if (w >= 0) rld_row[set_of(line_n(0))][w].valid = 1'b0;
  end
  wait_cycles(60);
  if (pkt_seen(0)) fail("wb-behind-answered-recall: PutM sent after the forward was served");
  if (buffer_used[buffer]) fail("wb-behind-answered-recall: kept buffer not freed after the forward");
endtask

// A recall of line 0 opens behind an Upgrade of the line, because the read
// that took line 0's way as victim was answered only after the Upgrade
// reached the tracker. The recall's snoop reaches the socket ahead of the
// Upgrade's grant and finds S, but its answer is still on its way back
// when the grant has made the socket's copy M, a forward for the new owner
// has arrived and the socket has written the line back. The forward must
// wait in the recall, the WbMtoI follows the recall and sends PutM, which
// is stale, and the forward is then served from the WbMtoI's data.
task automatic case_wb_behind_open_recall();
  sl_tag_t rd_tag;
  sl_tag_t up_tag;
  sl_tag_t wb_tag;
  cmp_rec_t c;
  pkt_t rd;
  pkt_t up;
  pkt_t put;
  logic [2:0] result;
  lb_id_t buffer;
  int recall_entry = -1;
  int start;
  $display("case wb-behind-open-recall: a WbMtoI behind a recall whose clean answer is still open");
  establish(0, SL_RD_SHARED);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  rld_steady = 1;

  // The read's lookup takes line 0's way as victim, and the Upgrade's lookup
  // then installs a new way, with both answers held
  rld_rsp_hold <= 1'b1;
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, rd_tag);
  start = cycle;
  while (!recall_expected[0]) begin
    @(posedge clk);
    if (cycle - start > 200) fail("wb-behind-open-recall: the read did not take line 0 as victim");
  end
  up_tag = new_tag();
  sock_issue(SL_UPGRADE, 0, up_tag);
  while (req_queue.size() != 0) @(posedge clk);
  wait_cycles(10);

  // The socket answers the recall snoop as it takes it, and the answer is
  // held on its way back
  recall_answer_early = 1;
  recall_rsp_hold = 1;
  rld_rsp_hold <= 1'b0;
  wait_pkt(F_RD_OWN, 0, up, 400);
  wait_pkt(F_RD_SHARED, 16, rd, 400);
  // The Upgrade's lookup may evict another line, whose recall can go first
  start = cycle;
  while (!recall_queued(0)) begin
    @(posedge clk);
    if (cycle - start > 400) fail("wb-behind-open-recall: the recall did not snoop the socket");
  end
  for (int e = RRT_ENTRIES; e < RRT_ENTRIES + WB_ENTRIES; e++) begin
    if (u_dut.valid_q[e] && (u_dut.line_q[e] == line_n(0))) recall_entry = e;
  end
  if (recall_entry < 0) fail("wb-behind-open-recall: no recall entry for line 0");
  if (sock_state[0] != SK_I) fail("wb-behind-open-recall: the snoop did not take the socket's copy");

  // The Upgrade is granted with data and the socket writes the line
  respond(F_DATA_M, up);
  wait_cmp(up_tag, c);
  if (c.state != MESI_M || !c.has_data) fail("wb-behind-open-recall: Upgrade not completed M with data");
  wait_cycles(10);

  // A forward for the next owner waits in the recall
  rld_mark(0, 1'b1);
  wait_cycles(RLD_LATENCY + 2);
  send_probe(F_FWD_RD_OWN, 0, result, buffer);
  expect_result(result, PROBE_PARKED, "forward behind an open recall");
  if (!u_dut.park_q[recall_entry]) fail("wb-behind-open-recall: the forward was not parked in the recall");
  rld_mark(0, 1'b0);
  fwd_pending[0] = 1'b1;

  // The socket writes the line back and is completed at once
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, 0, wb_tag);
  wait_cmp(wb_tag, c, 64);
  wait_cycles(20);
  if (pkt_seen(0)) fail("wb-behind-open-recall: PutM sent before the recall's answer");

  // The clean answer arrives, the recall hands the forward back, and the
  // WbMtoI sends its data home
  recall_rsp_hold = 0;
  start = cycle;
  while (releases.size() == 0) begin
    @(posedge clk);
    if (cycle - start > 400) fail("wb-behind-open-recall: the parked forward was not handed back");
  end
  void'(releases.pop_front());
  wait_pkt(F_PUTM, 0, put, 400);
  respond(F_WB_ACK, put, 0, 1);

  // The forward is served from the WbMtoI's data
  rld_mark(0, 1'b1);
  forever begin
    send_probe(F_FWD_RD_OWN, 0, result, buffer);
    if (result != PROBE_RETRY) break;
    wait_cycles(8);
  end
  expect_result(result, PROBE_WRITEBACK, "handed-back forward");
  if (!buffer_used[buffer] || buffer_line[buffer] != line_n(0))
    fail("wb-behind-open-recall: forward served from a buffer that does not hold the line");
  forward_served(0, buffer_version[buffer]);
  begin
    int w = rld_find(line_n(0));
    if (w >= 0) rld_row[set_of(line_n(0))][w].valid = 1'b0;
  end
  rld_mark(0, 1'b0);
  pulse_served(0);

  respond(F_DATA_S, rd);
  wait_cmp(rd_tag, c);
  wait_cycles(80);
  if (pkt_seen(0)) fail("wb-behind-open-recall: a second PutM sent");
  if (buffer_used[put.buffer]) fail("wb-behind-open-recall: writeback buffer not freed after the forward");
endtask

// A read into a full set takes line 0's way as victim, and the socket's
// Upgrade of line 0 then goes as RdOwn ahead of the recall. The engine takes
// the recall and waits, as for the CompAck table, before it snoops. The
// RdOwn's grant must stay with the tracker until the snoop has gone.
task automatic case_grant_behind_recall_snoop();
  sl_tag_t rd_tag;
  sl_tag_t up_tag;
  cmp_rec_t c;
  pkt_t rd;
  pkt_t up;
  int start;
  $display("case grant-behind-recall-snoop: a grant waits while the recall of its line is unsnooped");
  establish(0, SL_RD_SHARED);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  rld_steady = 1;

  // Take line 0's way for the read, then let the Upgrade install a new way
  rld_rsp_hold <= 1'b1;
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, rd_tag);
  start = cycle;
  while (!recall_expected[0]) begin
    @(posedge clk);
    if (cycle - start > 200) fail("grant-behind-recall-snoop: the read did not take line 0 as victim");
  end
  up_tag = new_tag();
  sock_issue(SL_UPGRADE, 0, up_tag);
  while (req_queue.size() != 0) @(posedge clk);
  wait_cycles(10);

  // The engine takes the recall and holds its snoop
  recall_sent_hold = 1;
  recall_rsp_hold = 1;
  rld_rsp_hold <= 1'b0;
  wait_pkt(F_RD_OWN, 0, up, 400);
  wait_pkt(F_RD_SHARED, 16, rd, 400);
  start = cycle;
  while (recall_unsent.size() == 0) begin
    @(posedge clk);
    if (cycle - start > 400) fail("grant-behind-recall-snoop: the engine did not take the recall");
  end

  // The grant arrives and must wait
  respond(F_DATA_M, up);
  wait_cycles(80);
  foreach (cmp_done[i]) begin
    if (cmp_done[i].tag == up_tag) fail("grant-behind-recall-snoop: grant sent ahead of the recall");
  end

  // The snoop goes, and the grant follows
  recall_sent_hold = 0;
  wait_cmp(up_tag, c);
  if (c.state != MESI_M || !c.has_data) fail("grant-behind-recall-snoop: Upgrade not completed M with data");
  recall_rsp_hold = 0;
  respond(F_DATA_S, rd);
  wait_cmp(rd_tag, c);
  wait_cycles(80);
endtask

// A read into a full set recalls line 0, which the socket holds in S, so
// the recall's snoop comes back without data and the recall entry keeps an
// empty pool buffer until it frees it. A forward for line 0 is sent at each
// of several delays after the answer is let through, so that it meets the
// recall holding that buffer and in the cycle of the buffer's free, or is
// sent ahead of the answer and parked. It must never be served from the
// recall.
task automatic case_probe_empty_recall();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int met_before;
  $display("case probe-empty-recall: a forward that meets a recall answered without data is not served from it");
  met_before = empty_recall_met;
  for (int delay = -6; delay < 6; delay++) begin
    establish(0, SL_RD_SHARED);
    establish(4, SL_RD_SHARED);
    establish(8, SL_RD_SHARED);
    establish(12, SL_RD_SHARED);
    wait_cycles(40);
    auto_home = 0;

    // Hold the recall's answer, then let it through and send the forward
    recall_rsp_hold <= 1'b1;
    tag = new_tag();
    sock_issue(SL_RD_SHARED, 16, tag);
    for (int waited = 0; recall_queue.size() == 0 || recall_queue[0].due > cycle; waited++) begin
      if (waited > 400) fail("probe-empty-recall: line 0 was not recalled");
      @(posedge clk);
    end
    if (recall_queue[0].line != 0) fail("probe-empty-recall: the recall is not of line 0");
    if (recall_queue[0].data || sock_state[0] != SK_S)
      fail("probe-empty-recall: the socket does not hold line 0 clean");
    if (delay >= 0) begin
      recall_rsp_hold <= 1'b0;
      wait_cycles(delay);
      send_probe(F_FWD_RD_OWN, 0, result, buffer);
    end else begin
      fork
        send_probe(F_FWD_RD_OWN, 0, result, buffer);
        begin
          wait_cycles(-delay);
          recall_rsp_hold <= 1'b0;
        end
      join
    end
    $display("  forward %0d cycles after the answer: probe result %0d", delay, result);
    if (result == PROBE_WRITEBACK)
      fail($sformatf("probe-empty-recall: forward %0d cycles after a clean recall answer served from buffer %0d",
                     delay, buffer));

    // Finish the read; a parked forward is handed back once the recall ends
    wait_pkt(F_RD_SHARED, 16, p);
    respond(F_DATA_S, p);
    wait_cmp(tag, c);
    wait_cycles(40);
    if (result == PROBE_PARKED) begin
      if (releases.size() != 1) fail("probe-empty-recall: parked forward not handed back");
      releases.delete();
    end
    check_drained();
    reset_all();
  end
  $display("  forwards that met the recall holding its empty buffer: %0d, in the cycle of its free: %0d",
           empty_recall_met - met_before, empty_recall_freed);
  if (empty_recall_met == met_before)
    fail("probe-empty-recall: no forward met the recall while it held its empty buffer");
endtask

task automatic case_evict_alone();
  sl_tag_t  tag;
  cmp_rec_t c;
  $display("case evict-alone: an Evict with no entry ahead of it completes");
  establish(17, SL_RD_SHARED);
  wait_cycles(40);
  tag = new_tag();
  sock_issue(SL_EVICT, 17, tag);
  wait_cmp(tag, c, 64);
  if (c.state != MESI_I) fail("Evict not completed with state I");
  wait_cycles(20);
  if (rld_holds(17)) fail("evicted line still in the directory");
endtask

task automatic case_lend_other();
  sl_tag_t first;
  sl_tag_t second;
  cmp_rec_t c;
  pkt_t put_first;
  pkt_t put_second;
  logic [2:0] result;
  lb_id_t buffer;
  $display("case lend-other: a forward served from one writeback leaves another's buffer alone");
  establish(18, SL_RD_OWN);
  establish(19, SL_RD_OWN);
  auto_home = 0;
  first = new_tag();
  sock_issue(SL_WB_MTOI, 18, first);
  wait_pkt(F_PUTM, 18, put_first);
  wait_cmp(first, c);
  second = new_tag();
  sock_issue(SL_WB_MTOI, 19, second);
  wait_pkt(F_PUTM, 19, put_second);
  wait_cmp(second, c);
  respond(F_WB_ACK, put_first, 0, 1);
  wait_cycles(10);
  send_probe(F_FWD_RD_OWN, 18, result, buffer);
  expect_result(result, PROBE_WRITEBACK, "forward to a stale writeback");
  mem_version[18] = next_version++;
  min_version[18] = mem_version[18];
  pulse_served(18);
  putm_open[18] = 1'b0;
  respond(F_WB_ACK, put_second);
  wait_cycles(40);
  if (buffer_used[put_first.buffer]) fail("served writeback buffer not freed");
  if (buffer_used[put_second.buffer]) fail("the other writeback's buffer not freed");
endtask

task automatic case_probe_victim();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t put;
  $display("case probe-victim: a forward that meets its line's victim in flight is retried");
  establish(0, SL_RD_OWN);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  victim_probe_fired = 0;
  victim_probe_line = 0;
  tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, tag);
  for (int waited = 0; !victim_probe_fired; waited++) begin
    if (waited > 400) fail("line 0 never became a victim");
    @(posedge clk);
  end
  do @(posedge clk); while (!probe_answered);
  expect_result(probe_result_q, PROBE_RETRY, "forward meeting its victim");
  wait_pkt(F_RD_SHARED, 16, p);
  wait_pkt(F_PUTM, 0, put);
  respond(F_WB_ACK, put);
  respond(F_DATA_S, p);
  wait_cmp(tag, c);
endtask

// The forward's new owner has the data and writes it
function automatic void forward_served(input int line, input int version);
  if (version != last_write[line]) begin
    fail($sformatf(
         "forward for line %0d carried version %0d, not the last write %0d",
         line,
         version,
         last_write[line]
         ));
  end
  mem_version[line] = next_version++;
  min_version[line] = mem_version[line];
  serves[line]++;
  if (putm_wait_serve[line]) begin
    putm_wait_serve[line] = 1'b0;
    putm_open[line] = 1'b0;
  end
  fwd_pending[line] = 1'b0;
endfunction

// Snoop the socket for a forward once its completions have been acked. A
// writeback completed ahead of the snoop leaves the data in the tracker,
// which the snoop engine then finds by probing again.
task automatic forward_snoop(input int line);
  int version;
  bit kept = 0;
  logic [2:0] result;
  lb_id_t buffer;
  // Give a WbMtoI the time to cross the snoop, as the wait for a CompAck does
  if ($urandom_range(1) == 0) wait_cycles($urandom_range(40));
  while (line_pending_cmps(line) != 0) @(posedge clk);
  if (sock_state[line] == SK_M || sock_wb[line]) begin
    version = sock_version[line];
    sock_state[line] = SK_I;
  end else begin
    forever begin
      send_probe(F_FWD_RD_OWN, line, result, buffer);
      if (result != PROBE_RETRY) break;
      wait_cycles(8);
    end
    if (result != PROBE_WRITEBACK)
      fail($sformatf("forward for line %0d found no data in the socket or the tracker", line));
    if (!buffer_used[buffer] || buffer_line[buffer] != line_n(line))
      fail("kept forward served from a buffer that does not hold the line");
    version = buffer_version[buffer];
    kept = 1;
    kept_serves++;
  end
  // Leave the way at I, as the snoop engine does after a data answer
  begin
    int w = rld_find(line_n(line));
    if (w >= 0) rld_row[set_of(line_n(line))][w].state[1:0] = RLD_INVALID;
  end
  forward_served(line, version);
  if (kept) pulse_served(line);
endtask

// Act as the snoop engine for one FwdRdOwn
task automatic serve_forward(input int line);
  logic [2:0] result;
  lb_id_t buffer;
  fwd_pending[line] = 1'b1;
  // The mark reaches the directory in order with the tracker's requests, and
  // the probe follows its answer
  rld_mark(line, 1'b1);
  wait_cycles(RLD_LATENCY + 2);
  if (trace_on)
    $display(
        "%0d fwd line %0d sock %s wb %0d", cycle, line, sock_state[line].name(), sock_wb[line]
    );
  forever begin
    send_probe(F_FWD_RD_OWN, line, result, buffer);
    if (result == PROBE_RETRY) begin
      wait_cycles(8);
      continue;
    end
    break;
  end
  if (trace_on) $display("%0d fwd line %0d result %0d", cycle, line, result);
  case (result)
    PROBE_WRITEBACK: begin
      if (!buffer_used[buffer] || buffer_line[buffer] != line_n(line)) begin
        fail("forward served from a buffer that does not hold the line");
      end
      forward_served(line, buffer_version[buffer]);
      pulse_served(line);
    end
    PROBE_PARKED: fwd_parked[line] = 1'b1;
    PROBE_MISS: forward_snoop(line);
    default: fail("forward answered as an Inv");
  endcase
  rld_mark(line, 1'b0);
  forwards_done++;
endtask

// Random traffic from a socket that obeys the link rules
task automatic run_random(input int requests, input bit with_inv);
  int issued = 0;
  int start = cycle;
  bit probing = 0;
  auto_home = 1;
  wback_stale = 0;
  inject_errors = 1;
  fork
    begin
      while (issued < requests) begin
        int line = $urandom_range(RANDOM_LINES - 1);
        @(posedge clk);
        if ($urandom_range(2) != 0) continue;
        if (tag_open.size() > 3 * RRT_ENTRIES) continue;
        if (sock_busy[line] || sock_own[line] || sock_wb[line] || snoop_pending[line]) continue;
        unique case (sock_state[line])
          SK_I: begin
            if ($urandom_range(9) < 7) begin
              if (sock_reads[line] < 3) sock_issue(SL_RD_SHARED, line, new_tag());
            end else if (sock_reads[line] == 0) begin
              sock_issue(SL_RD_OWN, line, new_tag());
            end
          end
          SK_S: begin
            if (sock_reads[line] != 0) continue;
            if ($urandom_range(1) == 0) sock_issue(SL_UPGRADE, line, new_tag());
            else sock_issue(SL_EVICT, line, new_tag());
          end
          default: begin
            if (sock_reads[line] == 0) sock_issue(SL_WB_MTOI, line, new_tag());
          end
        endcase
        issued = issued + 1;
        if (issued % 500 == 0)
          $display("  %0d socket requests issued, %0d completed", issued_tags, completed_tags);
      end
    end
    begin
      while (with_inv && issued < requests) begin
        int line = $urandom_range(RANDOM_LINES - 1);
        logic [2:0] result;
        lb_id_t buffer;
        wait_cycles(20 + $urandom_range(40));
        // Serve forwards that the tracker released
        while (releases.size() != 0) begin
          fab_hdr_t h = releases.pop_front();
          int l = line_index(line_of(h.addr));
          if (!fwd_parked[l]) fail("release of a forward that was not parked");
          fwd_parked[l] = 1'b0;
          serve_forward(l);
        end
        if (home_owner[line] && !fwd_pending[line] && ($urandom_range(1) == 0)) begin
          // Another node takes the line from this owner
          home_owner[line] = 1'b0;
          serve_forward(line);
          continue;
        end
        if (sock_state[line] == SK_M || sock_own[line] || sock_wb[line] || fab_own_out[line] ||
            putm_open[line] || recall_expected[line] || snoop_pending[line] ||
            home_owner[line] || fwd_pending[line]) begin
          continue;
        end
        send_probe(F_INV, line, result, buffer);
        if (!(result inside {PROBE_MISS, PROBE_INV_MARKED}))
          fail("Inv answered other than miss or marked");
        inv_applied(line);
      end
    end
  join
  wait_idle(40000);
  while (releases.size() != 0) begin
    fab_hdr_t h = releases.pop_front();
    int l = line_index(line_of(h.addr));
    fwd_parked[l] = 1'b0;
    serve_forward(l);
  end
  wait_idle(40000);
  for (int l = 0; l < LINES; l++) if (fwd_parked[l]) fail("parked forward never released");
  $display(
      "  %0d socket requests completed in %0d cycles, %0d fabric requests, %0d recalls, %0d forwards, %0d from kept writebacks",
      completed_tags, cycle - start, reads_sent, recalls_seen, forwards_done, kept_serves);
endtask

// Random reads from a pool too small for every entry to be open, so reads
// queue for reservations. bnc_rrt_chk bounds how often the send pick may
// pass over a waiting read.
task automatic case_fair_send();
  $display("case fair-send: random traffic with %0d pool buffers", FAIR_POOL);
  pool_cap = FAIR_POOL;
  run_random(3000, 1'b0);
  pool_cap = 0;
endtask

// Every entry holds a read whose deferred response the link agent has taken
// but not sent. A request entry is freed once the link agent holds its last
// response, so a new read still gets an entry and leaves.
// Read a line after its writeback and check that the read is sent
task automatic read_after_wb(input int line, input bit refuse, input string what);
  sl_tag_t tag = new_tag();
  cmp_rec_t c;
  pkt_t p;
  sock_issue(SL_RD_SHARED, line, tag);
  wait_pkt(F_RD_SHARED, line, p);
  if (refuse) begin
    err_sent[line]++;
    respond(F_ERR_RSP, p);
  end else begin
    respond(F_DATA_S, p);
  end
  wait_cmp(tag, c);
  if (refuse && !c.error) fail($sformatf("%s: refused read of line %0d completed without error", what, line));
  if (!refuse && (c.state != MESI_S)) fail($sformatf("%s: read of line %0d not granted S", what, line));
endtask

// One more writeback than there are writeback entries, each PutM refused by
// the home. Every entry must end on its ErrRsp, and the next read of the
// line is sent and refused in turn.
task automatic case_putm_refused();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t put;
  $display("case putm-refused: a PutM answered with ErrRsp ends its writeback entry");
  for (int line = 0; line <= WB_ENTRIES; line++) begin
    establish(line, SL_RD_OWN);
    auto_home = 0;
    tag = new_tag();
    sock_issue(SL_WB_MTOI, line, tag);
    wait_pkt(F_PUTM, line, put);
    wait_cmp(tag, c);
    respond(F_ERR_RSP, put);
    read_after_wb(line, 1'b1, "putm-refused");
    if (buffer_used[put.buffer]) fail("putm-refused: the refused PutM's buffer is still held");
  end
endtask

// A recall's PutM refused by the home ends the recall entry in the same way
task automatic case_recall_refused();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  pkt_t put;
  $display("case recall-refused: a recall's PutM answered with ErrRsp ends the recall entry");
  establish(0, SL_RD_OWN);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, tag);
  wait_pkt(F_RD_SHARED, 16, p);
  wait_pkt(F_PUTM, 0, put);
  if (put.hdr.req_txn < txn_t'(128)) fail("recall-refused: PutM not from a recall entry");
  respond(F_ERR_RSP, put);
  respond(F_DATA_S, p);
  wait_cmp(tag, c);
  read_after_wb(0, 1'b1, "recall-refused");
  wait_cycles(20);
  if (buffer_used[put.buffer]) fail("recall-refused: the recall buffer is still held");
endtask

// A snoop answer took a WbMtoI's data to the home and left the way at I
// while the WbMtoI was still on its way to the tracker. An allocation of
// another line of the set then takes that way as its victim, either before
// the WbMtoI arrives or around its directory check. The line needs no
// recall and the writeback no PutM, and the next read of the line is sent.
task automatic case_victim_at_i(input bit victim_first);
  int line = 1;
  int others[3] = '{5, 9, 13};
  int newcomer = 17;
  int recalls_before;
  sl_tag_t tags[3];
  sl_tag_t rd_tag;
  sl_tag_t wb_tag;
  pkt_t p[3];
  pkt_t q;
  cmp_rec_t c;
  int w;
  if (victim_first) $display("case victim-at-i: a victim at I before the WbMtoI reaches the tracker");
  else $display("case victim-at-i: a victim at I around the WbMtoI's check");
  establish(line, SL_RD_OWN);
  wait_cycles(20);
  auto_home = 0;
  rld_steady = 1;
  req_steady = 1;

  // Keep the other ways of the set busy with reads
  for (int i = 0; i < 3; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, others[i], tags[i]);
    wait_pkt(F_RD_SHARED, others[i], p[i]);
  end

  // Take the data home and leave the way at I, as the snoop engine does
  w = rld_find(line_n(line));
  if (w < 0) fail("victim-at-i: owned line not in the directory");
  rld_row[set_of(line_n(line))][w].state[1:0] = RLD_INVALID;
  mem_version[line] = sock_version[line];
  home_owner[line] = 1'b0;
  sock_state[line] = SK_I;
  sock_wb[line] = 1'b1;
  recalls_before = recalls_seen;

  rd_tag = new_tag();
  wb_tag = new_tag();
  if (victim_first) begin
    sock_issue(SL_RD_SHARED, newcomer, rd_tag);
    wait_pkt(F_RD_SHARED, newcomer, q);
    if (!recall_expected[line]) fail("victim-at-i: the read did not take line 1's way");
    wait_cycles(60);
    sock_issue(SL_WB_MTOI, line, wb_tag);
  end else begin
    sock_issue(SL_WB_MTOI, line, wb_tag);
    sock_issue(SL_RD_SHARED, newcomer, rd_tag);
    wait_pkt(F_RD_SHARED, newcomer, q);
    if (!recall_expected[line]) fail("victim-at-i: the read did not take line 1's way");
  end
  wait_cmp(wb_tag, c, SL_FIRST_RSP_BOUND);
  if (c.state != MESI_I) fail("victim-at-i: writeback not completed with state I");
  wait_cycles(120);
  if (recalls_seen != recalls_before) fail("victim-at-i: a way at I was recalled from the socket");
  if (pkt_seen(line)) fail("victim-at-i: PutM sent for a writeback whose data a snoop answer took");

  for (int i = 0; i < 3; i++) begin
    respond(F_DATA_S, p[i]);
    wait_cmp(tags[i], c);
  end
  respond(F_DATA_S, q);
  wait_cmp(rd_tag, c);
  read_after_wb(line, 1'b0, "victim-at-i");
  if (buffer_version[c.buffer] != mem_version[line]) fail("victim-at-i: read returned other data");
endtask

// A forward probes while the request entry that granted its line M has
// handed over its completion and waits to be freed, its update held at the
// directory port. The socket's WbMtoI then links behind that entry. If the
// probe misses, the snoop engine snoops the socket, whose WbMtoI answers with
// the data, so the writeback must send no PutM. Otherwise the forward must
// be served from the writeback's data once the entry has gone.
task automatic case_forward_at_done();
  int line = 23;
  sl_tag_t own_tag = new_tag();
  sl_tag_t wb_tag;
  cmp_rec_t c;
  pkt_t p;
  logic [2:0] result;
  lb_id_t buffer;
  int start;
  int w;
  $display("case forward-at-done: a forward meets a request entry waiting to be freed, then a WbMtoI");
  auto_home = 0;
  rld_steady = 1;
  req_steady = 1;
  sock_issue(SL_RD_OWN, line, own_tag);
  wait_pkt(F_RD_OWN, line, p);
  rld_stall = 1;
  wait_cycles(10);
  respond(F_DATA_M, p);
  wait_cmp(own_tag, c);

  // The snoop engine marks the line and probes
  rld_mark(line, 1'b1);
  send_probe(F_FWD_RD_OWN, line, result, buffer);
  wb_tag = new_tag();
  sock_issue(SL_WB_MTOI, line, wb_tag);
  wait_cycles(20);
  if (req_queue.size() != 0) fail("forward-at-done: the WbMtoI was not taken");

  if (result == PROBE_MISS) begin
    // The socket answers the snoop with the WbMtoI's data, and the snoop
    // engine leaves the way at I
    w = rld_find(line_n(line));
    if (w >= 0) rld_row[set_of(line_n(line))][w].state[1:0] = RLD_INVALID;
    forward_served(line, sock_version[line]);
    home_owner[line] = 1'b0;
    rld_mark(line, 1'b0);
    rld_stall = 0;
  end else begin
    expect_result(result, PROBE_RETRY, "forward to an entry waiting to be freed");
    rld_stall = 0;
    start = cycle;
    do begin
      wait_cycles(8);
      send_probe(F_FWD_RD_OWN, line, result, buffer);
      if (cycle - start > 400) fail("forward-at-done: the forward was never served");
    end while (result == PROBE_RETRY);
    expect_result(result, PROBE_WRITEBACK, "forward after the entry was freed");
    if (!buffer_used[buffer] || buffer_version[buffer] != sock_version[line])
      fail("forward-at-done: the writeback's buffer does not hold its data");
    forward_served(line, buffer_version[buffer]);
    home_owner[line] = 1'b0;
    w = rld_find(line_n(line));
    if (w >= 0) rld_row[set_of(line_n(line))][w].state[1:0] = RLD_INVALID;
    pulse_served(line);
    rld_mark(line, 1'b0);
  end
  wait_cmp(wb_tag, c, 400);
  wait_cycles(120);
  if (pkt_seen(line)) fail("forward-at-done: PutM sent for a writeback whose data served the forward");
  read_after_wb(line, 1'b0, "forward-at-done");
endtask

// Seventeen WbMtoIs of lines held in M, with the home holding every WbAck.
// Each WbMtoI must be completed within SL_FIRST_RSP_BOUND cycles of being
// queued, also once every writeback entry waits. A WbMtoI that misses the
// bound has the WbAcks released 300 cycles after it was queued, as a slow
// home would, and the test then fails with its completion time.
task automatic case_wb_bound();
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t puts[$];
  pkt_t put;
  int start;
  int waits = 0;
  bit done;
  $display("case wb-bound: WbMtoIs completed within the first response bound with every writeback entry waiting");
  req_steady = 1;
  token_spare = 1;
  for (int line = 0; line <= WB_ENTRIES + 2; line++) begin
    establish(line, SL_RD_OWN);
    auto_home = 0;

    // Send the WbMtoI on a REQ credit, which the link agent returns only
    // with a token reserved. With none left, the home answers the oldest
    // PutM, as it would after a while.
    start = cycle;
    while (tokens_held <= queued_wb()) begin
      @(posedge clk);
      if (cycle - start == 100) begin
        $display("  no token for WbMtoI %0d with %0d writebacks waiting, WbAck to line %0d",
                 line + 1, puts.size(), line_index(line_of(puts[0].hdr.addr)));
        if (puts.size() < WB_ENTRIES - 1)
          fail($sformatf("no token reserved with %0d writebacks waiting", puts.size()));
        respond(F_WB_ACK, puts.pop_front());
        waits++;
        start = cycle;
      end
    end
    tag = new_tag();
    start = cycle;
    sock_issue(SL_WB_MTOI, line, tag);

    // Look for the completion within the bound
    done = 0;
    while (!done && (cycle - start <= SL_FIRST_RSP_BOUND)) begin
      foreach (cmp_done[i]) if (cmp_done[i].tag == tag) done = 1;
      if (!done) @(posedge clk);
    end
    if (!done) begin
      wait_cycles(300 - SL_FIRST_RSP_BOUND);
      last_progress <= cycle;
      foreach (puts[i]) respond(F_WB_ACK, puts[i]);
      wait_cmp(tag, c, 1000);
      fail($sformatf("WbMtoI %0d completed %0d cycles after it was queued, bound %0d", line + 1,
                     cycle - start, SL_FIRST_RSP_BOUND));
    end
    wait_cmp(tag, c);
    $display("  WbMtoI %0d of %0d completed %0d cycles after it was queued", line + 1, WB_ENTRIES + 3,
             cycle - start);
    wait_pkt(F_PUTM, line, put);
    puts.push_back(put);
  end
  if (waits == 0) fail("the writeback entries never ran out of tokens");
  foreach (puts[i]) respond(F_WB_ACK, puts[i]);
  token_spare = 0;
  wait_idle(2000);
endtask

// Wait up to SL_FIRST_RSP_BOUND cycles from start for the completion of a
// tag. On a miss, call the release the case passes in and fail with the
// time the completion took.
task automatic bound_cmp(input sl_tag_t tag, input int start, input string what,
                         output bit done);
  done = 0;
  while (!done && (cycle - start <= SL_FIRST_RSP_BOUND)) begin
    foreach (cmp_done[i]) if (cmp_done[i].tag == tag) done = 1;
    if (!done) @(posedge clk);
  end
  if (done) $display("  %s completed %0d cycles after it was queued", what, cycle - start);
endtask

// Every request entry is held by a read whose home does not answer. An
// Evict needs no request entry, so its Cmp must still meet the bound.
task automatic case_evict_behind_reads();
  sl_tag_t tags[16];
  int lines[16] = '{4, 8, 12, 1, 5, 9, 13, 17, 2, 6, 10, 14, 3, 7, 11, 15};
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t p;
  int start;
  bit done;
  $display("case evict-behind-reads: an Evict while reads hold every request entry");
  establish(0, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  req_steady = 1;

  // Line 0's set keeps a way for the socket's copy, and the extra read waits
  // in a set whose ways are all busy, so no read recalls line 0
  if (RRT_ENTRIES != 16) fail("evict-behind-reads: written for 16 request entries");
  for (int i = 0; i < 16; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, lines[i], tags[i]);
  end
  start = cycle;
  while ((req_queue.size() != 0) || (u_dut.valid_q[RRT_ENTRIES-1:0] != '1)) begin
    @(posedge clk);
    if (cycle - start > 400) fail("evict-behind-reads: the reads did not take every request entry");
  end
  wait_cycles(20);

  tag = new_tag();
  start = cycle;
  sock_issue(SL_EVICT, 0, tag);
  bound_cmp(tag, start, "Evict", done);
  auto_home = 1;
  for (int i = 0; i < 16; i++) begin
    while (pkt_seen(lines[i])) begin
      wait_pkt(F_RD_SHARED, lines[i], p);
      respond(F_DATA_S, p);
    end
  end
  if (!done) begin
    wait_cmp(tag, c, 2000);
    fail($sformatf("Evict completed %0d cycles after it was queued, bound %0d", cycle - start,
                   SL_FIRST_RSP_BOUND));
  end
  wait_cmp(tag, c);
  if (c.state != MESI_I) fail("evict-behind-reads: Evict not completed with state I");
  for (int i = 0; i < 16; i++) wait_cmp(tags[i], c, 2000);
  wait_cycles(20);
  if (rld_holds(0)) fail("evict-behind-reads: evicted line still in the directory");
endtask

// A read into a full set recalls a line that the socket holds in S, and the
// socket drops the line as the recall snoops it. The recall's answer is
// held, and the Evict that meets the recall must be completed at once.
task automatic case_evict_behind_recall();
  sl_tag_t rd_tag;
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t rd;
  int victim = -1;
  int start;
  bit done;
  $display("case evict-behind-recall: an Evict that meets a recall whose snoop is open");
  establish(0, SL_RD_SHARED);
  establish(4, SL_RD_SHARED);
  establish(8, SL_RD_SHARED);
  establish(12, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  recall_rsp_hold = 1;

  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 16, rd_tag);
  wait_pkt(F_RD_SHARED, 16, rd);
  start = cycle;
  while (recall_queue.size() == 0) begin
    @(posedge clk);
    if (cycle - start > 400) fail("evict-behind-recall: the recall did not snoop the socket");
  end
  for (int l = 0; l <= 12; l += 4) if (recall_expected[l]) victim = l;
  if (victim < 0) fail("evict-behind-recall: no line of the set was recalled");

  tag = new_tag();
  start = cycle;
  sock_issue(SL_EVICT, victim, tag);
  bound_cmp(tag, start, "Evict", done);
  if (!done) begin
    wait_cycles(200 - SL_FIRST_RSP_BOUND);
    recall_rsp_hold <= 1'b0;
    wait_cmp(tag, c, 1000);
    fail($sformatf("Evict completed %0d cycles after it was queued, bound %0d", cycle - start,
                   SL_FIRST_RSP_BOUND));
  end
  wait_cmp(tag, c);
  if (c.state != MESI_I) fail("evict-behind-recall: Evict not completed with state I");

  // The socket's clean answer ends the recall, and no PutM follows. The
  // hold is released after the edge, so that the answer's data flag is
  // drawn before the tracker samples it.
  wait_cycles(40);
  recall_rsp_hold <= 1'b0;
  respond(F_DATA_S, rd);
  wait_cmp(rd_tag, c);
  wait_cycles(60);
  if (pkt_seen(victim)) fail("evict-behind-recall: a packet sent for the evicted line");
  if (rld_holds(victim)) fail("evict-behind-recall: evicted line still in the directory");
endtask

// Two reads into two full sets recall one line each, and the snoop engine
// takes no recall, so one recall waits in the snoop register and the other
// behind it. The socket then evicts the second victim. Its Evict is
// completed at once and that recall is dropped without a snoop.
task automatic case_evict_before_recall_snoop();
  sl_tag_t rd_tags[2];
  pkt_t rd[2];
  sl_tag_t tag;
  cmp_rec_t c;
  int victim = -1;
  int entry = -1;
  int seen;
  int start;
  bit done;
  $display("case evict-before-recall-snoop: an Evict that meets a recall before its snoop drops it");
  for (int l = 0; l < 8; l++) establish((l % 2) + 4 * (l / 2), SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  recall_hold = 1;
  for (int i = 0; i < 2; i++) begin
    rd_tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, 16 + i, rd_tags[i]);
  end
  for (int i = 0; i < 2; i++) wait_pkt(F_RD_SHARED, 16 + i, rd[i]);

  // Find the recall that waits behind the one in the snoop register
  start = cycle;
  while (entry < 0) begin
    @(negedge clk);
    for (int e = RRT_ENTRIES; e < RRT_ENTRIES + WB_ENTRIES; e++) begin
      if (u_dut.valid_q[e] && (u_dut.state_q[e] == bnc_rrt_pkg::ST_RC_SNOOP) &&
          u_dut.u_side.rc_hold_q && (int'(u_dut.u_side.rc_hold_slot_q) != e - RRT_ENTRIES))
        entry = e;
    end
    if (cycle - start > 400) fail("evict-before-recall-snoop: no recall waits behind the snoop register");
  end
  victim = line_index(u_dut.line_q[entry]);
  seen = recalls_seen;

  tag = new_tag();
  start = cycle;
  sock_issue(SL_EVICT, victim, tag);
  bound_cmp(tag, start, "Evict", done);
  if (!done) fail($sformatf("Evict not completed within %0d cycles", SL_FIRST_RSP_BOUND));
  wait_cmp(tag, c);

  // Only the recall in the snoop register snoops the socket
  recall_hold = 0;
  foreach (rd[i]) respond(F_DATA_S, rd[i]);
  foreach (rd_tags[i]) wait_cmp(rd_tags[i], c);
  wait_cycles(100);
  if (recalls_seen != seen + 1)
    fail($sformatf("evict-before-recall-snoop: %0d recall snoops after the Evict, expected 1",
                   recalls_seen - seen));
  if (pkt_seen(victim)) fail("evict-before-recall-snoop: a packet sent for the evicted line");
  if (rld_holds(victim)) fail("evict-before-recall-snoop: evicted line still in the directory");
  recall_expected[victim] = 1'b0;
endtask

// Fifteen reads are answered together while the directory port is held,
// and a WbMtoI arrives meanwhile. The port then takes one request in six
// cycles, as a busy bank would, and the updates of the fifteen entries must
// not hold the WbMtoI's check past the bound.
task automatic case_check_behind_updates();
  sl_tag_t tags[15];
  pkt_t p[15];
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t put;
  int start;
  bit done;
  $display("case check-behind-updates: a WbMtoI's check while fifteen read entries update the directory");
  establish(0, SL_RD_OWN);
  wait_cycles(40);
  auto_home = 0;
  req_steady = 1;
  for (int i = 0; i < 15; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, i + 1, tags[i]);
  end
  for (int i = 0; i < 15; i++) wait_pkt(F_RD_SHARED, i + 1, p[i]);
  wait_cycles(20);

  rld_stall = 1;
  for (int i = 0; i < 15; i++) respond(F_DATA_S, p[i]);
  wait_cycles(15);
  tag = new_tag();
  start = cycle;
  sock_issue(SL_WB_MTOI, 0, tag);
  wait_cycles(10);
  rld_ready_period = 6;
  rld_stall = 0;
  bound_cmp(tag, start, "WbMtoI", done);
  if (!done) begin
    wait_cmp(tag, c, 1000);
    fail($sformatf("WbMtoI completed %0d cycles after it was queued, bound %0d", cycle - start,
                   SL_FIRST_RSP_BOUND));
  end
  wait_cmp(tag, c);
  rld_ready_period = 0;
  for (int i = 0; i < 15; i++) wait_cmp(tags[i], c);
  wait_pkt(F_PUTM, 0, put);
  respond(F_WB_ACK, put);
  wait_idle(2000);
endtask

// The directory port is held while the socket writes a line back, so the
// writeback check cannot be answered. The WbMtoI's Cmp must still meet the
// bound. The socket then reads the line again and a forward for the line
// arrives, both while the check is held. The read waits behind the
// writeback, and the forward is retried and then served from its data.
task automatic case_wb_cmp_before_check();
  sl_tag_t wb_tag;
  sl_tag_t rd_tag;
  cmp_rec_t c;
  pkt_t put;
  pkt_t rd;
  logic [2:0] result;
  lb_id_t buffer;
  int start;
  bit done;
  $display("case wb-cmp-before-check: a WbMtoI completed while its check is held");
  establish(0, SL_RD_OWN);
  wait_cycles(40);
  auto_home = 0;
  rld_stall = 1;
  wb_tag = new_tag();
  start = cycle;
  sock_issue(SL_WB_MTOI, 0, wb_tag);
  bound_cmp(wb_tag, start, "WbMtoI", done);
  if (!done) begin
    wait_cycles(200 - SL_FIRST_RSP_BOUND);
    rld_stall = 0;
    wait_cmp(wb_tag, c, 1000);
    fail($sformatf("WbMtoI completed %0d cycles after it was queued, bound %0d", cycle - start,
                   SL_FIRST_RSP_BOUND));
  end
  wait_cmp(wb_tag, c);

  // Read the line again and send a forward while the check is held
  rd_tag = new_tag();
  sock_issue(SL_RD_SHARED, 0, rd_tag);
  wait_cycles(10);
  send_probe(F_FWD_RD_OWN, 0, result, buffer);
  expect_result(result, PROBE_RETRY, "forward that meets a writeback under check");
  wait_cycles(30);
  if (pkt_seen(0)) fail("wb-cmp-before-check: packet sent for the line while its check is held");

  // The check finds the line in M, so the data goes home, and the home,
  // which forwarded the line, answers stale
  rld_stall = 0;
  wait_pkt(F_PUTM, 0, put);
  respond(F_WB_ACK, put, 0, 1);
  forever begin
    send_probe(F_FWD_RD_OWN, 0, result, buffer);
    if (result != PROBE_RETRY) break;
    wait_cycles(8);
  end
  expect_result(result, PROBE_WRITEBACK, "forward after the check");
  if (buffer != put.buffer) fail("wb-cmp-before-check: forward served from another buffer");
  expect_quiet(0, 30, "read before the forward is served");
  mem_version[0] = next_version++;
  min_version[0] = mem_version[0];
  pulse_served(0);
  putm_open[0] = 1'b0;
  wait_pkt(F_RD_SHARED, 0, rd);
  respond(F_DATA_S, rd);
  wait_cmp(rd_tag, c);
  if (c.state != MESI_S) fail("wb-cmp-before-check: read after the writeback not granted S");
endtask

// Twenty reads of four lines complete with data while the link agent sends
// nothing, as with no DAT credit, so their completions hold the completion
// slots. A WbMtoI then arrives, and its Cmp must be handed over within the
// edges that the link agent's own bound leaves of SL_FIRST_RSP_BOUND.
task automatic case_wb_cmp_behind_reads();
  localparam int HandOverBound = SL_FIRST_RSP_BOUND - 55;
  sl_tag_t tags[20];
  pkt_t p[4];
  sl_tag_t tag;
  cmp_rec_t c;
  pkt_t put;
  int taken;
  int handed;
  $display("case wb-cmp-behind-reads: a WbMtoI while read completions hold the completion slots");
  establish(0, SL_RD_OWN);
  wait_cycles(40);
  auto_home = 0;
  req_steady = 1;
  for (int i = 0; i < 20; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, 1 + i % 4, tags[i]);
  end
  for (int i = 0; i < 4; i++) wait_pkt(F_RD_SHARED, 1 + i, p[i]);
  wait_cycles(20);
  sent_hold = 1;
  for (int i = 0; i < 4; i++) respond(F_DATA_S, p[i]);
  wait_cycles(100);
  $display("  %0d read completions handed over with none sent", cmp_pending.size());

  tag = new_tag();
  sock_issue(SL_WB_MTOI, 0, tag);
  taken = -1;
  handed = -1;
  for (int n = 0; (n < 200) && (handed < 0); n++) begin
    @(negedge clk);
    if (req.valid && req.ready && (req.tag == tag)) taken = cycle;
    if ((taken >= 0) && cmp.valid && cmp.ready && (cmp.tag == tag)) handed = cycle;
  end
  sent_hold = 0;
  if (taken < 0) fail("wb-cmp-behind-reads: WbMtoI not taken");
  if ((handed < 0) || (handed - taken > HandOverBound))
    fail($sformatf("WbMtoI Cmp handed over %0d cycles after the tracker took it, bound %0d",
                   (handed < 0) ? -1 : handed - taken, HandOverBound));
  $display("  WbMtoI Cmp handed over %0d cycles after the tracker took it", handed - taken);
  wait_cmp(tag, c);
  for (int i = 0; i < 20; i++) wait_cmp(tags[i], c);
  wait_pkt(F_PUTM, 0, put);
  respond(F_WB_ACK, put);
  req_steady = 0;
  wait_idle(2000);
endtask

// The link agent's data queue stays full, as while the socket returns no DAT
// credit, and read completions with data wait in the tracker. A WbMtoI and
// an Evict must still get their Cmps within the hand-over bound.
task automatic case_wb_cmp_behind_data();
  localparam int HandOverBound = SL_FIRST_RSP_BOUND - 55;
  sl_tag_t tags[8];
  pkt_t p[4];
  sl_tag_t tag;
  sl_op_e op;
  cmp_rec_t c;
  int taken;
  int handed;
  $display("case wb-cmp-behind-data: a WbMtoI and an Evict while the data queue is full");
  establish(0, SL_RD_OWN);
  establish(5, SL_RD_SHARED);
  wait_cycles(40);
  auto_home = 0;
  req_steady = 1;
  data_hold = 1;
  for (int i = 0; i < 8; i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, 1 + i % 4, tags[i]);
  end
  for (int i = 0; i < 4; i++) wait_pkt(F_RD_SHARED, 1 + i, p[i]);
  for (int i = 0; i < 4; i++) respond(F_DATA_S, p[i]);
  auto_home = 1;
  wait_cycles(60);
  $display("  %0d completions with data queued, %0d accepted in all, data offered %0d", data_queued,
           cmp_accepted, cmp.valid && cmp_may_data);
  if (data_queued < DataQueueDepth - 1) fail("wb-cmp-behind-data: the data queue did not fill");

  for (int round = 0; round < 2; round++) begin
    op = (round == 0) ? SL_WB_MTOI : SL_EVICT;
    tag = new_tag();
    sock_issue(op, (round == 0) ? 0 : 5, tag);
    taken = -1;
    handed = -1;
    for (int n = 0; (n < 200) && (handed < 0); n++) begin
      @(negedge clk);
      if (req.valid && req.ready && (req.tag == tag)) taken = cycle;
      if ((taken >= 0) && cmp.valid && cmp.ready && (cmp.tag == tag)) handed = cycle;
    end
    if (taken < 0) fail($sformatf("wb-cmp-behind-data: %s not taken", op.name()));
    if ((handed < 0) || (handed - taken > HandOverBound))
      fail($sformatf("%s Cmp handed over %0d cycles after the tracker took it, bound %0d",
                     op.name(), (handed < 0) ? -1 : handed - taken, HandOverBound));
    $display("  %s Cmp handed over %0d cycles after the tracker took it", op.name(),
             handed - taken);
    wait_cmp(tag, c);
  end

  data_hold = 0;
  for (int i = 0; i < 8; i++) wait_cmp(tags[i], c);
  req_steady = 0;
  wait_idle(2000);
endtask

task automatic case_free_before_sent();
  sl_tag_t tags[RRT_ENTRIES];
  sl_tag_t extra;
  cmp_rec_t c;
  pkt_t p;
  int accepted;
  int sent_before;
  int start;
  $display("case free-before-sent: a full tracker frees its entries before their responses are sent");
  auto_home = 1;
  sent_hold = 1;
  accepted = cmp_accepted;
  sent_before = cmp_done.size();
  for (int i = 0; i < int'(RRT_ENTRIES); i++) begin
    tags[i] = new_tag();
    sock_issue(SL_RD_SHARED, i, tags[i]);
  end
  start = cycle;
  while (cmp_accepted - accepted < int'(RRT_ENTRIES)) begin
    @(posedge clk);
    if (cycle - start > 2000) fail("link agent did not take every deferred response");
  end
  $display("  %0d deferred responses taken and none sent by cycle %0d", RRT_ENTRIES, cycle);
  start = cycle;
  extra = new_tag();
  sock_issue(SL_RD_SHARED, RRT_ENTRIES, extra);
  wait_pkt(F_RD_SHARED, RRT_ENTRIES, p, 200);
  $display("  a new read left %0d cycles after the responses were taken", cycle - start);
  if (cmp_done.size() != sent_before) fail("a completion was sent while sent pulses were held");
  sent_hold = 0;
  for (int i = 0; i < int'(RRT_ENTRIES); i++) wait_cmp(tags[i], c);
  wait_cmp(extra, c);
  fab_log.delete();
endtask

// Drain checks that hold after any traffic
// Three refused reads of one line are looked up on consecutive cycles. The
// second and third lookups are duplicates, so only the first slot may give
// back the way, and every token must come back.
task automatic case_refused_duplicates();
  int line = LINES + 2;
  int w;
  $display("case refused-duplicates: three refused lookups of one line back to back");
  forced_refused_line = line;
  forced_refused = 3;
  wait_cycles(60);
  w = rld_find(line_n(line));
  if (w >= 0 && rld_row[set_of(line_n(line))][w].busy)
    fail("refused duplicate lookups left their line's way busy");
  if (int'(u_dut.tokens_q) != WB_ENTRIES)
    fail($sformatf("%0d of %0d recall tokens back after refused lookups", u_dut.tokens_q, WB_ENTRIES));
endtask

task automatic check_drained();
  wait_cycles(60);
  if (tag_open.size() != 0) fail("requests left open");
  if (buffers_out != 0) fail($sformatf("%0d pool buffers never freed", buffers_out));
  for (int s = 0; s < RLD_SETS; s++) begin
    for (int w = 0; w < RLD_WAYS; w++) begin
      if (rld_row[s][w].valid && rld_row[s][w].busy) begin
        fail($sformatf(
             "directory way of line %0d left busy after traffic", line_index(rld_row[s][w].line)));
      end
    end
  end
  for (int l = 0; l < LINES; l++) begin
    if (sock_state[l] != SK_I && !rld_holds(l))
      fail($sformatf("line %0d in the socket but not in the directory", l));
  end
  if (u_dut.valid_q != '0) fail("tracker entries left valid");
  if (remote_reads != reads_sent) fail("remote read events differ from requests sent");
endtask

// Victims ahead of the writeback's line and the delay before the directory answers
int victim_rounds[5][2] = '{'{12, 0}, '{12, 5}, '{12, 11}, '{8, 3}, '{4, 0}};

initial begin
  if (!$value$plusargs("test=%s", test_name)) test_name = "rrt";
  $display("%s: RRT_ENTRIES=%0d", test_name, RRT_ENTRIES);
  reset_all();
  wait_cycles(5);
  if (test_name inside {"rrt_directed", "rrt"}) begin
    case_merge();
    check_drained();
    reset_all();
    case_refused_duplicates();
    check_drained();
    reset_all();
    case_park();
    case_use_once();
    check_drained();
    reset_all();
    case_merge_look_use_once();
    check_drained();
    reset_all();
    case_late_look_use_once();
    check_drained();
    reset_all();
    case_inv_after_data();
    case_no_merge_after_inv();
    check_drained();
    reset_all();
    case_release_in_stream();
    check_drained();
    reset_all();
    case_use_once_behind_wb();
    check_drained();
    reset_all();
    case_upgrade_inv();
    case_upgrade_miss();
    check_drained();
    reset_all();
    case_late_upgrade();
    check_drained();
    reset_all();
    case_upgrade_after_look_inv();
    check_drained();
    reset_all();
    case_upgrade_look_empty();
    check_drained();
    reset_all();
    case_error_behind_grant();
    check_drained();
    reset_all();
    case_inv_behind_grant();
    check_drained();
    reset_all();
    case_error_behind_wb();
    check_drained();
    reset_all();
    case_error_upgrade_behind_grant();
    check_drained();
    reset_all();
    case_stale_wback();
    case_wait_behind_wb();
    check_drained();
    reset_all();
    case_recall();
    check_drained();
    reset_all();
    case_busy_set();
    check_drained();
    reset_all();
    case_recall_wait();
    check_drained();
    reset_all();
    foreach (victim_rounds[i]) begin
      case_victim_behind_check(victim_rounds[i][0], victim_rounds[i][1]);
      check_drained();
      reset_all();
    end
    case_poll_behind_victims();
    check_drained();
    reset_all();
    case_wb_behind_recall();
    check_drained();
    reset_all();
    case_wb_behind_answered_recall();
    check_drained();
    reset_all();
    case_wb_behind_open_recall();
    check_drained();
    reset_all();
    case_grant_behind_recall_snoop();
    check_drained();
    reset_all();
    case_evict_alone();
    case_lend_other();
    check_drained();
    reset_all();
    case_probe_victim();
    check_drained();
    reset_all();
    case_probe_empty_recall();
    case_crossing();
    check_drained();
    reset_all();
    case_crossing_answered();
    case_wb_after_answer();
    case_evict();
    case_timeout();
    check_drained();
    reset_all();
    case_fair_send();
    check_drained();
    reset_all();
    case_free_before_sent();
    check_drained();
    reset_all();
    case_putm_refused();
    check_drained();
    reset_all();
    case_recall_refused();
    check_drained();
    reset_all();
    case_victim_at_i(1'b1);
    check_drained();
    reset_all();
    case_victim_at_i(1'b0);
    check_drained();
    reset_all();
    case_forward_at_done();
    check_drained();
    $display("case reset: reset in mid-traffic, then a request in the first cycle after reset");
    reset_all();
    fork
      run_random(100000, 1'b1);
    join_none
    wait_cycles(400);
    disable fork;
    drive_at_reset_exit = 1;
    rst_n <= 1'b0;
    wait_cycles(3);
    reset_all_models();
    sock_issue(SL_RD_SHARED, 2, new_tag());
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!(req.valid && req.ready)) fail("request in the first cycle after reset not taken");
    drive_at_reset_exit = 0;
    wait_idle(4000);
    check_drained();
  end else if (test_name == "rrt_wb_bound") begin
    case_wb_bound();
    check_drained();
  end else if (test_name == "rrt_evict_bound") begin
    case_evict_behind_reads();
    check_drained();
  end else if (test_name == "rrt_evict_recall") begin
    case_evict_behind_recall();
    check_drained();
    reset_all();
    case_evict_before_recall_snoop();
    check_drained();
  end else if (test_name == "rrt_check_bound") begin
    case_check_behind_updates();
    check_drained();
  end else if (test_name == "rrt_wb_cmp_first") begin
    case_wb_cmp_before_check();
    check_drained();
    reset_all();
    case_wb_cmp_behind_reads();
    check_drained();
  end else if (test_name == "rrt_wb_cmp_behind_data") begin
    case_wb_cmp_behind_data();
    check_drained();
  end else begin
    automatic int seeds[$] = '{1, 7, 23};
    foreach (seeds[i]) begin
      $display("random run %0d of %0d", i + 1, seeds.size());
      void'($urandom(seeds[i]));
      reset_all();
      reads_sent   = 0;
      remote_reads = 0;
      look_random = 1;
      token_spare = 4;
      token_give_random = 1;
      run_random(test_name == "rrt_random_128" ? 6000 : 3000, 1'b1);
      look_random = 0;
      token_spare = 0;
      token_give_random = 0;
      check_drained();
    end
  end
  $display("PASS %s", test_name);
  $finish;
end

// Event trace for debugging a failing case


always @(posedge clk) begin
  if (trace_on && rst_n) begin
    if (req.valid && req.ready)
      $display(
          "%0d req %s tag %0d line %0d",
          cycle,
          req.opcode.name(),
          req.tag,
          line_index(
              line_of(req.addr)
          )
      );
    if (fab_req.valid && fab_req.ready)
      $display(
          "%0d fab %s txn %0d line %0d",
          cycle,
          fab_req.pkt.hdr.opcode.name(),
          fab_req.pkt.hdr.req_txn,
          line_index(
              line_of(fab_req.pkt.hdr.addr)
          )
      );
    if (fab_rsp.valid)
      $display("%0d rsp %s txn %0d", cycle, fab_rsp.pkt.hdr.opcode.name(), fab_rsp.pkt.hdr.req_txn);
    if (cmp.valid && cmp.ready)
      $display(
          "%0d cmp tag %0d state %s keep %0d", cycle, cmp.tag, cmp.state.name(), cmp.keep_buffer
      );
    if (rld.req_valid && rld.req_ready)
      $display(
          "%0d rld %s line %0d id %0d",
          cycle,
          rld.req_op.name(),
          line_index(
              rld.req_line
          ),
          rld.req_id
      );
    for (int e = 0; e < RRT_ENTRIES + WB_ENTRIES; e++) begin
      if (u_dut.valid_q[e])
        $display(
            "%0d   e%0d %s prev %0d next %0d tok %0d todo %0d pend %0d way %0d own %0d wl %0d out %0d",
            cycle,
            e,
            u_dut.state_q[e].name(),
            u_dut.has_prev_q[e],
            u_dut.view.has_next_q[e],
            u_dut.token_q[e],
            u_dut.view.rld_todo_q[e],
            u_dut.rld_pending_q[e],
            u_dut.way_ok_q[e],
            ,
            u_dut.view.own_done_q[e],
            u_dut.view.wl_any_q[e],
            u_dut.cmp_out_q[e],
            " lent %0d served %0d buf %0d wbc %0d",
            u_dut.view.lent_q[e],
            u_dut.view.served_q[e],
            u_dut.buf_held_q[e],
            u_dut.view.wb_cmp_q[e]
        );
    end
  end
end
