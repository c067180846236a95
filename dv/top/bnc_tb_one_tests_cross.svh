// One-controller cases of writebacks and completions meeting snoops

// Line of one remote-line directory set, way-th of the lines that share it
function automatic line_addr_t rld_set_line(int home, int index, int way);
  return tb_line(home, index + way * int'(RLD_SETS));
endfunction

function automatic int wb_answer_count(line_addr_t line);
  return socket.wb_answers.exists(line) ? socket.wb_answers[line] : 0;
endfunction

function automatic bit wb_outstanding(line_addr_t line);
  tb_sline entry;
  entry = socket.get_line(line);
  return entry.wb_out;
endfunction

task automatic wait_socket_snooped(string what);
  for (int waited = 0; socket.act_on_snoop || socket.wb_on_snoop; waited++) begin
    if (waited > watchdog_limit) tb_fail($sformatf("%s: the socket was never snooped", what));
    @(posedge clk);
  end
endtask

// Use up the controller's DAT credit with reads whose data the socket does
// not take in
task automatic block_socket_data(line_addr_t lines[$], string what);
  socket.rx_hold[3] = 1;
  foreach (lines[i]) void'(socket.push_op(1 + i % 3, OP_LOAD, lines[i]));
  for (int waited = 0; socket.granted[3] != 0; waited++) begin
    if (waited > watchdog_limit) tb_fail($sformatf("%s: the controller never used its DAT credit", what));
    @(posedge clk);
  end
endtask

// Every node reads each line, which must hold its last write
task automatic read_back(line_addr_t lines[$], string what);
  foreach (lines[i]) begin
    void'(socket.push_op(i % 4, OP_LOAD, lines[i]));
    foreach (fnodes[k])
      if (int'(tb_home_of(lines[i])) != fnodes[k].node) void'(fnodes[k].push_op(OP_LOAD, lines[i]));
  end
  drain(what);
endtask

// ---------------------------------------------------------------------
// Data answer to the snoop of an Inv
// ---------------------------------------------------------------------

// The socket's WbMtoI of a line crosses the snoop of a FwdRdShared, so the
// home lists the controller as a sharer. The socket takes in no RSP message,
// so the controller has no RSP credit for the WbMtoI's Cmp and the WbMtoI
// stays outstanding. The Inv of a later Upgrade from the reader can then
// reach the socket, which answers it with the data as well. Read completions
// of other lines wait in the controller meanwhile, and the reference model
// checks every one of them.
task automatic test_cross_inv_data();
  localparam int ROUNDS = 12;
  int reached;
  line_addr_t all[$];
  setup_nodes(TB_NODES);

  // Offer two RSP credits, so that few reads hold the pool behind their Defers
  socket.rx_capacity = '{6, 6, 2, 4};
  start_machine();
  reached = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    line_addr_t line;
    line_addr_t reads[$];
    line_addr_t owned[$];
    tb_cop writer;
    int answers;
    longint unsigned inv_snoops;
    line = tb_line(1, 'h100 + round);
    all.push_back(line);
    for (int k = 0; k < 1 + round % 5; k++) begin
      reads.push_back(tb_line(2 + k % 2, 'h400 + 32 * round + k));
      all.push_back(reads[k]);
    end
    tb_note($sformatf("round %0d: line %h, %0d reads queued behind the Inv", round, line,
                      reads.size()));

    // Take the line, and lines that other nodes will read, in M at the socket
    run_op(DUT, OP_STORE, line, "socket write");
    for (int k = 0; k < 3 * (round % 4); k++) begin
      owned.push_back(tb_line(2 + k % 2, 'h540 + 16 * round + k));
      all.push_back(owned[k]);
      run_op(DUT, OP_STORE, owned[k], "socket write");
    end

    // Use up the controller's RSP credit with the Defers of other reads
    socket.rx_hold[SL_CH_RSP] = 1;
    socket.stream_window = 32;
    for (int k = 0; k < socket.rx_capacity[SL_CH_RSP]; k++) begin
      socket.stream_lines.push_back(tb_line(3, 'h480 + 8 * round + k));
      all.push_back(tb_line(3, 'h480 + 8 * round + k));
    end
    for (int waited = 0; socket.granted[SL_CH_RSP] != 0; waited++) begin
      if (waited > watchdog_limit) tb_fail("the controller never used its RSP credit");
      @(posedge clk);
    end

    // Cross the forward with a WbMtoI, whose Cmp then waits for credit
    socket.wb_on_snoop = 1;
    socket.wb_on_snoop_line = line;
    run_op(2, OP_LOAD, line, "read forwarded to the socket");
    if (socket.wb_on_snoop) tb_fail("the forward never snooped the socket");
    if (!wb_outstanding(line)) tb_fail("the WbMtoI completed with no RSP credit");

    // Turn over snoop engine jobs and their buffers with forwards of other lines
    foreach (owned[k]) run_op(1, OP_LOAD, owned[k], "read of a line the socket owns");

    // Queue read completions in the controller
    foreach (reads[k]) socket.stream_lines.push_back(reads[k]);
    foreach (reads[k])
      for (int waited = 0; find_packet(F_DATA_S, -1, DUT, reads[k]) == null; waited++) begin
        if (waited > watchdog_limit) tb_fail($sformatf("no DataS for line %h", reads[k]));
        @(posedge clk);
      end
    wait_cycles(20);

    // Invalidate the controller's copy with an Upgrade from the reader
    answers = wb_answer_count(line);
    inv_snoops = socket.received_count(SL_SNP_INV);
    writer = fnode(2).push_op(OP_STORE, line);
    wait_op(writer, "Upgrade that invalidates the controller");
    expect_packet(F_INV, 1, DUT, line, "Upgrade that invalidates the controller");
    wait_cycles(40);
    if (wb_answer_count(line) > answers && socket.received_count(SL_SNP_INV) > inv_snoops) begin
      reached++;
      tb_note($sformatf("round %0d: SnpInv answered with the WbMtoI's data", round));
    end else begin
      tb_note($sformatf("round %0d: the Inv was acked without a data answer", round));
    end

    // Deliver the queued completions
    socket.rx_hold[SL_CH_RSP] = 0;
    drain("reads queued behind the Inv");
    if (count_packets(F_PUTM, DUT, 1, line) != 0)
      tb_fail($sformatf("line %h: PutM sent for a WbMtoI whose data the snoop answer took", line));
  end
  tb_note($sformatf("%0d of %0d rounds answered the Inv's snoop with data", reached, ROUNDS));
  if (reached == 0) tb_fail("stimulus: no Inv snooped the socket while its WbMtoI was outstanding");
  read_back(all, "read back");
endtask

// ---------------------------------------------------------------------
// WbMtoI of a line granted again after a forward
// ---------------------------------------------------------------------

// The socket answers the snoop of a FwdRdOwn and sends RdOwn for the line in
// the same cycle, so the request meets the snoop-pending mark. Once it is
// granted M again, the socket writes the line back, and that write must
// reach the home.
task automatic test_cross_regrant_wb();
  int delays[6] = '{0, 16, 48, 96, 160, 260};
  line_addr_t all[$];
  setup_nodes(TB_NODES);
  start_machine();
  for (int round = 0; round < 36; round++) begin
    line_addr_t line;
    tb_cop writer;
    tb_cop regrant;
    tb_cop evict;
    tb_cop reader;
    int first;
    line = tb_line(1, 'h180 + round);
    all.push_back(line);

    // Spread the fabric latency, then load the directories with streamed reads
    if (round % 12 == 6) begin
      fabric.latency_min = '{2, 2, 2};
      fabric.latency_max = '{40, 40, 40};
      tb_note("fabric latency 2 to 40 cycles from here");
    end
    if (round == 12) begin
      fabric.latency_min = '{4, 4, 4};
      fabric.latency_max = '{4, 4, 4};
      socket.stream_window = 8;
      for (int k = 0; k < 3000; k++) socket.stream_lines.push_back(tb_line(3, 'h8000 + k));
      tb_note("fabric latency 4 cycles and streamed reads from here");
    end
    if (round == 24) begin
      stress_models();
      tb_note("backpressure, reordering and random latency from here");
    end

    run_op(DUT, OP_STORE, line, "socket write");

    // Request the line again as the forward's snoop is answered
    socket.act_on_snoop = 1;
    socket.act_on_snoop_line = line;
    socket.act_on_snoop_core = 1;
    socket.act_on_snoop_kind = OP_STORE;
    writer = fnode(2).push_op(OP_STORE, line);
    wait_socket_snooped("forward of a write");
    regrant = socket.act_on_snoop_op;
    wait_op(regrant, "write sent with the snoop answer");
    if (socket.core_state(1, line) != MESI_M) tb_fail("the socket's second write was not granted M");

    // Write the line back after a delay
    wait_cycles(delays[round%6]);
    first = fabric.log.size();
    evict = socket.push_op(1, OP_EVICT, line);
    wait_op(evict, "writeback of the line granted again");
    wait_op(writer, "write from node 2");
    for (int waited = 0; count_packets_from(first, F_PUTM, DUT, 1, line) == 0; waited++) begin
      if (waited > 4000)
        tb_fail($sformatf(
                "round %0d line %h: the WbMtoI of a line granted M again sent no PutM in 4000 cycles",
                round,
                line
                ));
      @(posedge clk);
    end

    // Read the line from node 3, which must see the socket's second write
    reader = fnode(3).push_op(OP_LOAD, line);
    wait_op(reader, "read after the writeback");
    tb_note($sformatf("round %0d (writeback after %0d cycles): PutM sent, read back", round,
                      delays[round%6]));
  end
  socket.stream_lines.delete();
  drain("writebacks after a second grant");
  read_back(all, "read back");
endtask

// ---------------------------------------------------------------------
// WbMtoI crossing the snoop of a forward in a full directory set
// ---------------------------------------------------------------------

// The socket holds sixteen lines of one remote-line directory set. It writes
// back one of them at a chosen offset from the arrival of a FwdRdOwn, either
// for node 2 or a recall by the home, and streams reads of new lines of the
// set from a chosen delay, so that allocations take victims while the
// WbMtoI is being checked. Every operation must complete, and the next
// request for the line must be sent. The reads of a round and the number
// streamed at once set the load on the set.
task automatic test_cross_wb_stale(int reads, int window);
  localparam int INDEX = 'h2c0;
  localparam int ROUNDS = 48;
  int offsets[4] = '{-8, -2, 4, 12};
  int read_delays[6] = '{-60, -25, 0, 20, 45, 80};
  int way;
  int reached;
  line_addr_t all[$];
  tb_fhome home;
  setup_nodes(TB_NODES);
  start_machine();
  watchdog_limit = REQ_COMPLETION_BOUND + 1000;
  socket.stream_window = window;
  if (!$cast(home, fnode(1))) tb_fail("node 1 is not a home model");

  // Fill the set from the three homes
  way = 0;
  for (int k = 0; k < DIR_WAYS - 1; k++) begin
    all.push_back(rld_set_line(1 + k % 3, INDEX, way++));
    run_op(DUT, OP_LOAD, all[k], "set fill");
  end
  tb_note($sformatf("%0d lines of one set held by the socket", all.size()));

  reached = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    line_addr_t line;
    tb_hold hold;
    tb_cop writer;
    tb_cop evict;
    int first;
    int answers;
    int offset;
    int read_delay;
    bit by_home;
    string outcome;
    offset = offsets[round%4];
    by_home = (round / 4) % 2 == 1;
    read_delay = read_delays[round/8];
    line = rld_set_line(1, INDEX, way++);
    all.push_back(line);
    run_op(DUT, OP_STORE, line, "socket write");

    // Stream new lines of the set, early or late
    if (read_delay < 0) begin
      for (int k = 0; k < reads; k++) begin
        all.push_back(rld_set_line(2 + k % 2, INDEX, way++));
        socket.stream_lines.push_back(all[all.size()-1]);
      end
      wait_cycles(-read_delay);
    end

    // Hold the forward, then release it around the socket's writeback
    hold = fabric.hold(F_FWD_RD_OWN, DUT, 0, line, 1);
    writer = null;
    if (by_home) begin
      if (!home.recall(line)) tb_fail($sformatf("home 1 could not recall line %h", line));
    end else begin
      writer = fnode(2).push_op(OP_STORE, line);
    end
    wait_held(hold, "forward to the socket");
    first = fabric.log.size();
    answers = wb_answer_count(line);
    if (offset < 0) begin
      evict = socket.push_op(0, OP_EVICT, line);
      wait_cycles(-offset);
      fabric.release_hold(hold);
    end else begin
      fabric.release_hold(hold);
      wait_cycles(offset);
      evict = socket.push_op(0, OP_EVICT, line);
    end
    if (read_delay >= 0) begin
      wait_cycles(read_delay);
      for (int k = 0; k < reads; k++) begin
        all.push_back(rld_set_line(2 + k % 2, INDEX, way++));
        socket.stream_lines.push_back(all[all.size()-1]);
      end
    end
    wait_op(evict, "writeback crossing the forward");
    if (writer != null) wait_op(writer, "write from node 2");
    drain("writeback crossing the forward");

    // Report the crossing
    outcome = "found no WbMtoI";
    if (wb_answer_count(line) > answers) begin
      reached++;
      outcome = "was answered with the WbMtoI's data";
    end
    tb_note($sformatf(
            "round %0d (%s, writeback at %0d, reads at %0d): snoop %s, %0d PutM, %0d stale WbAck",
            round, by_home ? "recall" : "forward", offset, read_delay, outcome,
            count_packets_from(first, F_PUTM, DUT, 1, line), stale_wbacks(first, line)));

    // The next request for the line must reach the home
    first = fabric.log.size();
    run_op(DUT, OP_LOAD, line, "read after the crossing");
    if (count_packets_from(first, F_RD_SHARED, DUT, 1, line) == 0)
      tb_fail($sformatf("round %0d line %h: read after the crossing sent no RdShared", round, line));
  end
  tb_note($sformatf("%0d of %0d rounds crossed the WbMtoI with the snoop", reached, ROUNDS));
  if (reached == 0) tb_fail("stimulus: no WbMtoI was outstanding when the socket was snooped");
  read_back(all, "read back");
endtask

function automatic int stale_wbacks(int first, line_addr_t line);
  int count;
  count = 0;
  for (int i = first; i < fabric.log.size(); i++)
    if (fabric.log[i].hdr.opcode == F_WB_ACK && fabric.log[i].hdr.stale &&
        int'(fabric.log[i].hdr.dst) == DUT && line_of(fabric.log[i].hdr.addr) == line)
      count++;
  return count;
endfunction

// ---------------------------------------------------------------------
// PutM answered with ErrRsp
// ---------------------------------------------------------------------

// Node 1 answers requests and PutM of lost lines with ErrRsp, as a home does
// after an uncorrectable error in the line's directory set. The socket's
// next request for such a line must still be sent and end in an error, and
// writebacks of other lines must go on after more lost PutM than there are
// writeback entries.
task automatic test_cross_putm_error();
  localparam int LOST = 20;
  tb_fhome home;
  line_addr_t healthy;
  tb_cop op;
  int first;
  longint unsigned deferred_errors;
  setup_nodes(TB_NODES);
  start_machine();
  watchdog_limit = REQ_COMPLETION_BOUND + 1000;
  deferred_errors = socket.errors_deferred;
  if (!$cast(home, fnode(1))) tb_fail("node 1 is not a home model");

  for (int k = 0; k < LOST; k++) begin
    line_addr_t line;
    line = tb_line(1, 'h500 + k);

    // Write the line, lose it at the home, then write it back
    run_op(DUT, OP_STORE, line, "socket write");
    home.lost_lines[line] = 1;
    socket.error_ok[line] = 1;
    first = fabric.log.size();
    run_op(DUT, OP_EVICT, line, "writeback of a lost line");
    wait_packet(F_ERR_RSP, 1, DUT, line, "PutM of a lost line");
    if (count_packets_from(first, F_PUTM, DUT, 1, line) != 1)
      tb_fail($sformatf("line %h: %0d PutM for one WbMtoI", line,
                        count_packets_from(first, F_PUTM, DUT, 1, line)));

    // Read it again, which the home refuses
    first = fabric.log.size();
    op = socket.push_op(0, OP_LOAD, line);
    for (int waited = 0; count_packets_from(first, F_RD_SHARED, DUT, 1, line) == 0; waited++) begin
      if (waited > int'(REQ_COMPLETION_BOUND))
        tb_fail($sformatf(
                "line %h: no RdShared %0d cycles after the socket's read, behind a PutM answered with ErrRsp",
                line,
                REQ_COMPLETION_BOUND
                ));
      @(posedge clk);
    end
    wait_op(op, "read of a lost line");
    if (!op.failed) tb_fail($sformatf("line %h: read of a lost line completed without an error", line));
    if (socket.errors_deferred != deferred_errors + 1)
      tb_fail($sformatf("line %h: the error completion of the read came without a Defer", line));
    deferred_errors = socket.errors_deferred;
    if (k == 0 || k == LOST - 1)
      tb_note($sformatf("lost line %0d: PutM and RdShared answered with ErrRsp", k));
  end

  // Write back a line the home still knows
  healthy = tb_line(1, 'h580);
  run_op(DUT, OP_STORE, healthy, "socket write");
  first = fabric.log.size();
  run_op(DUT, OP_EVICT, healthy, "writeback after the lost lines");
  wait_packet(F_WB_ACK, 1, DUT, healthy, "writeback after the lost lines");
  if (count_packets_from(first, F_PUTM, DUT, 1, healthy) != 1)
    tb_fail("writeback after the lost lines sent no PutM");
  drain("writebacks of lost lines");
  tb_note($sformatf("home sent %0d ErrRsp", home.errors_sent));
  read_back('{healthy}, "read back");
endtask

// ---------------------------------------------------------------------
// Snoops behind CompAck
// ---------------------------------------------------------------------

// The socket's RdOwn completion waits in the controller for DAT credit and
// the socket then holds its CompAck, while a FwdRdOwn for the line arrives.
// The socket model fails the run if the snoop reaches it before the CompAck
// has reached the controller.
task automatic test_cross_compack_forward();
  line_addr_t all[$];
  setup_nodes(TB_NODES);
  start_machine();
  for (int round = 0; round < 4; round++) begin
    line_addr_t line;
    line_addr_t blockers[$];
    tb_cop owner;
    tb_cop writer;
    line = tb_line(1, 'h600 + round);
    all.push_back(line);
    for (int i = 0; i < 3; i++) begin
      blockers.push_back(tb_line(3, 'h620 + 4 * round + i));
      all.push_back(blockers[i]);
    end

    block_socket_data(blockers, "completions ahead of the RdOwn's");
    socket.compack_hold[line] = 1;
    owner = socket.push_op(0, OP_STORE, line);
    wait_packet(F_DATA_M, 1, DUT, line, "grant of the socket's RdOwn");
    wait_cycles(10 + 30 * round);

    // Send the forward while the completion waits
    writer = fnode(2).push_op(OP_STORE, line);
    wait_packet(F_FWD_RD_OWN, 1, DUT, line, "forward to the controller");
    wait_cycles(150);
    if (owner.done) tb_fail("the RdOwn completed while the socket took no data");

    // Deliver the completion, then the CompAck well inside its bound
    socket.rx_hold[3] = 0;
    wait_op(owner, "RdOwn with its completion held");
    wait_cycles(SL_FIRST_RSP_BOUND / 2);
    socket.release_compacks(line);
    wait_op(writer, "write from node 2");
    tb_note($sformatf("round %0d: forward served after the CompAck", round));
  end
  drain("forwards behind CompAck");
  read_back(all, "read back");
endtask

// Random reads, writes, Upgrades and writebacks from the socket and the node
// models over one remote-line directory set of more lines than it has ways,
// with slow snoop answers and data input bursts, so that recalls and
// forwards meet completions that wait for their CompAck
task automatic set_traffic(string what);
  localparam int INDEX = 'h6c0;
  line_addr_t lines[$];
  longint unsigned snoops;
  for (int k = 0; k < DIR_WAYS + 8; k++) lines.push_back(rld_set_line(1 + k % 3, INDEX, k));
  socket.rx_stall_pct = '{0, 60, 10, 10};
  socket.rx_burst_permille = 20;
  socket.writeback_pct = 20;
  socket.clean_evict_pct = 10;
  fabric.latency_min = '{2, 2, 2};
  fabric.latency_max = '{30, 30, 30};
  start_random(2000, lines);
  foreach (fnodes[k]) fnodes[k].random_ops_left = 300;
  drain(what);
  snoops = socket.snoops_answered;
  $display("socket: %0d operations, %0d requests, %0d snoops answered, %0d lines answered with WbMtoI data",
           socket.ops_done, socket.requests_sent, snoops, socket.wb_answers.num());
  $display("fabric: %0d forwards and %0d Invs to the controller, %0d PutM from it",
           count_kind(F_FWD_RD_SHARED, -1, DUT) + count_kind(F_FWD_RD_OWN, -1, DUT),
           count_kind(F_INV, -1, DUT), count_kind(F_PUTM, DUT, -1));
  if (snoops == 0) tb_fail("stimulus: the socket was never snooped");
  read_back(lines, "read back");
endtask

task automatic test_cross_compack_recall();
  setup_nodes(TB_NODES);
  start_machine();
  set_traffic("set of remote lines under random traffic");
endtask

// The same traffic on fixed model seeds, each after a machine reset with new
// models
task automatic test_cross_set_stress();
  longint unsigned seeds[4] = '{12, 17, 21, 23};
  foreach (seeds[i]) begin
    seed = seeds[i];
    tb_note($sformatf("phase %0d: model seed %0d", i, seed));
    @(negedge clk);
    rst_n = 0;
    socket = new(DUT, model, seed * 13 + 5);
    setup_nodes(TB_NODES);
    start_machine();
    set_traffic($sformatf("set traffic on seed %0d", seed));
  end
endtask
