// Counterexample and race tests

task automatic wait_until_snooped(tb_socket socket, string what);
  for (int waited = 0; socket.act_on_snoop; waited++) begin
    if (waited > watchdog_limit) tb_fail($sformatf("%s: the socket was never snooped", what));
    @(posedge clk);
  end
endtask

function automatic longint unsigned packet_token(tb_pkt packet);
  line_data_t data;
  data = {packet.beat[1], packet.beat[0]};
  return tb_token_of(data);
endfunction

function automatic longint unsigned memory_token(line_addr_t line);
  tb_socket home;
  home = sockets[tb_home_of(line)];
  if (!home.lines.exists(line)) return tb_init_token(line);
  return tb_token_of(home.lines[line].memory);
endfunction

// Lines of one RLD set of node 1, homed away from node 1
function automatic void rld_set_lines(int index, int count, output line_addr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) lines.push_back(same_rld_set(tb_line(0, index), i));
endfunction

// Store to the first count lines from node 1, four cores at a time
task automatic store_lines(line_addr_t lines[$], int count, string what);
  tb_cop ops[$];
  for (int i = 0; i < count; i++) ops.push_back(issue(1, i % 4, OP_STORE, lines[i]));
  foreach (ops[i]) wait_op(ops[i], what);
  foreach (ops[i]) written_token[ops[i].line] = ops[i].token;
endtask

// Wait until the home has acked every PutM that node 1 sent for the first
// count lines and its socket has taken the write. A recall is no socket
// operation, so drain() can return while its PutM is still in flight.
task automatic wait_written_home(line_addr_t lines[$], int count, string what);
  for (int i = 0; i < count; i++) begin
    tb_socket home;
    if (count_packets(F_PUTM, 1, -1, lines[i]) == 0) continue;
    home = sockets[tb_home_of(lines[i])];
    wait_packet(F_WB_ACK, -1, 1, lines[i], what);
    for (int waited = 0;
         !home.ctrl_writebacks.exists(lines[i]) || home.ctrl_request_open.exists(lines[i]);
         waited++) begin
      if (waited > watchdog_limit)
        tb_fail($sformatf("%s: the home socket never took the write of line %h after its PutM",
                          what, lines[i]));
      @(posedge clk);
    end
  end
endtask

// Each of the first count lines got at most one PutM, which carried the last
// write, and the home holds that write
function automatic int check_written_home(line_addr_t lines[$], int count, string what);
  int putm_lines;
  putm_lines = 0;
  for (int i = 0; i < count; i++) begin
    int putms;
    putms = count_packets(F_PUTM, 1, -1, lines[i]);
    if (putms > 1)
      tb_fail($sformatf("%s: line %h sent %0d PutM packets, expected at most one", what, lines[i], putms));
    if (putms == 1) begin
      longint unsigned carried;
      putm_lines++;
      carried = packet_token(find_packet(F_PUTM, 1, -1, lines[i]));
      if (carried != written_token[lines[i]])
        tb_fail($sformatf("%s: the PutM of line %h carried %h, expected the write %h", what,
                          lines[i], carried, written_token[lines[i]]));
      if (memory_token(lines[i]) != written_token[lines[i]])
        tb_fail($sformatf(
                "%s: home memory of line %h holds %h after the PutM, expected the write %h",
                what,
                lines[i],
                memory_token(
                    lines[i]
                ),
                written_token[lines[i]]
                ));
    end
  end
  return putm_lines;
endfunction

// Open a model operation for each line that node 1 writes back. It completes
// once the home has taken the line's PutM, so a writeback that never leaves
// fails by the model's completion bound.
function automatic void open_home_writes(line_addr_t lines[$], int count,
                                         output tb_cop homeward[$]);
  homeward.delete();
  for (int i = 0; i < count; i++) begin
    tb_cop op;
    op = new();
    op.agent = sockets[1].agent_of(0);
    op.kind = OP_EVICT;
    op.line = lines[i];
    model.issue(op);
    homeward.push_back(op);
  end
endfunction

