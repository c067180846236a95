// One-controller cases of parked forwards and export directory victims

// ---------------------------------------------------------------------
// Forward parked at a request entry, then a WbMtoI
// ---------------------------------------------------------------------

// Each lane is one socket core. It writes a remote line of one remote-line
// directory set, and its home or a node model asks for the line as soon as
// the home has granted it, so the FwdRdOwn reaches the controller while the
// request entry still waits for its DataM. The socket writes the line back
// soon after its data. No PutM may follow the controller's answer to the
// forward, and the socket's next request for the line must be sent and
// completed within the bound.
int parked_next_way;
int parked_rounds_done;
int parked_written_back;
int parked_crossed;
int parked_putms;
bit parked_stop;
line_addr_t parked_lines[$];

task automatic parked_forward_lane(int core, int rounds, int index);
  for (int round = 0; round < rounds; round++) begin
    line_addr_t line;
    int home;
    int other;
    int gap;
    int wb_delay;
    bit by_home;
    int first;
    int answers;
    int putms;
    tb_hold data_hold;
    tb_hold fwd_hold;
    tb_cop store;
    tb_cop evict;
    tb_cop writer;
    tb_cop read;
    tb_fhome home_model;

    // Draw the line, the forward's source and the gaps
    home = 1 + int'(stimulus.below(3));
    line = rld_set_line(home, index, parked_next_way++);
    parked_lines.push_back(line);
    other = 1 + (home + int'(stimulus.below(2))) % 3;
    by_home = stimulus.below(2) == 0;
    gap = int'(stimulus.below(24));
    wb_delay = int'(stimulus.below(120));
    if (!$cast(home_model, fnode(home))) tb_fail($sformatf("node %0d is not a home model", home));

    // Hold the grant, then the forward that the home sends right after it
    data_hold = fabric.hold(F_DATA_M, DUT, 0, line, 1);
    fwd_hold = fabric.hold(F_FWD_RD_OWN, DUT, 0, line, 1);
    first = fabric.log.size();
    answers = wb_answer_count(line);
    store = socket.push_op(core, OP_STORE, line);
    wait_held(data_hold, "grant of the socket's RdOwn");
    writer = null;
    if (by_home) begin
      if (!home_model.recall(line)) tb_fail($sformatf("home %0d could not recall line %h", home, line));
    end else begin
      writer = fnode(other).push_op(OP_STORE, line);
    end
    wait_held(fwd_hold, "forward of a line whose grant is held");

    // Deliver the forward ahead of the grant
    fabric.release_hold(fwd_hold);
    wait_cycles(gap);
    fabric.release_hold(data_hold);
    wait_op(store, "RdOwn that a forward meets");

    // Write the line back soon after its data
    wait_cycles(wb_delay);
    if (socket.core_state(core, line) == MESI_M) parked_written_back++;
    evict = socket.push_op(core, OP_EVICT, line);
    wait_op(evict, "writeback behind a parked forward");
    if (writer != null) wait_op(writer, "write that the controller forwards");
    for (int waited = 0; home_model.home_line(line).busy; waited++) begin
      if (waited > watchdog_limit)
        tb_fail($sformatf("line %h: the home's recall was never answered", line));
      @(posedge clk);
    end

    // Once the forward has taken the line, its data can no longer go home
    putms = count_packets_from(first, F_PUTM, DUT, home, line);
    if (wb_answer_count(line) > answers) parked_crossed++;
    if (putms != 0) parked_putms++;
    if (putm_after_forward(first, line, home)) begin
      dump_line_packets(first, line);
      tb_fail($sformatf(
              "core %0d round %0d line %h (%s, DataM %0d cycles after the forward, writeback %0d cycles after the data): PutM sent after the forward was served",
              core,
              round,
              line,
              by_home ? "recall" : "write from a node",
              gap,
              wb_delay
              ));
    end

    // The next request for the line must be sent and completed
    first = fabric.log.size();
    read = socket.push_op(core, OP_LOAD, line);
    wait_op(read, "read after the writeback");
    if (count_packets_from(first, F_RD_SHARED, DUT, home, line) == 0)
      tb_fail($sformatf("line %h: the read after the writeback sent no RdShared", line));
    evict = socket.push_op(core, OP_EVICT, line);
    wait_op(evict, "eviction at the end of a round");
    parked_rounds_done++;
  end
endtask

// A PutM of the line from the controller after its answer to a forward
function automatic bit putm_after_forward(int first, line_addr_t line, int home);
  bit served;
  served = 0;
  for (int i = first; i < fabric.log.size(); i++) begin
    if (int'(fabric.log[i].hdr.src) != DUT || line_of(fabric.log[i].hdr.addr) != line) continue;
    if (fabric.log[i].hdr.opcode == F_PUTM && served) return 1;
    if (fabric.log[i].hdr.opcode == F_HOME_DATA ||
        (fabric.log[i].hdr.opcode == F_DATA_M && int'(fabric.log[i].hdr.dst) != home))
      served = 1;
  end
  return 0;
endfunction

// Print the packets of one line since a point in the switch log
function automatic void dump_line_packets(int first, line_addr_t line);
  for (int i = first; i < fabric.log.size(); i++)
    if (line_of(fabric.log[i].hdr.addr) == line)
      tb_note($sformatf("switch took %s at %0d%s", fabric.log[i].describe(), fabric.log[i].arrived,
                        fabric.log[i].hdr.stale ? " (stale)" : ""));
endfunction

// Loads, stores and evictions of a pool of lines of the same set from one
// core, until the lanes are done
task automatic parked_forward_churn(int core, line_addr_t pool[$]);
  while (!parked_stop) begin
    tb_cop op;
    int pick;
    tb_op_kind_e kind;
    pick = int'(stimulus.below(100));
    kind = pick < 40 ? OP_STORE : (pick < 70 ? OP_EVICT : OP_LOAD);
    op = socket.push_op(core, kind, pool[stimulus.below(pool.size())]);
    wait_op(op, "pool operation");
  end
endtask

// Lanes of parked forwards on three cores, and pool traffic on the fourth
// core and the node models in the same remote-line directory set. With more
// lines than the set has ways, allocations take victims and retry while the
// lanes' forwards wait for the directory.
task automatic test_cross_parked_forward();
  localparam int INDEX = 'h3a0;
  localparam int LANES = 3;
  int rounds;
  int pool_size;
  line_addr_t pool[$];
  setup_nodes(TB_NODES);
  start_machine();
  watchdog_limit = REQ_COMPLETION_BOUND + 1000;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
  if (!$value$plusargs("pool=%d", pool_size)) pool_size = DIR_WAYS + 8;
  $display("parked forwards: %0d lanes of %0d rounds, %0d pool lines in the same set", LANES,
           rounds, pool_size);

  // Start the pool traffic
  for (int k = 0; k < pool_size; k++) pool.push_back(rld_set_line(1 + k % 3, INDEX, k));
  parked_next_way = pool_size;
  parked_rounds_done = 0;
  parked_written_back = 0;
  parked_crossed = 0;
  parked_putms = 0;
  parked_stop = 0;
  parked_lines.delete();
  fork
    parked_forward_churn(LANES, pool);
  join_none
  foreach (fnodes[k]) begin
    fnodes[k].random_lines.delete();
    foreach (pool[i])
      if (int'(tb_home_of(pool[i])) != fnodes[k].node) fnodes[k].random_lines.push_back(pool[i]);
    fnodes[k].random_ops_left = 20 * rounds;
    fnodes[k].random_depth = 2;
    fnodes[k].random_on = 1;
  end

  // Run the lanes together
  for (int lane = 0; lane < LANES; lane++) begin
    automatic int core = lane;
    fork
      parked_forward_lane(core, rounds, INDEX);
    join_none
  end
  while (parked_rounds_done < LANES * rounds) begin
    wait_cycles(2000);
    tb_note($sformatf("%0d rounds done, %0d WbMtoIs sent, %0d snoops answered with WbMtoI data",
                      parked_rounds_done, parked_written_back, parked_crossed));
  end
  parked_stop = 1;
  foreach (fnodes[k]) fnodes[k].random_ops_left = 0;
  drain("parked forwards");
  tb_note($sformatf("%0d WbMtoIs behind a parked forward, %0d met its snoop, %0d sent PutM",
                    parked_written_back, parked_crossed, parked_putms));
  if (parked_written_back == 0) tb_fail("stimulus: no WbMtoI followed a parked forward");
  foreach (pool[i]) parked_lines.push_back(pool[i]);
  read_back(parked_lines, "read back");
endtask

// ---------------------------------------------------------------------
// Bursts of export directory victims
// ---------------------------------------------------------------------

// Fifteen node models read sixteen local lines in each of more export
// directory sets than there are eviction entries, then two more lines in each
// set, while they answer Invs 100 to 400 cycles after they arrive. Each
// victim has one sharer, which must get an Inv. The socket then writes every
// line, with Invs answered within 40 cycles to keep the run short, and the
// node models read them all back. Each phase after a machine reset hands
// the second reads to the node models with another offset, which moves the
// order in which they arrive.
task automatic victim_burst_phase(int readers, int offset);
  localparam int EXTRA = 2;
  int sets;
  int invs;
  line_addr_t lines[$];
  tb_cop ops[$];
  sets = int'(EVICT_ENTRIES) + 8;
  foreach (fnodes[k]) begin
    fnodes[k].inv_hold_min = 100;
    fnodes[k].inv_hold_max = 400;
  end

  // Fill every set
  for (int way = 0; way < DIR_WAYS + EXTRA; way++)
    for (int set = 0; set < sets; set++)
      lines.push_back(tb_line(DUT, 'h200 + set + way * int'(EXD_SETS)));
  for (int i = 0; i < sets * DIR_WAYS; i++)
    ops.push_back(fnodes[i % readers].push_op(OP_LOAD, lines[i]));
  foreach (ops[i]) wait_op(ops[i], "read that fills a set");
  tb_note($sformatf("%0d lines read", ops.size()));

  // Evict twice from every set
  for (int i = sets * DIR_WAYS; i < lines.size(); i++)
    void'(fnodes[(i + offset) % readers].push_op(OP_LOAD, lines[i]));
  drain("victim burst");
  invs = count_packets_since(0, F_INV, DUT);
  tb_note($sformatf("%0d reads that evict, %0d Invs from the controller", sets * EXTRA, invs));
  if (invs < sets * EXTRA)
    tb_fail($sformatf("%0d Invs for %0d victims with a sharer each", invs, sets * EXTRA));

  // Write every line from the socket, then read it from every node model
  foreach (fnodes[k]) begin
    fnodes[k].inv_hold_min = 10;
    fnodes[k].inv_hold_max = 40;
  end
  foreach (lines[i]) void'(socket.push_op(i % 4, OP_STORE, lines[i]));
  drain("socket writes");
  tb_note($sformatf("%0d lines written by the socket", lines.size()));
  foreach (lines[i]) void'(fnodes[i % readers].push_op(OP_LOAD, lines[i]));
  drain("read back");
endtask

task automatic test_exd_victim_burst();
  int readers;
  int phases;
  if (!$value$plusargs("readers=%d", readers)) readers = 15;
  if (!$value$plusargs("phases=%d", phases)) phases = 3;
  $display("victim burst: %0d sets of %0d lines and two more each, %0d readers, %0d phases",
           EVICT_ENTRIES + 8, DIR_WAYS, readers, phases);
  for (int phase = 0; phase < phases; phase++) begin
    tb_note($sformatf("phase %0d: second reads handed over with offset %0d", phase, phase + 1));
    if (phase != 0) begin
      @(negedge clk);
      rst_n = 0;
      socket = new(DUT, model, seed * 13 + 5);
    end
    setup_nodes(readers + 1);
    start_machine();
    watchdog_limit = REQ_COMPLETION_BOUND + 1000;
    victim_burst_phase(readers, phase + 1);
  end
endtask

function automatic int count_packets_since(int first, fab_op_e opcode, int src);
  int count;
  count = 0;
  for (int i = first; i < fabric.log.size(); i++)
    if (fabric.log[i].hdr.opcode == opcode && int'(fabric.log[i].hdr.src) == src) count++;
  return count;
endfunction
