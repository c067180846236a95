// Read legs at the controller ports

// Port events of one remote read, in the order a read passes them
typedef enum int {
  LEG_SOCK_REQ,
  LEG_FAB_REQ_OUT,
  LEG_FAB_REQ_IN,
  LEG_HOME_SOCK_REQ,
  LEG_HOME_DATA,
  LEG_FAB_RSP_OUT,
  LEG_FAB_RSP_IN,
  LEG_SOCK_DATA,
  LEG_POINTS
} tb_leg_point_e;

// Legs reported, each between two events, and three totals
typedef enum int {
  LEG_REQUEST,
  LEG_REQ_FABRIC,
  LEG_HOME_IN,
  LEG_HOME_SOCKET,
  LEG_HOME_OUT,
  LEG_RSP_FABRIC,
  LEG_DELIVER,
  LEG_FREE,
  LEG_DISPATCH,
  LEG_ACCEPT,
  LEG_ROUND_TRIP,
  LEG_LIFETIME,
  LEG_COUNT
} tb_leg_e;

class tb_legs;
  string title;
  bit home_only;

  // Reads are told apart by line, which a stream never reads twice
  bit counting;
  longint unsigned at[line_addr_t][LEG_POINTS];
  int requester[line_addr_t];
  bit counted[line_addr_t];
  line_addr_t request_line[int][int];
  line_addr_t home_line[int][int];
  longint unsigned asked[int][int];

  // Frees and acceptances of the requesters, matched in order. A request
  // is accepted when its REQ credit comes back, because the link agent
  // returns it as the request leaves dispatch. A recorder starts on an idle
  // link after the first credit offer, so every credit it sees returns one
  // of the requests it saw.
  longint unsigned arrived[int][$];
  longint unsigned free_at[int][$];
  longint unsigned accept_at[int][$];
  int held_after;

  // Samples per leg, and per requester for the means
  int samples[LEG_COUNT][$];
  longint sums[LEG_COUNT][int];
  longint unsigned counts[LEG_COUNT][int];

  function new(string name);
    title = name;
    this.counting = 0;
    this.home_only = 0;
    this.held_after = 8;
  endfunction

  static function string leg_name(tb_leg_e leg);
    case (leg)
      LEG_REQUEST: return "socket request to fabric request (requester)";
      LEG_REQ_FABRIC: return "fabric request, requester port to home port";
      LEG_HOME_IN: return "home port to home socket request";
      LEG_HOME_SOCKET: return "home socket request to its data";
      LEG_HOME_OUT: return "home data to fabric response out";
      LEG_RSP_FABRIC: return "fabric response, home port to requester port";
      LEG_DELIVER: return "requester port to last socket data beat";
      LEG_FREE: return "last data beat to next read accepted";
      LEG_DISPATCH: return "socket request to its REQ credit (requester)";
      LEG_ACCEPT: return "socket request to Defer (requester)";
      LEG_ROUND_TRIP: return "fabric request out to response in";
      LEG_LIFETIME: return "socket request to last data beat";
      default: return "?";
    endcase
  endfunction

  function real mean(tb_leg_e leg);
    longint total;
    if (samples[leg].size() == 0) return 0.0;
    total = 0;
    foreach (samples[leg][i]) total += longint'(samples[leg][i]);
    return real'(total) / real'(samples[leg].size());
  endfunction

  // Record one sample of a leg
  function void add(tb_leg_e leg, int node, longint value);
    samples[leg].push_back(int'(value));
    if (!sums[leg].exists(node)) begin
      sums[leg][node]   = 0;
      counts[leg][node] = 0;
    end
    sums[leg][node] += value;
    counts[leg][node]++;
  endfunction

  function void mark(line_addr_t line, tb_leg_point_e point);
    if (!at.exists(line) || at[line][point] != 0) return;
    at[line][point] = tb_cycle;
  endfunction

  function void add_span(tb_leg_e leg, line_addr_t line, tb_leg_point_e from, tb_leg_point_e to);
    if (at[line][from] == 0 || at[line][to] == 0) return;
    add(leg, requester[line], longint'(at[line][to]) - longint'(at[line][from]));
  endfunction

  // Close a read at its last data beat
  function void finish(line_addr_t line);
    if (counted[line]) begin
      add_span(LEG_REQUEST, line, LEG_SOCK_REQ, LEG_FAB_REQ_OUT);
      add_span(LEG_REQ_FABRIC, line, LEG_FAB_REQ_OUT, LEG_FAB_REQ_IN);
      add_span(LEG_HOME_IN, line, LEG_FAB_REQ_IN, LEG_HOME_SOCK_REQ);
      add_span(LEG_HOME_SOCKET, line, LEG_HOME_SOCK_REQ, LEG_HOME_DATA);
      add_span(LEG_HOME_OUT, line, LEG_HOME_DATA, LEG_FAB_RSP_OUT);
      add_span(LEG_RSP_FABRIC, line, LEG_FAB_RSP_OUT, LEG_FAB_RSP_IN);
      add_span(LEG_DELIVER, line, LEG_FAB_RSP_IN, LEG_SOCK_DATA);
      add_span(LEG_ROUND_TRIP, line, LEG_FAB_REQ_OUT, LEG_FAB_RSP_IN);
      add_span(LEG_LIFETIME, line, LEG_SOCK_REQ, LEG_SOCK_DATA);
    end
    at.delete(line);
    requester.delete(line);
    counted.delete(line);
  endfunction

  // Match each late acceptance with the oldest free before it. An
  // acceptance with no free waiting was held by something else and is
  // dropped.
  function void match(int n);
    while (free_at[n].size() != 0 && accept_at[n].size() != 0) begin
      longint unsigned freed;
      longint unsigned accepted;
      freed = free_at[n].pop_front();
      accepted = accept_at[n].pop_front();
      if (counting) add(LEG_FREE, n, longint'(accepted) - longint'(freed));
    end
    accept_at[n].delete();
  endfunction

  // Socket port of node n, toward the controller and toward the socket
  function void sock_in(int n, sl_flit_t flit);
    for (int s = 0; s < SL_MSG_SLOTS; s++) begin
      line_addr_t line;
      if (!flit.msg[s].valid) continue;
      line = line_of(flit.msg[s].addr);
      if (sl_chan_of(flit.msg[s].opcode) == SL_CH_REQ) arrived[n].push_back(tb_cycle);
      if (flit.msg[s].opcode == SL_RD_SHARED && tb_home_of(line) != n) begin
        asked[n][int'(flit.msg[s].tag)] = tb_cycle;
        request_line[n][int'(flit.msg[s].tag)] = line;
        if (!at.exists(line)) begin
          for (int p = 0; p < LEG_POINTS; p++) at[line][p] = 0;
          requester[line] = n;
          counted[line] = counting;
          at[line][LEG_SOCK_REQ] = tb_cycle;
        end
      end
    end
    if (flit.dat.valid && flit.dat.opcode == SL_DAT_CMP && home_line.exists(n) &&
        home_line[n].exists(int'(flit.dat.tag))) begin
      mark(home_line[n][int'(flit.dat.tag)], LEG_HOME_DATA);
      home_line[n].delete(int'(flit.dat.tag));
    end
  endfunction

  function void sock_out(int n, sl_flit_t flit);
    for (int s = 0; s < SL_MSG_SLOTS; s++) begin
      line_addr_t line;
      int tag;
      if (!flit.msg[s].valid) continue;
      line = line_of(flit.msg[s].addr);
      tag  = int'(flit.msg[s].tag);
      if (flit.msg[s].opcode inside {SL_RD_SHARED, SL_RD_OWN} && at.exists(line) &&
          tb_home_of(line) == n) begin
        home_line[n][tag] = line;
        mark(line, LEG_HOME_SOCK_REQ);
      end

      // Time the Defer of each read
      if (flit.msg[s].opcode == SL_DEFER && asked.exists(n) && asked[n].exists(tag)) begin
        if (request_line[n].exists(tag) && at.exists(request_line[n][tag]) &&
            counted[request_line[n][tag]])
          add(LEG_ACCEPT, n, longint'(tb_cycle - asked[n][tag]));
        asked[n].delete(tag);
      end
    end

    // Take each returned REQ credit as the dispatch of the oldest request.
    // One that waited longer than unloaded was accepted into a freed entry.
    for (int k = 0; k < int'(flit.credit.req); k++) begin
      longint unsigned held;
      if (!arrived.exists(n) || arrived[n].size() == 0) continue;
      held = tb_cycle - arrived[n].pop_front();
      if (counting) add(LEG_DISPATCH, n, longint'(held));
      if (held > longint'(held_after)) begin
        accept_at[n].push_back(tb_cycle);
        match(n);
      end
    end
    if (flit.dat.valid && flit.dat.opcode == SL_DAT_CMP &&
        int'(flit.dat.beat) == BEATS_PER_LINE - 1 && request_line.exists(n) &&
        request_line[n].exists(int'(flit.dat.tag))) begin
      line_addr_t line;
      line = request_line[n][int'(flit.dat.tag)];
      request_line[n].delete(int'(flit.dat.tag));
      // Count a free only while the oldest request waits longer than unloaded
      if (arrived.exists(n) && arrived[n].size() != 0 &&
          tb_cycle - arrived[n][0] > longint'(held_after)) begin
        free_at[n].push_back(tb_cycle);
        match(n);
      end
      if (at.exists(line)) begin
        mark(line, LEG_SOCK_DATA);
        finish(line);
      end
    end
  endfunction

  // Fabric ports of node n, out of the controller and into it
  function void fab_out(int n, fab_flit_t flit);
    line_addr_t line;
    if (!(flit.sb.ftype inside {FT_CTRL, FT_DHEAD})) return;
    line = line_of(flit.sb.hdr.addr);
    if (!at.exists(line)) return;
    if (flit.sb.hdr.opcode == F_RD_SHARED && requester[line] == n) mark(line, LEG_FAB_REQ_OUT);
    if (flit.sb.hdr.opcode inside {F_DATA_S, F_DATA_M} && !flit.sb.hdr.to_home &&
        int'(flit.sb.hdr.dst) == requester[line]) begin
      mark(line, LEG_FAB_RSP_OUT);
      if (home_only) finish(line);
    end
  endfunction

  function void fab_in(int n, fab_flit_t flit);
    line_addr_t line;
    if (!(flit.sb.ftype inside {FT_CTRL, FT_DHEAD})) return;
    line = line_of(flit.sb.hdr.addr);

    // Open a read at its home when the requester's ports are not watched. A
    // read served by a forward never leaves the home with data, so a later
    // read of its line starts the record again.
    if (home_only && flit.sb.hdr.opcode == F_RD_SHARED && tb_home_of(line) == n) begin
      for (int p = 0; p < LEG_POINTS; p++) at[line][p] = 0;
      requester[line] = int'(flit.sb.hdr.src);
      counted[line] = counting;
    end
    if (!at.exists(line)) return;
    if (flit.sb.hdr.opcode == F_RD_SHARED && tb_home_of(line) == n) mark(line, LEG_FAB_REQ_IN);
    if (flit.sb.hdr.opcode inside {F_DATA_S, F_DATA_M} && !flit.sb.hdr.to_home &&
        requester[line] == n)
      mark(line, LEG_FAB_RSP_IN);
  endfunction

  // Mean and 99th percentile of each leg, and the mean per requester
  function void report();
    $display("%s legs, cycles: mean, 99th percentile, reads", title);
    for (int leg = 0; leg < LEG_COUNT; leg++) begin
      int sorted[$];
      longint total;
      string per_node;
      if (samples[leg].size() == 0) begin
        $display("  %-46s no reads", leg_name(tb_leg_e'(leg)));
        continue;
      end
      sorted = samples[leg];
      sorted.sort();
      total = 0;
      foreach (sorted[i]) total += longint'(sorted[i]);
      per_node = "";
      foreach (sums[leg][n])
      per_node = {
        per_node, $sformatf(" n%0d %0.1f", n, real'(sums[leg][n]) / real'(counts[leg][n]))
      };
      $display("  %-46s %7.1f %6d %6d  (mean by requester:%s)", leg_name(tb_leg_e'(leg)),
               real'(total) / real'(sorted.size()), sorted[(sorted.size() * 99 + 99) / 100 - 1],
               sorted.size(), per_node);
    end
    foreach (free_at[n])
    if (free_at[n].size() != 0 || accept_at[n].size() != 0)
      $display("  node %0d: %0d frees and %0d acceptances left unmatched", n, free_at[n].size(),
               accept_at[n].size());
  endfunction
endclass
