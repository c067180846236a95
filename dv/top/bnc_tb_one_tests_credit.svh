// One-controller cases with few socket buffers

// CompAcks the controller owes the socket, counted from the completion's
// last beat, every cycle
int compacks_owed_most;
longint unsigned compacks_owed_six;

always @(posedge clk) begin
  if (rst_n && models_on && socket != null) begin
    int owed;
    owed = 0;
    foreach (socket.ctrl_cmp_sent[tag]) if (socket.ctrl_cmp_sent[tag] != 0) owed++;
    if (owed > compacks_owed_most) compacks_owed_most = owed;
    if (owed >= 6) compacks_owed_six++;
  end
end

// Print the socket link's queues and credits every +link_trace cycles
int link_trace_period;
initial if (!$value$plusargs("link_trace=%d", link_trace_period)) link_trace_period = 0;

always @(posedge clk) begin
  if (rst_n && models_on && link_trace_period != 0 && tb_cycle % link_trace_period == 0)
    note_link_state();
end

// Messages from the controller by opcode, as counted at the last trace
longint unsigned traced_ops[int];

function automatic void note_link_state();
  int owed;
  int waiting;
  string counts;
  counts = "";
  foreach (socket.received_ops[code]) begin
    longint unsigned earlier;
    sl_op_e opcode;
    opcode = sl_op_e'(code);
    earlier = traced_ops.exists(code) ? traced_ops[code] : 0;
    if (socket.received_ops[code] != earlier)
      counts = {counts, $sformatf(" %s %0d", opcode.name(), socket.received_ops[code] - earlier)};
    traced_ops[code] = socket.received_ops[code];
  end
  tb_note($sformatf("controller sent since the last trace:%s", counts));
  owed = 0;
  foreach (socket.ctrl_cmp_sent[tag]) if (socket.ctrl_cmp_sent[tag] != 0) owed++;
  tb_note($sformatf(
          "socket out: %0d REQ %0d RSP %0d beats queued, credits REQ %0d RSP %0d DAT %0d; in: %0d REQ %0d SNP %0d RSP or beats queued, granted RSP %0d DAT %0d",
          socket.tx_msg_q[SL_CH_REQ].size(), socket.tx_msg_q[SL_CH_RSP].size(),
          socket.tx_dat_q.size(), socket.tx_credit[SL_CH_REQ], socket.tx_credit[SL_CH_RSP],
          socket.tx_credit[3], socket.rx_msg_q[SL_CH_REQ].size(), socket.rx_msg_q[SL_CH_SNP].size(),
          socket.rx_rsp_q.size(), socket.granted[SL_CH_RSP], socket.granted[3]));
  waiting = 0;
  foreach (socket.sreqs[tag])
    if (socket.sreqs[tag].sent != 0 && tb_cycle - socket.sreqs[tag].sent > 2000) begin
      waiting++;
      tb_note($sformatf("socket %s tag %0d line %h open since %0d, first response %0s",
                        socket.sreqs[tag].opcode.name(), tag, socket.sreqs[tag].line,
                        socket.sreqs[tag].sent, socket.sreqs[tag].first_seen ? "seen" : "not seen"));
    end
  foreach (fnodes[k])
    if (fnodes[k].uc_q.size() != 0 || fnodes[k].requests.num() != 0)
      tb_note($sformatf("node %0d: %0d uncached queued, %0d performed, %0d requests open",
                        fnodes[k].node, fnodes[k].uc_q.size(), fnodes[k].uc_performed,
                        fnodes[k].requests.num()));
  tb_note($sformatf(
          "socket: %0d CompAcks owed to it, %0d controller reads queued, %0d uncached open and %0d queued, %0d requests open over 2000 cycles, %0d operations open in the model",
          owed, socket.ctrl_txns.size(), socket.uc_outstanding, socket.uc_script.size(), waiting,
          model.outstanding()));
endfunction

// Give the socket its buffers, each credit returned 0 to 20 cycles after use
function automatic void few_buffers(int req, int snp, int rsp, int dat);
  socket.rx_capacity = '{req, snp, rsp, dat};
  socket.req_return_max = 20;
  socket.snp_return_max = 20;
  socket.rsp_return_max = 20;
  socket.dat_return_max = 20;
endfunction

// Restart the machine with every model drawing from a new seed
task automatic start_round(int round, int rounds, longint unsigned first_seed, int nodes);
  seed = first_seed + 64'(round) * 7919;
  tb_note($sformatf("round %0d of %0d, seed %0d", round + 1, rounds, seed));
  stimulus = new(seed + 5);
  socket.rng = new(seed * 13 + 5);
  setup_nodes(nodes);
  compacks_owed_most = 0;
  compacks_owed_six = 0;
  start_machine();
endtask

// ---------------------------------------------------------------------
// Writeback Cmps with two DAT buffers
// ---------------------------------------------------------------------