function automatic bit home_took_putm(line_addr_t line);
  tb_socket home;
  home = sockets[tb_home_of(line)];
  if (find_packet(F_PUTM, 1, -1, line) == null) return 0;
  if (find_packet(F_WB_ACK, -1, 1, line) == null) return 0;
  return home.ctrl_writebacks.exists(line) && !home.ctrl_request_open.exists(line);
endfunction

// Complete each line's model operation as its home takes the PutM. The wait
// has no limit of its own, because the model's bound ends it.
task automatic wait_home_writes(tb_cop homeward[$]);
  int left;
  left = homeward.size();
  while (left != 0) begin
    @(posedge clk);
    foreach (homeward[i]) begin
      if (!homeward[i].done && home_took_putm(homeward[i].line)) begin
        model.complete(homeward[i]);
        left--;
      end
    end
  end
endtask

// Recall meets a socket writeback, while the recall snoop is open and
// before it is sent
task automatic test_cex_recall_wb();
  line_addr_t lines[$];
  tb_cop extra;
  int putm_lines;
  start_machine(ROUTE_BOTH);

  // Fill one set with modified lines, then recall one across a WbMtoI
  tb_note("recall snoop open when the WbMtoI is sent");
  rld_set_lines(81, DIR_WAYS + 1, lines);
  store_lines(lines, DIR_WAYS, "set fill");
  sockets[1].wb_on_snoop_any = 1;
  extra = issue(1, 0, OP_STORE, lines[DIR_WAYS]);
  wait_op(extra, "store that recalls");
  written_token[lines[DIR_WAYS]] = extra.token;
  drain("recall across a writeback");
  sockets[1].wb_on_snoop_any = 0;
  if (sockets[1].wb_across_snoop == 0)
    tb_fail("recall across a writeback: no recall snoop met a modified line");
  wait_written_home(lines, DIR_WAYS + 1, "recall across a writeback");
  putm_lines = check_written_home(lines, DIR_WAYS + 1, "recall across a writeback");
  if (putm_lines == 0) tb_fail("recall across a writeback: the recalled line never reached its home");
  tb_note($sformatf("%0d WbMtoI sent across a recall snoop, %0d lines went home",
                    sockets[1].wb_across_snoop, putm_lines));
  final_sweep(lines);

  // The WbMtoIs of the whole set leave a few cycles after the request that
  // recalls one of them, so that its WbMtoI meets the recall before its snoop
  // is sent, while it is open or after its answer, depending on the delay.
  // Each line is written back by the core that stored it, because an evict
  // from a core without a copy sends nothing. Core 0 is left to the store
  // that recalls.
  // The watchdog is set above the model's bound, which limits the writebacks.
  watchdog_limit = 2 * int'(model.bound);
  for (int round = 0; round < 6; round++) begin
    int delay;
    tb_cop stores[$];
    tb_cop homeward[$];
    delay = 2 * round;
    tb_note($sformatf("recall with the set written back %0d cycles after the request", delay));
    rld_set_lines(100 + round, DIR_WAYS + 1, lines);
    stores.delete();
    for (int i = 0; i < DIR_WAYS; i++) stores.push_back(issue(1, 1 + i % 3, OP_STORE, lines[i]));
    foreach (stores[i]) wait_op(stores[i], "set fill");
    foreach (stores[i]) written_token[stores[i].line] = stores[i].token;
    extra = issue(1, 0, OP_STORE, lines[DIR_WAYS]);
    wait_cycles(delay);
    for (int i = 0; i < DIR_WAYS; i++) void'(issue(1, 1 + i % 3, OP_EVICT, lines[i]));
    open_home_writes(lines, DIR_WAYS, homeward);
    wait_op(extra, "store that recalls");
    written_token[lines[DIR_WAYS]] = extra.token;

    // Every written-back line sends one PutM, which can leave after its Cmp
    wait_home_writes(homeward);
    drain("recall crossing writebacks");
    putm_lines = check_written_home(lines, DIR_WAYS, "recall crossing writebacks");
    if (putm_lines != DIR_WAYS)
      tb_fail($sformatf("recall crossing writebacks: %0d of %0d written-back lines reached their home",
                        putm_lines, DIR_WAYS));
    final_sweep(lines);
  end
