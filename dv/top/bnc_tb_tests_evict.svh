// Top-level cases of export directory eviction and read rate

// Wait until a hold has caught the given number of packets
task automatic wait_held_count(tb_hold hold, int count, string what);
  for (int waited = 0; hold.held.size() < count; waited++) begin
    if (waited > watchdog_limit)
      tb_fail($sformatf("%s: the switch caught %0d of %0d packets", what, hold.held.size(), count));
    @(posedge clk);
  end
endtask

// Wait until the watched packet reaches the watched controller
task automatic wait_watched(string what);
  for (int waited = 0; watch_at == 0; waited++) begin
    if (waited > watchdog_limit) tb_fail($sformatf("%s never reached node %0d", what, watch_node));
    @(posedge clk);
  end
endtask

// The first grant of a line to a node at or after a cycle
function automatic tb_pkt grant_since(int home, int dst, line_addr_t line, longint unsigned since);
  foreach (fabric.log[i]) begin
    tb_pkt packet;
    packet = fabric.log[i];
    if (packet.hdr.opcode inside {F_DATA_M, F_GRANT_M} && int'(packet.hdr.src) == home &&
        int'(packet.hdr.dst) == dst && line_of(
            packet.hdr.addr
        ) == line && packet.arrived >= since)
      return packet;
  end
  return null;
endfunction