// The socket offers two DAT buffers and 16 of every other kind. Random
// traffic with every node of the build under the stressed models, a stream of
// reads of new remote lines, and node models that write and evict the
// controller's lines, which the controller writes back to the socket, keep
// DAT busy while the socket's WbMtoIs and Evicts wait for their Cmps.
task automatic test_dat_credit_2(int rounds, int ops, int reads, int window);
  longint unsigned first_seed;
  first_seed = seed;
  for (int round = 0; round < rounds; round++) begin
    line_addr_t all[$];
    line_addr_t hot[$];
    longint unsigned writebacks;
    longint unsigned evicts;
    longint unsigned late;
    longint unsigned starved;
    few_buffers(16, 16, 16, 2);
    start_round(round, rounds, first_seed, int'(NUM_NODES));
    stress_models();
    writebacks = socket.sent_count(SL_WB_MTOI);
    evicts = socket.sent_count(SL_EVICT);
    late = socket.dat_late;
    starved = socket.ctrl_starved[3];
    random_lines(6, 30, all, hot);
    start_random(ops, all);
    socket.writeback_pct = 40;
    socket.clean_evict_pct = 30;
    foreach (fnodes[k]) begin
      fnodes[k].store_pct = 45;
      fnodes[k].evict_pct = 30;
      foreach (all[i])
        if (int'(tb_home_of(all[i])) == DUT) fnodes[k].random_lines.push_back(all[i]);
    end

    // Stream reads of lines that the random traffic never uses
    for (int k = 0; k < reads; k++)
      socket.stream_lines.push_back(tb_line(1 + k % 3, (1 << 17) + round * reads + k));
    socket.stream_window = window;
    drain("random traffic and read stream");
    writebacks = socket.sent_count(SL_WB_MTOI) - writebacks;
    evicts = socket.sent_count(SL_EVICT) - evicts;
    late = socket.dat_late - late;
    starved = socket.ctrl_starved[3] - starved;
    $display("round %0d: %0d WbMtoI, %0d Evict, %0d DAT credits returned late, %0d cycles without DAT credit",
             round + 1, writebacks, evicts, late, starved);
    if (writebacks == 0 || evicts == 0) tb_fail("the socket sent no WbMtoI or no Evict");
    if (late == 0 || starved == 0) tb_fail("the controller never ran out of DAT credit");
    sweep_lines(hot);
    check_error_status();
  end
endtask

// ---------------------------------------------------------------------
// Uncached Cmps with one RSP buffer
// ---------------------------------------------------------------------

// One register written at each target
pa_t uc_written[int];

// Queue UcWr and IntMsg to the node models, each 0 to gap cycles after the
// last, as long as the socket's cores have random operations left. At most
// two wait in the socket's own queue.
task automatic uc_traffic(int gap);
  while (socket.random_ops_left > 0) begin
    int target;
    pa_t addr;
    if (socket.uc_script.size() >= 2) begin
      @(posedge clk);
      continue;
    end
    target = 1 + int'(stimulus.below(TB_NODES - 1));
    addr = tb_uc_addr(target, DUT, stimulus.below(16));
    if (stimulus.below(100) < 60) begin
      void'(socket.push_uc(SL_UC_WR, addr, 8'(1 + stimulus.below(255)), stimulus.next()));
      uc_written[target] = addr;
    end else begin
      void'(socket.push_uc(SL_INT_MSG, addr, 8'(stimulus.below(256))));
    end
    wait_cycles(int'(stimulus.below(gap + 1)));
  end
endtask

// The socket offers one RSP buffer and 16 of every other kind. Node models
// read and write the controller's lines, so CompAcks owed to the socket pile
// up behind the one RSP credit and the controller holds back DAT credit,
// while the socket sends UcWr and IntMsg to the node models among its own
// coherent requests.
task automatic test_rsp_credit_1_uc(int rounds, int ops, int gap);
  longint unsigned first_seed;
  first_seed = seed;
  for (int round = 0; round < rounds; round++) begin
    line_addr_t all[$];
    line_addr_t hot[$];
    line_addr_t local_lines[$];
    tb_cop reads[$];
    longint unsigned writes;
    longint unsigned messages;
    few_buffers(16, 16, 1, 16);
    uc_ranges = 1;
    start_round(round, rounds, first_seed, TB_NODES);
    writes = socket.sent_count(SL_UC_WR);
    messages = socket.sent_count(SL_INT_MSG);
    random_lines(6, 30, all, hot);
    foreach (all[i]) if (int'(tb_home_of(all[i])) == DUT) local_lines.push_back(all[i]);

    // Start coherent traffic, node models on the controller's lines only
    socket.random_lines = all;
    socket.random_ops_left = ops;
    socket.writeback_pct = 30;
    socket.random_on = 1;
    foreach (fnodes[k]) begin
      fnodes[k].random_lines = local_lines;
      fnodes[k].random_ops_left = ops / 2;
      fnodes[k].random_depth = 8;
      fnodes[k].random_on = 1;
    end

    // Send uncached operations among it
    uc_written.delete();
    uc_traffic(gap);
    drain("random and uncached traffic");

    // Read back one written register of each target
    foreach (uc_written[target])
      reads.push_back(socket.push_uc(SL_UC_RD, uc_written[target], 8'hff));
    foreach (reads[i]) wait_op(reads[i], "UcRd of a written register");
    drain("uncached reads");
    writes = socket.sent_count(SL_UC_WR) - writes;
    messages = socket.sent_count(SL_INT_MSG) - messages;
    $display("round %0d: %0d UcWr and %0d IntMsg sent, at most %0d CompAcks owed to the socket, six or more at %0d cycles",
             round + 1, writes, messages, compacks_owed_most, compacks_owed_six);
    if (writes == 0 || messages == 0) tb_fail("the socket sent no UcWr or no IntMsg");
    if (compacks_owed_six == 0) tb_fail("never were six CompAcks owed to the socket");
    sweep_lines(hot);
    check_error_status();
  end
  uc_ranges = 0;
endtask

// ---------------------------------------------------------------------
// Case selection
// ---------------------------------------------------------------------

task automatic run_credit_case(string name_case, output bit found);
  found = 1;
  case (name_case)
    "dat_credit_2": test_dat_credit_2(NUM_NODES > TB_NODES ? 1 : 3, 1500, 400,
                                       RRT_ENTRIES > 32 ? 32 : 10);
    "rsp_credit_1_uc": begin
      int gap;
      if (!$value$plusargs("uc_gap=%d", gap)) gap = 8;
      test_rsp_credit_1_uc(3, 1500, gap);
    end
    default: found = 0;
  endcase
endtask
