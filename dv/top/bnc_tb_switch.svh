// Fabric switch model

class tb_pkt;
  fab_hdr_t hdr;
  vnet_e vnet;
  bit has_data;
  beat_t beat[2];
  bit poison[2];
  int from_node;
  int from_port;
  longint unsigned ready_at;
  longint unsigned arrived;
  longint unsigned id;

  function int flits();
    return has_data ? 2 : 1;
  endfunction

  function string describe();
    return $sformatf(
        "%s %0d->%0d line %h req %0d/%0d",
        hdr.opcode.name(),
        hdr.src,
        hdr.dst,
        line_of(
            hdr.addr
        ),
        hdr.req_node,
        hdr.req_txn
    );
  endfunction
endclass

// Packets matching a filter are held until released
class tb_hold;
  fab_op_e opcode;
  int dst;
  bit any_line;
  line_addr_t line;
  int count;
  tb_pkt held[$];
endclass

class tb_pkt_queue;
  tb_pkt items[$];
endclass

class tb_switch;
  int nodes;
  tb_rng rng;
  tb_fab_link ports[][FAB_PORTS];
  // Per node, port and network, indexed by slot()
  tb_pkt partial[];
  tb_pkt_queue egress[];
  int free_later[];
  bit credit_frozen[];

  // Settings
  int latency_min[FAB_VNETS] = '{4, 4, 4};
  int latency_max[FAB_VNETS] = '{4, 4, 4};
  bit reorder = 0;
  int credit_hold_pct = 0;
  bit cross_ports = 0;
  bit strict = 1;
  tb_hold holds[$];

  // Observation
  tb_pkt log[$];
  bit keep_log = 1;
  longint unsigned next_id;
  longint unsigned packets;
  // Packets sent to a node ahead of an older one of the same network, and
  // poisoned data packets delivered to each node
  longint unsigned overtakes[FAB_VNETS];
  longint unsigned poisoned_to[];

  function new(int node_count, longint unsigned seed);
    nodes = node_count;
    rng = new(seed);
    ports = new[nodes];
    partial = new[nodes * FAB_PORTS * FAB_VNETS];
    egress = new[nodes * FAB_PORTS * FAB_VNETS];
    free_later = new[nodes * FAB_PORTS * FAB_VNETS];
    credit_frozen = new[nodes * FAB_PORTS * FAB_VNETS];
    poisoned_to = new[nodes];
    foreach (egress[i]) egress[i] = new();
    for (int n = 0; n < nodes; n++)
      for (int p = 0; p < FAB_PORTS; p++) begin
        longint unsigned offset;
        offset = longint'(n) * 2 + longint'(p) + 1;
        ports[n][p] = new($sformatf("switch port %0d.%0d", n, p), seed + offset);
      end
    reset();
  endfunction

  function int slot(int node, int port, int vnet);
    return (node * FAB_PORTS + port) * FAB_VNETS + vnet;
  endfunction

  function void reset();
    for (int n = 0; n < nodes; n++)
    for (int p = 0; p < FAB_PORTS; p++) begin
      ports[n][p].reset();
      for (int v = 0; v < FAB_VNETS; v++) begin
        partial[slot(n, p, v)] = null;
        egress[slot(n, p, v)].items.delete();
        free_later[slot(n, p, v)] = 0;
        credit_frozen[slot(n, p, v)] = 0;
      end
    end
    holds.delete();
    log.delete();
    next_id = 1;
  endfunction

  // Hold packets of one kind to one node, optionally one line
  function tb_hold hold(fab_op_e opcode, int dst, bit any_line, line_addr_t line, int count);
    tb_hold entry;
    entry = new();
    entry.opcode = opcode;
    entry.dst = dst;
    entry.any_line = any_line;
    entry.line = line;
    entry.count = count;
    holds.push_back(entry);
    return entry;
  endfunction

  // Stop or restart the credit returns of one network to a node on both ports
  function void freeze_credits(int node, int vnet, bit frozen);
    for (int p = 0; p < FAB_PORTS; p++) credit_frozen[slot(node, p, vnet)] = frozen;
  endfunction

  function void release_hold(tb_hold entry);
    foreach (entry.held[i]) begin
      entry.held[i].ready_at = tb_cycle;
      enqueue(entry.held[i]);
    end
    entry.held.delete();
    entry.count = 0;
  endfunction

  function void enqueue(tb_pkt packet);
    int port;
    port = packet.from_port;
    if (cross_ports) port = rng.below(FAB_PORTS);
    egress[slot(int'(packet.hdr.dst), port, int'(packet.vnet))].items.push_back(packet);
  endfunction

  function int count_seen(fab_op_e opcode, int dst);
    int count;
    count = 0;
    foreach (log[i])
    if (log[i].hdr.opcode == opcode && (dst < 0 || int'(log[i].hdr.dst) == dst)) count++;
    return count;
  endfunction

  // Route a whole packet received from a node
  function void route(tb_pkt packet);
    int dst;
    dst = int'(packet.hdr.dst);
    packet.id = next_id++;
    packet.arrived = tb_cycle;
    packets++;
    if (vnet_of(packet.hdr.opcode) != packet.vnet)
      tb_fail($sformatf(
              "switch: %s from node %0d sent on %s",
              packet.hdr.opcode.name(),
              packet.from_node,
              packet.vnet.name()
              ));
    if (fab_has_data(packet.hdr.opcode) != packet.has_data)
      tb_fail($sformatf(
              "switch: %s from node %0d with wrong data flag",
              packet.hdr.opcode.name(),
              packet.from_node
              ));
    if (dst >= nodes)
      tb_fail($sformatf("switch: packet %s to node %0d outside the machine", packet.describe(), dst
              ));
    if (dst == packet.from_node)
      tb_fail($sformatf("switch refuses packet %s addressed to its sender", packet.describe()));
    if (int'(packet.hdr.src) != packet.from_node)
      tb_fail($sformatf(
              "switch: packet %s arrived from node %0d", packet.describe(), packet.from_node));
    if (keep_log) log.push_back(packet);
    if (tb_verbose) tb_note($sformatf("switch routes %s", packet.describe()));
    packet.ready_at = tb_cycle +
        longint'(rng.range(latency_min[int'(packet.vnet)], latency_max[int'(packet.vnet)]));
    foreach (holds[h]) begin
      if (holds[h].count > 0 && holds[h].opcode == packet.hdr.opcode &&
          (holds[h].dst < 0 || holds[h].dst == dst) &&
          (holds[h].any_line || holds[h].line == line_of(
              packet.hdr.addr
          ))) begin
        holds[h].count--;
        holds[h].held.push_back(packet);
        tb_note($sformatf("switch holds %s", packet.describe()));
        return;
      end
    end
    enqueue(packet);
  endfunction

  // Assemble packets from flits accepted by a switch port
  function void collect(int node, int port);
    tb_fab_link link;
    link = ports[node][port];
    while (link.rx_out.size() != 0) begin
      fab_flit_t flit;
      int v;
      flit = link.rx_out.pop_front();
      v = int'(flit.sb.vnet);
      case (flit.sb.ftype)
        FT_CTRL, FT_DHEAD: begin
          tb_pkt packet;
          if (partial[slot(node, port, v)] != null)
            tb_fail($sformatf(
                    "switch port %0d.%0d: new packet while a data packet is open", node, port));
          packet = new();
          packet.hdr = flit.sb.hdr;
          packet.vnet = flit.sb.vnet;
          packet.from_node = node;
          packet.from_port = port;
          packet.has_data = flit.sb.ftype == FT_DHEAD;
          packet.beat[0] = flit.payload;
          packet.poison[0] = flit.sb.poison;
          if (packet.has_data) begin
            partial[slot(node, port, v)] = packet;
          end else begin
            free_later[slot(node, port, v)] += 1;
            route(packet);
          end
        end
        FT_DTAIL: begin
          tb_pkt packet;
          packet = partial[slot(node, port, v)];
          if (packet == null)
            tb_fail($sformatf("switch port %0d.%0d: data tail without a head", node, port));
          packet.beat[1] = flit.payload;
          packet.poison[1] = flit.sb.poison;
          partial[slot(node, port, v)] = null;
          free_later[slot(node, port, v)] += 2;
          route(packet);
        end
        default: ;
      endcase
    end
  endfunction

  // Pick the next packet for a port: oldest ready, or any ready one when reordering
  function void schedule(int node, int port);
    tb_fab_link link;
    int order[FAB_VNETS];
    link = ports[node][port];
    if (link.tx_q.size() > 1) return;
    for (int v = 0; v < FAB_VNETS; v++) order[v] = v;
    for (int v = FAB_VNETS - 1; v > 0; v--) begin
      int j;
      int swap;
      j = rng.below(v + 1);
      swap = order[v];
      order[v] = order[j];
      order[j] = swap;
    end
    foreach (order[k]) begin
      int v;
      int pick;
      int ready[$];
      tb_pkt packet;
      v = order[k];
      ready.delete();
      foreach (egress[slot(
          node, port, v
      )].items[i])
      if (egress[slot(node, port, v)].items[i].ready_at <= tb_cycle) ready.push_back(i);
      if (ready.size() == 0) continue;
      pick   = reorder ? ready[rng.below(ready.size())] : ready[0];
      packet = egress[slot(node, port, v)].items[pick];
      if (!link.can_send(v, packet.flits())) continue;
      egress[slot(node, port, v)].items.delete(pick);
      if (older_waiting(node, v, packet.id)) overtakes[v]++;
      if (packet.has_data && (packet.poison[0] || packet.poison[1])) poisoned_to[node]++;
      send_packet(link, packet);
      return;
    end
  endfunction

  function bit older_waiting(int node, int vnet, longint unsigned id);
    for (int p = 0; p < FAB_PORTS; p++)
    foreach (egress[slot(node, p, vnet)].items[i])
    if (egress[slot(node, p, vnet)].items[i].id < id) return 1;
    return 0;
  endfunction

  function void send_packet(tb_fab_link link, tb_pkt packet);
    fab_flit_t flit;
    flit = '0;
    flit.sb.vnet = packet.vnet;
    flit.sb.hdr = packet.hdr;
    flit.sb.ftype = packet.has_data ? FT_DHEAD : FT_CTRL;
    flit.sb.poison = packet.poison[0];
    flit.payload = packet.beat[0];
    link.queue_flit(flit);
    if (packet.has_data) begin
      flit.sb.ftype  = FT_DTAIL;
      flit.sb.poison = packet.poison[1];
      flit.payload   = packet.beat[1];
      link.queue_flit(flit);
    end
  endfunction

  // One cycle for one port: take the node's flit, give the next one
  function void port_cycle(int node, int port, bit rx_valid, fab_flit_t rx_flit,
                           output bit tx_valid, output fab_flit_t tx_flit);
    tb_fab_link link;
    link = ports[node][port];
    link.strict = strict;
    link.rx_cycle(rx_valid, rx_flit);
    collect(node, port);
    for (int v = 0; v < FAB_VNETS; v++) begin
      if (free_later[slot(node, port, v)] != 0 && !credit_frozen[slot(node, port, v)] &&
          !rng.chance(credit_hold_pct)) begin
        link.free(v, free_later[slot(node, port, v)]);
        free_later[slot(node, port, v)] = 0;
      end
    end
    schedule(node, port);
    link.tick();
    link.tx_cycle(tx_valid, tx_flit);
  endfunction

  function int held_packets();
    int count;
    count = 0;
    foreach (holds[h]) count += holds[h].held.size();
    return count;
  endfunction

  function int queued_packets();
    int count;
    count = 0;
    foreach (egress[i]) count += egress[i].items.size();
    return count;
  endfunction
endclass