endtask

// A RdShared sent with the answer to a FwdRdOwn snoop
task automatic test_cex_read_before_answer();
  line_addr_t line;
  tb_cop writer;
  tb_cop reader;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 43);
  run_op(1, 0, OP_STORE, line, "owner write");
  sockets[1].act_on_snoop = 1;
  sockets[1].act_on_snoop_line = line;
  sockets[1].act_on_snoop_core = 1;
  sockets[1].act_on_snoop_kind = OP_LOAD;
  writer = issue(2, 0, OP_STORE, line);
  wait_until_snooped(sockets[1], "read before the answer");
  reader = sockets[1].act_on_snoop_op;
  wait_op(writer, "write that forwards to the owner");
  wait_op(reader, "read sent with the snoop answer");
  if (reader.request_at == 0 || !sockets[1].answer_left_at.exists(line) ||
      reader.request_at > sockets[1].answer_left_at[line])
    tb_fail("read before the answer: the RdShared did not leave ahead of the snoop answer");
  if (reader.seen != writer.token)
    tb_fail($sformatf("read before the answer returned %h, expected the new owner's write %h",
                      reader.seen, writer.token));
  final_sweep('{line});
endtask

// An Evict sent with the answer to a FwdRdShared snoop
task automatic test_cex_evict_before_answer();
  line_addr_t line;
  tb_cop evict;
  tb_cop writer;
  longint unsigned snoops_before;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 45);
  run_op(1, 0, OP_STORE, line, "owner write");
  sockets[1].act_on_snoop = 1;
  sockets[1].act_on_snoop_line = line;
  sockets[1].act_on_snoop_core = 0;
  sockets[1].act_on_snoop_kind = OP_EVICT;
  run_op(2, 0, OP_LOAD, line, "read that forwards to the owner");
  wait_until_snooped(sockets[1], "evict before the answer");
  evict = sockets[1].act_on_snoop_op;
  wait_op(evict, "evict sent with the snoop answer");
  if (evict.request_at == 0 || !sockets[1].answer_left_at.exists(line) ||
      evict.request_at > sockets[1].answer_left_at[line])
    tb_fail("evict before the answer: the Evict did not leave ahead of the snoop answer");

  // A later Inv finds no copy and is acked without a snoop
  wait_cycles(50);
  snoops_before = sockets[1].snoops_answered;
  writer = issue(3, 0, OP_STORE, line);
  wait_op(writer, "write after the evict");
  expect_packet(F_INV, 0, 1, line, "write after the evict");
  expect_packet(F_INV_ACK, 1, 3, line, "write after the evict");
  if (sockets[1].snoops_answered != snoops_before)
    tb_fail("evict before the answer: the Inv of the evicted line snooped the socket");
  final_sweep('{line});
endtask

// The home socket completes a PutM's WbMtoI while its SnpData is still unsent
task automatic test_cex_wb_cmp_overtakes();
  line_addr_t line;
  tb_cop owner;
  tb_cop reader;
  longint unsigned data_answers;
  start_machine(ROUTE_BOTH);
  line  = tb_line(0, 47);
  owner = issue(1, 0, OP_STORE, line);
  wait_op(owner, "owner write");

  // Local read whose SnpData stays in the socket
  sockets[0].tx_hold[SL_CH_SNP] = 1;
  reader = issue(0, 0, OP_LOAD, line);
  wait_cycles(20);
  if (!sockets[0].lines[line].snoop_out) tb_fail("wb completion overtakes: the local read sent no snoop");

  // Owner writeback, written to the home socket while the snoop is open
  run_op(1, 0, OP_EVICT, line, "owner writeback");
  for (int waited = 0; !sockets[0].ctrl_writebacks.exists(line); waited++) begin
    if (waited > watchdog_limit) tb_fail("wb completion overtakes: the home never wrote its socket");
    @(posedge clk);
  end
  if (sockets[0].wb_while_snoop_open == 0)
    tb_fail("wb completion overtakes: the WbMtoI did not meet the open snoop");
  wait_cycles(60);
  data_answers = sockets[0].snoop_data_answers;
  sockets[0].tx_hold[SL_CH_SNP] = 0;
  wait_op(reader, "local read after the writeback");
  if (reader.seen != owner.token)
    tb_fail($sformatf("wb completion overtakes: local read returned %h, expected the written %h",
                      reader.seen, owner.token));
  if (sockets[0].snoop_data_answers != data_answers)
    tb_fail("wb completion overtakes: the snoop of a line written home was answered with data");
  final_sweep('{line});
endtask

// The home socket applies a WbMtoS, holds its Cmp and snoops for a local write
task automatic test_cex_sharer_data();
  line_addr_t line;
  tb_cop owner;
  tb_cop writer;
  longint unsigned data_answers;
  start_machine(ROUTE_BOTH);
  line  = tb_line(0, 49);
  owner = issue(1, 0, OP_STORE, line);
  wait_op(owner, "owner write");
  sockets[0].wb_cmp_hold[line] = 1;
  run_op(2, 0, OP_LOAD, line, "read that forwards to the owner");
  for (int waited = 0; sockets[0].held_wb_cmps(line) == 0; waited++) begin
    if (waited > watchdog_limit) tb_fail("sharer data: the home never wrote its socket with WbMtoS");
    @(posedge clk);
  end

  // Local write while the WbMtoS waits for its Cmp. The controller holds the
  // snoop until that Cmp arrives and then answers without data.
  data_answers = sockets[0].snoop_data_answers;
  writer = issue(0, 0, OP_STORE, line);
  for (int waited = 0; !sockets[0].get_line(line).snoop_out; waited++) begin
    if (waited > watchdog_limit) tb_fail("sharer data: the local write never snooped the controller");
    @(posedge clk);
  end
  wait_cycles(400);
  if (writer.done)
    tb_fail("sharer data: the socket snoop was answered while the home's WbMtoS was outstanding");
  sockets[0].release_wb_cmps(line);
  wait_op(writer, "local write after the WbMtoS completion");
  if (sockets[0].snoop_data_answers != data_answers)
    tb_fail("sharer data: the snoop held behind the home's WbMtoS was answered with data");
  final_sweep('{line});
endtask

// A WbMtoI sent after a FwdRdOwn reached the node and before the CompAck
task automatic test_cex_wb_before_snoop();
  line_addr_t line;
  tb_cop owner;
  tb_cop writer;
  tb_cop evict;
  tb_pkt data;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 51);
  sockets[1].compack_hold[line] = 1;
  owner = issue(1, 0, OP_STORE, line);
  wait_cycles(20);
  writer = issue(2, 0, OP_STORE, line);
  wait_op(owner, "owner write");
  wait_packet(F_FWD_RD_OWN, 0, 1, line, "forward to the owner");
  wait_cycles(16);

  // Writeback before the CompAck, then the CompAck within its own bound
  evict = issue(1, 0, OP_EVICT, line);
  while (evict.request_at == 0 || tb_cycle < owner.done_at + 48) @(posedge clk);
  if (tb_cycle > owner.done_at + longint'(SL_FIRST_RSP_BOUND))
    tb_fail("writeback after the forward was taken: the WbMtoI left too late to hold the CompAck");
  sockets[1].release_compacks(line);
  wait_op(evict, "writeback with the CompAck held");
  wait_op(writer, "write served from the kept data");
  expect_no_packet(F_PUTM, 1, 0, line, "writeback after the forward was taken");
  data = find_packet(F_DATA_M, 1, 2, line);
  if (data == null) tb_fail("writeback after the forward was taken: no DataM from node 1 to node 2");
  if (packet_token(data) != owner.token)
    tb_fail($sformatf("writeback after the forward was taken: DataM carries %h, expected the write %h",
                      packet_token(data), owner.token));
  final_sweep('{line});
endtask

// Seventeen lines of one export directory set, read and written from every node
task automatic test_cex_victim_update();
  line_addr_t lines[$];
  for (int k = 0; k <= DIR_WAYS; k++) lines.push_back(tb_line(0, 120 + k * int'(EXD_SETS)));
  start_machine(ROUTE_BOTH);
  for (int round = 0; round < 4; round++) begin
    tb_note($sformatf("victim round %0d", round));
    foreach (lines[k]) void'(issue(1 + (k + round) % 3, (k / 3) % 4, round % 2 ? OP_STORE : OP_LOAD,
                                   lines[k]));
    foreach (lines[k]) void'(issue(1 + (k + round + 1) % 3, (k / 3 + 1) % 4, OP_LOAD, lines[k]));
    drain("victim round");
  end
  final_sweep(lines);
endtask

// A local upgrade and a remote RdOwn meeting at the home, for each home state.
// The meeting cycle is where the two requests first compete: for FRESH and
// GONE the socket's SnpInv and the RdOwn at the controller's inputs, for HOME
// the core's store and the controller's RdOwn at the socket, where the
// controller holds no copy to snoop.
int race_deltas[int];
int race_last_delta;
int race_local_first;
int race_remote_first;

task automatic race_round(string state, int index, int offset, inout int arrival);
  line_addr_t line;
  tb_cop remote;
  tb_cop local_store;
  longint unsigned start;
  int delta;
  bit local_first;
  tb_pkt grant;
  line = tb_line(0, 300 + index);

  // Bring the line to the state
  case (state)
    "HOME": begin
      run_op(0, 0, OP_LOAD, line, "local reader");
      run_op(0, 1, OP_LOAD, line, "local reader");
    end
    "FRESH": begin
      run_op(2, 0, OP_LOAD, line, "remote sharer");
      run_op(0, 0, OP_LOAD, line, "local reader");
      run_op(0, 1, OP_LOAD, line, "local reader");
    end
    default: run_op(2, 0, OP_STORE, line, "remote owner");
  endcase
  wait_cycles(40);

  // Remote RdOwn and the local store, offset from its arrival at the home
  watch_node = 0;
  watch_opcode = F_RD_OWN;
  watch_line = line;
  watch_at = 0;
  watch_snoop_at = 0;
  start = tb_cycle;
  remote = issue(1, 0, OP_STORE, line);
  if (offset < 0) begin
    wait_cycles(arrival + offset);
    local_store = issue(0, 0, OP_STORE, line);
  end else begin
    for (int waited = 0; watch_at == 0; waited++) begin
      if (waited > watchdog_limit) tb_fail($sformatf("%s race: the RdOwn never reached the home", state));
      @(posedge clk);
    end
    arrival = int'(watch_at - start);
    wait_cycles(offset);
    local_store = issue(0, 0, OP_STORE, line);
  end
  wait_op(remote, $sformatf("%s race remote RdOwn", state));
  wait_op(local_store, $sformatf("%s race local upgrade", state));
  watch_node = -1;

  // Cycle of the meeting, local side minus remote side
  if (state == "HOME") begin
    if (!sockets[0].ctrl_read_at.exists(line))
      tb_fail("HOME race: the controller never read the line from its socket");
    delta = int'(local_store.issue) - int'(sockets[0].ctrl_read_at[line]);
  end else begin
    if (watch_at == 0 || watch_snoop_at == 0)
      tb_fail($sformatf("%s race: the RdOwn or the local SnpInv never reached the home controller",
                        state));
    delta = int'(watch_snoop_at) - int'(watch_at);
  end
  if (!race_deltas.exists(delta)) race_deltas[delta] = 0;
  race_deltas[delta]++;
  race_last_delta = delta;

  // The store served second completes with the data of the one served first
  local_first = local_store.done_at < remote.done_at;
  if (local_first) begin
    race_local_first++;
    grant = find_packet(F_DATA_M, 0, 1, line);
    if (grant == null || grant.arrived < start || packet_token(grant) != local_store.token)
      tb_fail($sformatf("%s race offset %0d: the local store went first, but the RdOwn got %s", state,
                        offset, grant == null ? "no DataM from the home" : $sformatf(
                        "DataM %h, not the local write %h", packet_token(grant), local_store.token)));
  end else begin
    race_remote_first++;
    if (!sockets[0].snoop_answer_token.exists(line) ||
        sockets[0].snoop_answer_token[line] != remote.token)
      tb_fail($sformatf(
              "%s race offset %0d: the RdOwn went first, but the local store's snoop was not answered with its write %h",
              state, offset, remote.token));
  end
  tb_note($sformatf("%s race offset %0d: meeting at %0d cycles, %s served first", state, offset,
                    delta, local_first ? "local store" : "remote RdOwn"));
  for (int n = 0; n < NODES; n++) run_op(n, 3, OP_LOAD, line, "read after the race");
endtask

// The full length places the local store at every offset from 30 cycles
// before the RdOwn's arrival to 30 after. The CI form places it within
// RACE_CI_SPAN cycles of the offset at which the two meet in the same cycle,
// found from the first round, because the meeting cycle moves one for one
// with the offset. The FRESH race always sweeps every offset, because its
// RdOwn is first served only where the meeting cycle jumps, 16 offsets past
// the same-cycle meeting, so the CI form would never reach that order.
task automatic test_local_remote_race(string state);
  localparam int RACE_CI_SPAN = 6;
  int arrival;
  int index;
  int first;
  int last;
  bit sweep_all;
  string seen;
  start_machine(ROUTE_BOTH);
  arrival = 0;
  index = 0;
  race_deltas.delete();
  race_local_first = 0;
  race_remote_first = 0;

  // Measure the arrival time first, then place the local store around it
  race_round(state, index, 0, arrival);
  index++;
  sweep_all = long_form || state == "FRESH";
  first = sweep_all ? -30 : -race_last_delta - RACE_CI_SPAN;
  last  = sweep_all ? 30 : -race_last_delta + RACE_CI_SPAN;
  progress($sformatf("%s race: local store offsets %0d to %0d from the RdOwn's arrival", state,
                     first, last));
  for (int offset = first; offset <= last; offset++) begin
    if (offset < 0 && arrival + offset < 0) continue;
    race_round(state, index, offset, arrival);
    index++;
  end
  drain("local remote race");
  seen = "";
  foreach (race_deltas[delta]) seen = {seen, $sformatf(" %0d", delta)};
  $display("%0d race rounds on %s lines, %0d with the local store first, %0d with the RdOwn first",
           index, state, race_local_first, race_remote_first);
  $display("meeting cycles reached:%s", seen);

  // Both orders, and the same cycle with its neighbours
  if (race_local_first == 0 || race_remote_first == 0)
    tb_fail($sformatf("%s race: only one order was reached", state));
  for (int delta = -2; delta <= 2; delta++)
    if (!race_deltas.exists(delta))
      tb_fail($sformatf("%s race: no round met at %0d cycles", state, delta));
endtask

task automatic run_race_test(string name, output bit found);
  found = 1;
  case (name)
`ifdef BNC_TB_SMALL
    "top_cex_recall_wb": test_cex_recall_wb();
    "top_cex_read_before_answer": test_cex_read_before_answer();
    "top_cex_evict_before_answer": test_cex_evict_before_answer();
    "top_cex_wb_cmp_overtakes": test_cex_wb_cmp_overtakes();
    "top_cex_sharer_data": test_cex_sharer_data();
    "top_cex_wb_before_snoop": test_cex_wb_before_snoop();
    "top_cex_victim_update": test_cex_victim_update();
    "top_local_remote_race_home": test_local_remote_race("HOME");
    "top_local_remote_race_fresh": test_local_remote_race("FRESH");
    "top_local_remote_race_gone": test_local_remote_race("GONE");
`endif
    default: found = 0;
  endcase
endtask