// A back-invalidation of home 0's export directory crossing an Upgrade from
// node 1. The other fifteen ways of the set are kept busy, so the read of a
// seventeenth line can only evict the requester's line. Node 2 owns most of
// them, and reads of those lines wait at the home for forwards that the
// switch holds. The home tracker's pool class admits only so many such reads,
// so the ways left over are held by socket snoops at the home whose Invs the
// switch holds. With the Upgrade first, the switch stops node 0's forward
// credits, so the Inv cannot leave until the Upgrade has reached the home.
task automatic test_evict_upgrade(bit upgrade_first, bit vector_mode);
  localparam int REQUESTER = 1;
  localparam int OWNER = 2;
  localparam int READER = 3;
  localparam int SETTLE = 300;
  localparam int SNP_CREDITS = 4;
  string what;
  line_addr_t line;
  line_addr_t fresh;
  line_addr_t busy[$];
  line_addr_t snooped[$];
  int sharers[$];
  int ht_reads;
  int forward_ways;
  tb_cop writes[$];
  tb_cop snoops[$];
  tb_cop upgrade;
  tb_cop fresh_read;
  tb_hold upgrade_hold;
  tb_hold forward_hold;
  tb_hold snoop_hold;
  tb_hold inv_hold;
  tb_pkt inv;
  tb_pkt grant;
  longint unsigned since;
  longint unsigned upgrade_in;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int expected_count;
  int seen_count;
  what = $sformatf(
      "Upgrade %s the Inv, %s",
      upgrade_first ? "before" : "after",
      vector_mode ? "pair vector" : "exact pointer"
  );

  // Split the busy ways between held forwards and held snoops. The home
  // tracker holds at most LB_ENTRIES/8 plus the pool's shared part of reads
  // ("Architecture", Line buffer pool), and the read of the seventeenth line
  // needs one of them.
  ht_reads = int'(LB_ENTRIES) / 8 + int'(LB_ENTRIES) - (3 * (int'(LB_ENTRIES) / 8) + 35 +
             2 * (int'(LB_ENTRIES) / 32));
  forward_ways = ht_reads - 1 < DIR_WAYS - 1 ? ht_reads - 1 : DIR_WAYS - 1;
  if (DIR_WAYS - 1 - forward_ways > SNP_CREDITS)
    tb_fail($sformatf("%s: %0d busy ways need more snoops than the socket has SNP credit", what,
                      DIR_WAYS - 1 - forward_ways));
  $display("%s: %0d ways busy with held forwards and %0d with held snoops", what, forward_ways,
           DIR_WAYS - 1 - forward_ways);

  // Sharers past four need node models
  if (vector_mode) setup_nodes(8);

  // Give node 0 only as many forward credits as there are busy ways
  fabric.ports[0][0].rx_capacity[int'(VN_FWD)] = DIR_WAYS - 1;
  start_machine(ROUTE_PORT0);

  line  = tb_line(0, 600);
  fresh = tb_line(0, 600 + DIR_WAYS * int'(EXD_SETS));
  for (int k = 1; k < DIR_WAYS; k++) begin
    if (k <= forward_ways) busy.push_back(tb_line(0, 600 + k * int'(EXD_SETS)));
    else snooped.push_back(tb_line(0, 600 + k * int'(EXD_SETS)));
  end

  // Fill the set
  foreach (busy[k]) writes.push_back(issue(OWNER, k % 4, OP_STORE, busy[k]));
  foreach (writes[k]) wait_op(writes[k], "owner write");
  foreach (snooped[k]) run_op(READER, k % 4, OP_LOAD, snooped[k], "reader of a snooped line");
  if (vector_mode) sharers = '{REQUESTER, 3, 4, 5, 6, 7};
  else sharers = '{REQUESTER};
  share_line(line, sharers, "sharer");
  tb_note($sformatf("%s: set of line %h full", what, line));

  // Hold the Upgrade in the switch
  upgrade_hold = fabric.hold(F_UPGRADE, 0, 0, line, 1);
  upgrade = issue(REQUESTER, 0, OP_STORE, line);
  wait_held(upgrade_hold, what);

  // Mark the other fifteen ways busy
  forward_hold = fabric.hold(F_FWD_RD_SHARED, OWNER, 1, line, forward_ways);
  if (upgrade_first) fabric.freeze_credits(0, int'(VN_FWD), 1);
  else inv_hold = fabric.hold(F_INV, REQUESTER, 0, line, 1);
  foreach (busy[k]) sockets[k%2?REQUESTER : READER].stream_lines.push_back(busy[k]);
  sockets[REQUESTER].stream_window = DIR_WAYS;
  sockets[READER].stream_window = DIR_WAYS;
  wait_held_count(forward_hold, forward_ways, "forwards of the busy lines");
  if (snooped.size() != 0) begin
    snoop_hold = fabric.hold(F_INV, READER, 1, line, snooped.size());
    foreach (snooped[k]) snoops.push_back(issue(0, k % 4, OP_STORE, snooped[k]));
    wait_held_count(snoop_hold, snooped.size(), "Invs of the home's snoops");
  end
  if (upgrade_first && fabric.ports[0][0].held[int'(VN_FWD)] != DIR_WAYS - 1)
    tb_fail($sformatf(
            "%s: node 0 still has forward credit, %0d of %0d switch buffers taken",
            what,
            fabric.ports[0][0].held[int'(VN_FWD)],
            DIR_WAYS - 1
            ));
  foreach (snoops[k])
    if (snoops[k].done)
      tb_fail($sformatf("%s: node 0's store to line %h completed before its Inv", what,
                        snooped[k]));
  tb_note($sformatf("%s: fifteen ways busy", what));

  // Evict the requester's line
  since = tb_cycle;
  fresh_read = issue(READER, 0, OP_LOAD, fresh);
  wait_op(fresh_read, "read that takes the victim");
  if (upgrade_first) begin
    wait_cycles(SETTLE);
    if (count_packets(F_INV, 0, -1, line) != 0)
      tb_fail($sformatf("%s: an Inv left node 0 without forward credit", what));
  end else begin
    wait_held(inv_hold, what);
  end

  // Release the Upgrade and let it reach the home
  watch_node = 0;
  watch_opcode = F_UPGRADE;
  watch_line = line;
  watch_at = 0;
  watch_snoop_at = 0;
  fabric.release_hold(upgrade_hold);
  wait_watched("the Upgrade");
  upgrade_in = watch_at;
  watch_node = -1;
  tb_note($sformatf("%s: Upgrade at the home", what));

  // The Upgrade waits behind the eviction
  wait_cycles(SETTLE);
  grant = grant_since(0, REQUESTER, line, since);
  if (grant != null)
    tb_fail($sformatf(
            "%s: %s to node %0d while the eviction waits for its InvAck",
            what,
            grant.hdr.opcode.name(),
            REQUESTER
            ));
  if (upgrade.done) tb_fail($sformatf("%s: the store completed while the eviction was open", what));
  if (upgrade_first) fabric.freeze_credits(0, int'(VN_FWD), 0);
  else fabric.release_hold(inv_hold);

  // DataM after the back-invalidation
  wait_op(upgrade, what);
  inv = find_packet(F_INV, 0, REQUESTER, line);
  if (inv == null) tb_fail($sformatf("%s: no Inv from node 0 to node %0d", what, REQUESTER));
  if (upgrade_first ? inv.arrived <= upgrade_in : inv.arrived >= upgrade_in)
    tb_fail($sformatf(
            "%s: the Inv left node 0 at %0d and the Upgrade arrived at %0d",
            what,
            inv.arrived,
            upgrade_in
            ));
  if (!inv.hdr.to_home)
    tb_fail($sformatf("%s: the back-invalidation does not name the home as ack target", what));
  tb_note($sformatf("%s: Inv of line %h at the switch in cycle %0d, Upgrade at node 0 in cycle %0d",
                    what, line, inv.arrived, upgrade_in));
  expect_packet(F_INV_ACK, REQUESTER, 0, line, what);
  grant = grant_since(0, REQUESTER, line, since);
  if (grant == null || grant.hdr.opcode != F_DATA_M)
    tb_fail($sformatf(
            "%s: the Upgrade got %s, expected DataM",
            what,
            grant == null ? "no grant" : grant.hdr.opcode.name()
            ));
  if (grant.arrived < inv.arrived)
    tb_fail($sformatf("%s: DataM left the home before the Inv", what));
  if (grant.hdr.ack_cnt != 0)
    tb_fail($sformatf(
            "%s: DataM ack count %0d after the eviction, expected 0", what, grant.hdr.ack_cnt));
  if (sockets[REQUESTER].core_state(0, line) != MESI_M)
    tb_fail($sformatf(
            "%s: the store left core 0 in %s", what, sockets[REQUESTER].core_state(0, line).name()
            ));

  // Every marked node, and only those, was invalidated
  if (vector_mode) vector_targets(0, -1, sharers, expected, expected_count);
  else begin
    foreach (expected[n]) expected[n] = 0;
    expected[REQUESTER] = 1;
  end
  inv_targets_seen(0, -1, 1, line, since, seen, seen_count);
  check_targets(what, expected, seen);
  tb_note($sformatf("%s: DataM after %0d Invs of the eviction", what, seen_count));

  // Free the busy lines and read everything back
  fabric.release_hold(forward_hold);
  if (snooped.size() != 0) fabric.release_hold(snoop_hold);
  drain(what);
  sweep_all(line);
  sweep_all(fresh);
  foreach (snooped[k]) busy.push_back(snooped[k]);
  final_sweep(busy);
endtask

// Back-invalidations a home sent at or after a cycle
function automatic int back_invalidations(int home, longint unsigned since);
  int count;
  count = 0;
  foreach (fabric.log[i])
  if (fabric.log[i].hdr.opcode == F_INV && fabric.log[i].hdr.to_home &&
      int'(fabric.log[i].hdr.src) == home && fabric.log[i].arrived >= since)
    count++;
  return count;
endfunction

// Remote lines that node n streams, spread over the other three homes
function automatic void stream_remote(int n, int base, int count, int window);
  for (int k = 0; k < count; k++)
  sockets[n].stream_lines.push_back(tb_line((n + 1 + k % 3) % NODES, base + n * 'h10000 + k));
  sockets[n].stream_window = window;
endfunction

// Wait until every node has completed the given number of stream reads
task automatic wait_streamed(int reads, longint unsigned limit, string what);
  longint unsigned start;
  start = tb_cycle;
  for (int n = 0; n < NODES; n++) begin
    while (sockets[n].stream_done < longint'(reads)) begin
      if (tb_cycle - start > limit)
        tb_fail($sformatf(
                "%s: node %0d completed %0d of %0d reads in %0d cycles",
                what,
                n,
                sockets[n].stream_done,
                reads,
                limit
                ));
      @(posedge clk);
    end
  end
  tb_note($sformatf("%s: %0d reads per node in %0d cycles", what, reads, tb_cycle - start));
endtask

// Read rate of four nodes that each stream reads of remote lines, with a
// fabric round trip of 240 cycles. With spill set, the rate is measured only
// after every home has had more new lines than its export directory holds.
task automatic measure_read_rate(bit spill, output real worst);
  localparam int ROUND_TRIP = 240;
  localparam int WARM_UP = 3000;
  localparam int WINDOW = 8000;
  int latency;
  int capacity;
  longint unsigned window_start;
  longint unsigned done_start[NODES];
  longint unsigned latency_start[NODES];
  longint unsigned flits_start[NODES][FAB_PORTS][2];
  real rate[NODES];
  worst = 1.0;
  capacity = DIR_WAYS * int'(EXD_SETS);
  for (int n = 0; n < NODES; n++) begin
    sockets[n].rx_capacity = '{16, 16, 16, 16};
    sockets[n].defer_pct   = 0;
  end
  start_machine(ROUTE_BOTH);

  // Calibrate the switch latency from one unloaded read per pair of nodes
  latency = 20;
  for (int round = 0; round < 2; round++) begin
    fabric.latency_min = '{latency, latency, latency};
    fabric.latency_max = '{latency, latency, latency};
    rt_sum = 0;
    rt_count = 0;
    rt_max = 0;
    measure_rt = 1;
    for (int n = 0; n < NODES; n++)
    for (int h = 0; h < NODES; h++)
    if (h != n) run_op(n, 0, OP_LOAD, tb_line(h, 500 + 8 * round + n), "round trip probe");
    measure_rt = 0;
    if (rt_count == 0) tb_fail("no round trip measured");
    $display("switch latency %0d: fabric round trip %0d cycles on average, %0d at most", latency,
             rt_sum / rt_count, rt_max);
    if (round == 0) latency += (ROUND_TRIP - int'(rt_sum / rt_count)) / 2;
  end
  if (latency < 1) tb_fail("the unloaded round trip is over 240 cycles with no switch latency");

  // Stream reads of distinct remote lines from every node
  fabric.keep_log = spill;
  track_reads = 1;
  for (int n = 0; n < NODES; n++) stream_remote(n, 'h10000, spill ? 2 * capacity : 7000, 256);
  if (spill) wait_streamed(capacity + capacity / 4, 400000, "directory fill");
  else wait_cycles(WARM_UP);
  window_start = tb_cycle;
  for (int n = 0; n < NODES; n++) begin
    done_start[n] = sockets[n].stream_done;
    latency_start[n] = sockets[n].stream_latency_sum;
    slots_to_socket[n] = 0;
    slots_from_socket[n] = 0;
    beats_to_socket[n] = 0;
    beats_from_socket[n] = 0;
    rrt_open_sum[n] = 0;
    rrt_life_sum[n] = 0;
    rrt_life_count[n] = 0;
    for (int p = 0; p < FAB_PORTS; p++) begin
      flits_start[n][p][0] = fabric.ports[n][p].accepted;
      flits_start[n][p][1] = fabric.ports[n][p].sent_new + fabric.ports[n][p].sent_replay;
    end
  end
  slot_cycles   = 0;
  measure_slots = 1;
  rrt_count_on  = 1;
  wait_cycles(WINDOW);
  measure_slots = 0;
  rrt_count_on  = 0;

  // Report each node
  for (int n = 0; n < NODES; n++) begin
    longint unsigned done;
    real mean_read;
    done = sockets[n].stream_done - done_start[n];
    rate[n] = real'(done) / real'(WINDOW);
    if (rate[n] < worst) worst = rate[n];
    mean_read = done == 0 ? 0.0 :
        real'(sockets[n].stream_latency_sum - latency_start[n]) / real'(done);
    $display("node %0d: %0.3f line reads per cycle, mean read %0.1f cycles", n, rate[n], mean_read);
    $display("node %0d: socket data beats per cycle %0.3f to the socket and %0.3f from it", n,
             real'(beats_to_socket[n]) / real'(slot_cycles),
             real'(beats_from_socket[n]) / real'(slot_cycles));
    $display("node %0d: message slots used %0.3f to the socket and %0.3f from it", n,
             real'(slots_to_socket[n]) / real'(SL_MSG_SLOTS * slot_cycles),
             real'(slots_from_socket[n]) / real'(SL_MSG_SLOTS * slot_cycles));
    for (int p = 0; p < FAB_PORTS; p++)
    $display(
        "node %0d port %0d: fabric flits per cycle %0.3f out and %0.3f in",
        n,
        p,
        real'(fabric.ports[n][p].accepted - flits_start[n][p][0]) / real'(WINDOW),
        real'(fabric.ports[n][p].sent_new + fabric.ports[n][p].sent_replay -
                     flits_start[n][p][1]) / real'(WINDOW)
    );
    $display("node %0d: %0.1f remote reads open on average, mean RRT lifetime %0.1f cycles", n,
             real'(rrt_open_sum[n]) / real'(WINDOW),
             rrt_life_count[n] == 0 ? 0.0 : real'(rrt_life_sum[n]) / real'(rrt_life_count[n]));
    if (spill)
      $display(
          "node %0d: %0d back-invalidations sent as home in the window",
          n,
          back_invalidations(
              n, window_start
          )
      );
  end
  $display("%s: worst node %0.3f line reads per cycle, target 0.45",
           spill ? "read rate with full directories" : "throughput", worst);

  // Every read still in the stream completes and is checked
  for (int n = 0; n < NODES; n++) sockets[n].stream_lines.delete();
  drain("read rate");
  track_reads = 0;
  $display("%0d loads checked, worst operation %0d cycles", model.loads_checked, model.worst);
  if (spill)
    for (int n = 0; n < NODES; n++)
      if (back_invalidations(n, window_start) == 0)
        tb_fail($sformatf("node %0d evicted no export directory entry in the window", n));
endtask

task automatic test_throughput();
  real worst;
  measure_read_rate(0, worst);
  if (worst < 0.45) tb_fail($sformatf("%0.3f line reads per cycle, below 0.45", worst));
endtask

task automatic test_throughput_evict();
  real worst;
  measure_read_rate(1, worst);
endtask

// Random traffic once the directory sets it uses are full, in 64 of the 512
// sets of both directories. Streams of new remote lines in those sets run
// for longer than the completion bound, so that a read the stream holds back
// is caught. The random working set is three times the export directory of
// each home, all in those sets, with a few hot lines drawn often.
task automatic test_random_full_dir();
  localparam int SETS_USED = 64;
  localparam int HOT = 6;
  localparam int HOT_WEIGHT = 2000;
  localparam int WINDOW = 16;
  localparam int FILL_LIMIT = 400000;
  localparam longint unsigned STREAM_CYCLES = longint'(REQ_COMPLETION_BOUND) + 8192;
  line_addr_t lines[$];
  line_addr_t hot[$];
  int sets_used[SETS_USED];
  int stride;
  int capacity;
  int fill;
  int stream_max;
  longint unsigned since;
  tb_rng pick;
  capacity = DIR_WAYS * int'(EXD_SETS);
  stride = int'(EXD_SETS > RLD_SETS ? EXD_SETS : RLD_SETS);
  fill = DIR_WAYS * SETS_USED + DIR_WAYS * SETS_USED / 8;
  pick = new(seed + 77);

  // Spread the sets so that every set index bit changes
  foreach (sets_used[j])
    sets_used[j] = j * int'(EXD_SETS) / SETS_USED + j % (int'(EXD_SETS) / SETS_USED);

  // Give each node more lines than it can read at half a line per cycle,
  // so that its stream never runs dry before it is stopped
  stream_max = int'(STREAM_CYCLES) / 2;
  tight_credits();
  start_machine(ROUTE_BOTH);

  // Fill the sets
  for (int n = 0; n < NODES; n++) begin
    for (int k = 0; k < stream_max; k++)
    sockets[n].stream_lines.push_back(tb_line(
        (n + 1 + k % 3) % NODES,
        sets_used[k%SETS_USED] + stride * (256 + 512 * n + k / SETS_USED)
    ));
    sockets[n].stream_window = WINDOW;
  end
  since = tb_cycle;
  for (int waited = 0;; waited++) begin
    bit filled;
    filled = 1;
    for (int n = 0; n < NODES; n++) if (sockets[n].stream_done < longint'(fill)) filled = 0;
    if (filled && tb_cycle - since >= STREAM_CYCLES) break;
    if (waited > FILL_LIMIT)
      tb_fail($sformatf("directory fill: not every node completed %0d reads in %0d cycles", fill,
                        FILL_LIMIT));
    @(posedge clk);
  end
  for (int n = 0; n < NODES; n++) begin
    tb_note($sformatf("directory fill: node %0d completed %0d reads", n, sockets[n].stream_done));
    sockets[n].stream_lines.delete();
  end
  drain("directory fill");
  for (int n = 0; n < NODES; n++) begin
    if (back_invalidations(n, 0) == 0)
      tb_fail($sformatf("node %0d evicted no export directory entry while filling", n));
    $display("node %0d: %0d back-invalidations while filling", n, back_invalidations(n, 0));
  end

  // Working set of three directories per home in the filled sets
  for (int h = 0; h < NODES; h++) begin
    for (int i = 0; i < HOT; i++) begin
      hot.push_back(tb_line(h, sets_used[i]));
      for (int w = 0; w < HOT_WEIGHT; w++) lines.push_back(tb_line(h, sets_used[i]));
    end
    for (int i = 0; i < 3 * capacity; i++)
    lines.push_back(tb_line(
        h, sets_used[pick.below(SETS_USED)] + stride * (256 + int'(pick.below(4096)))
    ));
  end
  $display("random working set of %0d lines per home in %0d sets, %0d of them hot",
           3 * capacity + HOT, SETS_USED, HOT);

  // Random traffic with backpressure
  since = tb_cycle;
  stress_models();
  random_traffic(1500, lines);
  drain("random traffic");
  final_sweep(hot);
  for (int n = 0; n < NODES; n++) begin
    $display("node %0d: %0d back-invalidations under random traffic", n, back_invalidations(
             n, since));
    if (back_invalidations(n, since) == 0)
      tb_fail($sformatf("node %0d evicted no export directory entry under random traffic", n));
  end
  check_stimulus(0);
endtask

task automatic run_evict_test(string name, output bit found);
  found = 1;
  case (name)
`ifdef BNC_TB_SMALL
    "top_evict_upgrade_before_ptr": test_evict_upgrade(1, 0);
    "top_evict_upgrade_after_ptr": test_evict_upgrade(0, 0);
    "top_random_full_dir": test_random_full_dir();
`endif
`ifdef BNC_TB_WIDE
    "top_evict_upgrade_before_vec": test_evict_upgrade(1, 1);
    "top_evict_upgrade_after_vec": test_evict_upgrade(0, 1);
    "top_throughput": test_throughput();
    "top_throughput_evict": test_throughput_evict();
`endif
    default: found = 0;
  endcase
endtask
