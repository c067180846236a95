// Fabric packet log queries and waits

function automatic tb_pkt find_packet(fab_op_e opcode, int src, int dst, line_addr_t line);
  tb_pkt found;
  found = null;
  foreach (fabric.log[i])
  if (fabric.log[i].hdr.opcode == opcode && (src < 0 || int'(fabric.log[i].hdr.src) == src) &&
        (dst < 0 || int'(fabric.log[i].hdr.dst) == dst) &&
        line_of(
          fabric.log[i].hdr.addr
      ) == line)
    found = fabric.log[i];
  return found;
endfunction

function automatic int count_packets(fab_op_e opcode, int src, int dst, line_addr_t line);
  int count;
  count = 0;
  foreach (fabric.log[i])
  if (fabric.log[i].hdr.opcode == opcode && (src < 0 || int'(fabric.log[i].hdr.src) == src) &&
        (dst < 0 || int'(fabric.log[i].hdr.dst) == dst) &&
        line_of(
          fabric.log[i].hdr.addr
      ) == line)
    count++;
  return count;
endfunction

function automatic void expect_packet(fab_op_e opcode, int src, int dst, line_addr_t line,
                                      string why);
  if (find_packet(opcode, src, dst, line) == null)
    tb_fail($sformatf("%s: no %s from %0d to %0d for line %h", why, opcode.name(), src, dst, line
            ));
endfunction

function automatic void expect_no_packet(fab_op_e opcode, int src, int dst, line_addr_t line,
                                         string why);
  if (find_packet(opcode, src, dst, line) != null)
    tb_fail($sformatf(
            "%s: unexpected %s from %0d to %0d for line %h", why, opcode.name(), src, dst, line));
endfunction

// Invs for a line that one node sent on behalf of one requester
function automatic void inv_targets_seen(int home, int requester, bit to_home, line_addr_t line,
                                         longint unsigned since, output bit seen[MAX_NODES],
                                         output int count);
  foreach (seen[i]) seen[i] = 0;
  count = 0;
  foreach (fabric.log[i]) begin
    tb_pkt packet;
    packet = fabric.log[i];
    if (packet.hdr.opcode != F_INV || int'(packet.hdr.src) != home || packet.arrived < since ||
        line_of(
            packet.hdr.addr
        ) != line || packet.hdr.to_home != to_home)
      continue;
    if (!to_home && int'(packet.hdr.req_node) != requester) continue;
    if (seen[int'(packet.hdr.dst)])
      tb_fail($sformatf("node %0d sent two Invs to node %0d for line %h", home, packet.hdr.dst, line
              ));
    seen[int'(packet.hdr.dst)] = 1;
    count++;
  end
endfunction

// Expected pair-vector targets: both nodes of each marked pair, except the
// home, the requester and nodes at or above the node count
function automatic void vector_targets(int home, int requester, int sharers[$],
                                       output bit expected[MAX_NODES], output int count);
  bit pairs[PAIR_VEC_W];
  foreach (pairs[i]) pairs[i] = 0;
  foreach (sharers[i]) pairs[sharers[i]/2] = 1;
  count = 0;
  for (int n = 0; n < MAX_NODES; n++) begin
    expected[n] = pairs[n/2] && n != home && n != requester && n < node_count;
    if (expected[n]) count++;
  end
endfunction

function automatic void check_targets(string what, bit expected[MAX_NODES], bit seen[MAX_NODES]);
  for (int n = 0; n < MAX_NODES; n++)
  if (expected[n] != seen[n])
    tb_fail($sformatf("%s: node %0d %s an Inv", what, n, seen[n] ? "got" : "did not get"));
endfunction

// Packets logged at or after index first
function automatic int count_packets_from(int first, fab_op_e opcode, int src, int dst,
                                          line_addr_t line);
  int count;
  count = 0;
  for (int i = first; i < fabric.log.size(); i++)
  if (fabric.log[i].hdr.opcode == opcode && (src < 0 || int'(fabric.log[i].hdr.src) == src) &&
      (dst < 0 || int'(fabric.log[i].hdr.dst) == dst) && line_of(fabric.log[i].hdr.addr) == line)
    count++;
  return count;
endfunction

task automatic wait_op(tb_cop op, string what);
  longint unsigned start;
  start = tb_cycle;
  while (!op.done) begin
    @(posedge clk);
    if (tb_cycle - start > longint'(watchdog_limit))
      tb_fail($sformatf(
              "%s: agent %0d %s line %h not done after %0d cycles",
              what,
              op.agent,
              op.kind.name(),
              op.line,
              watchdog_limit
              ));
  end
endtask

// Wait for a held packet to be caught by the switch
task automatic wait_held(tb_hold hold, string what);
  for (int waited = 0; hold.held.size() == 0; waited++) begin
    if (waited > watchdog_limit)
      tb_fail($sformatf("%s: the switch never saw the packet to hold", what));
    @(posedge clk);
  end
endtask

// Wait for a packet to pass the switch
task automatic wait_packet(fab_op_e opcode, int src, int dst, line_addr_t line, string what);
  for (int waited = 0; find_packet(opcode, src, dst, line) == null; waited++) begin
    if (waited > watchdog_limit)
      tb_fail($sformatf("%s: no %s from %0d to %0d for line %h", what, opcode.name(), src, dst, line));
    @(posedge clk);
  end
endtask
