// Transaction-level reference model

typedef enum int {
  OP_LOAD  = 0,
  OP_STORE = 1,
  OP_EVICT = 2,
  OP_UNCACHED = 3
} tb_op_kind_e;

// One core operation, from issue to completion
class tb_cop;
  longint unsigned id;
  int agent;
  int core;
  tb_op_kind_e kind;
  line_addr_t line;
  longint unsigned issue;
  longint unsigned done_at;
  longint unsigned request_at;
  longint unsigned token;
  tb_poison_t poison;
  longint unsigned seen;
  bit done;
  bit started;
  bit stream;
  bit failed;
  // Uncached access or interrupt message
  sl_op_e uc_opcode;
  pa_t addr;
  int target;
  logic [7:0] info;
  longint unsigned uc_data;
  bit uc_poison;
  longint unsigned expect_data;
  bit expect_poison;
  bit performed;
  longint unsigned result;
endclass

class tb_write;
  longint unsigned cycle;
  longint unsigned token;
  tb_poison_t poison;
endclass

class tb_ref;
  tb_write history[line_addr_t][$];
  mesi_e holders[line_addr_t][int];
  tb_cop open_ops[longint unsigned];
  longint unsigned next_id;
  longint unsigned last_progress;
  longint unsigned completed;
  longint unsigned loads_checked;
  longint unsigned grants_checked;
  longint unsigned poisoned_seen;
  longint unsigned writes;
  longint unsigned bound;
  longint unsigned worst;
  // Uncached operations per source and target in socket order, not yet
  // performed at the target, and each register as the targets performed
  // its writes
  tb_cop uc_order[int][$];
  longint unsigned uc_regs[pa_t];
  bit uc_reg_poison[pa_t];
  longint unsigned uc_performed_count;
  longint unsigned uc_reads_checked;
  longint unsigned uc_failed;

  function new(longint unsigned completion_bound);
    bound = completion_bound;
    clear();
  endfunction

  // Restart with the machine after a reset
  function void clear();
    history.delete();
    holders.delete();
    open_ops.delete();
    uc_order.delete();
    uc_regs.delete();
    uc_reg_poison.delete();
    next_id = 1;
    last_progress = tb_cycle;
  endfunction

  function int unsigned outstanding();
    return open_ops.num();
  endfunction

  // Register a new operation
  function void issue(tb_cop op);
    op.id = next_id++;
    op.issue = tb_cycle;
    op.done = 0;
    open_ops[op.id] = op;
  endfunction

  // Retire an operation exactly once and within the bound
  function void complete(tb_cop op);
    longint unsigned took;
    if (!open_ops.exists(op.id))
      tb_fail($sformatf(
              "operation %0d (agent %0d %s line %h) completed twice or never issued",
              op.id,
              op.agent,
              op.kind.name(),
              op.line
              ));
    open_ops.delete(op.id);
    op.done = 1;
    op.done_at = tb_cycle;
    took = tb_cycle - op.issue;
    if (took > worst) worst = took;
    if (took > bound)
      tb_fail($sformatf(
              "agent %0d %s line %h took %0d cycles, over the bound of %0d",
              op.agent,
              op.kind.name(),
              op.line,
              took,
              bound
              ));
    completed++;
    last_progress = tb_cycle;
  endfunction

  // Record a write that became visible at this cycle
  function void write(int agent, line_addr_t line, longint unsigned token, tb_poison_t poison = '0);
    if (!holders.exists(line) || !holders[line].exists(agent) || holders[line][agent] != MESI_M)
      tb_fail($sformatf("agent %0d writes line %h without holding it in M", agent, line));
    record(line, token, poison);
  endfunction

  // Poison a line in its home memory while no agent caches it, as a memory
  // error would
  function void poison_memory(line_addr_t line, longint unsigned token, tb_poison_t poison);
    if (holders.exists(line) && holders[line].num() != 0)
      tb_fail($sformatf("line %h poisoned in memory while it is cached", line));
    record(line, token, poison);
  endfunction

  function void record(line_addr_t line, longint unsigned token, tb_poison_t poison);
    tb_write entry;
    entry = new();
    entry.cycle = tb_cycle;
    entry.token = token;
    entry.poison = poison;
    history[line].push_back(entry);
    writes++;
    prune(line);
  endfunction

  // Check a load against the writes current between its issue and completion
  function void check_load(tb_cop op, line_data_t data, tb_poison_t poison = '0);
    check_value(op, data, poison, "load");
    op.seen = tb_token_of(data);
    loads_checked++;
  endfunction

  // Check the data of an ownership grant the same way, because a real store
  // keeps the rest of the line
  function void check_grant(tb_cop op, line_data_t data, tb_poison_t poison = '0);
    check_value(op, data, poison, "ownership grant");
    grants_checked++;
  endfunction

  // Data and poison must match the last write before issue or a later one
  function void check_value(tb_cop op, line_data_t data, tb_poison_t poison, string what);
    longint unsigned token;
    longint unsigned base;
    tb_poison_t base_poison;
    bit found;
    token = tb_token_of(data);
    if (!tb_pattern_ok(data))
      tb_fail($sformatf(
              "agent %0d %s of line %h returned a torn line (word 0 %h)", op.agent, what, op.line, token
              ));
    base = tb_init_token(op.line);
    base_poison = '0;
    found = 0;
    if (history.exists(op.line)) begin
      foreach (history[op.line][i]) begin
        if (history[op.line][i].cycle <= op.issue) begin
          base = history[op.line][i].token;
          base_poison = history[op.line][i].poison;
        end else if (history[op.line][i].cycle <= tb_cycle && history[op.line][i].token == token &&
                     history[op.line][i].poison == poison)
          found = 1;
      end
    end
    if (token == base && poison == base_poison) found = 1;
    if (!found)
      tb_fail($sformatf(
              "agent %0d %s of line %h issued at %0d returned %h poison %b, expected %h poison %b or a later write",
              op.agent,
              what,
              op.line,
              op.issue,
              token,
              poison,
              base,
              base_poison
              ));
    if (poison != 0) poisoned_seen++;
  endfunction

  // Track cache states: one writer or many readers per line, machine-wide
  function void set_state(int agent, line_addr_t line, mesi_e state);
    if (state == MESI_I) begin
      if (holders.exists(line)) holders[line].delete(agent);
      return;
    end
    if (holders.exists(line)) begin
      foreach (holders[line][other]) begin
        if (other == agent) continue;
        if (state inside {MESI_M, MESI_E} || holders[line][other] inside {MESI_M, MESI_E})
          tb_fail($sformatf(
                  "line %h: agent %0d takes %s while agent %0d holds %s",
                  line,
                  agent,
                  state.name(),
                  other,
                  holders[line][other].name()
                  ));
      end
    end
    holders[line][agent] = state;
  endfunction

  // Fail an operation that is still open past the bound, so that a stall is
  // reported by the bound even where nothing waits for the operation
  function void check_open_bound();
    foreach (open_ops[id]) begin
      if (tb_cycle - open_ops[id].issue > bound)
        tb_fail($sformatf(
                "agent %0d %s line %h open for %0d cycles, over the bound of %0d",
                open_ops[id].agent,
                open_ops[id].kind.name(),
                open_ops[id].line,
                tb_cycle - open_ops[id].issue,
                bound
                ));
    end
  endfunction

  // Drop writes that no open load can still see
  function void prune(line_addr_t line);
    longint unsigned oldest;
    if (history[line].size() < 32) return;
    oldest = tb_cycle;
    foreach (open_ops[id]) if (open_ops[id].issue < oldest) oldest = open_ops[id].issue;
    while (history[line].size() > 1 && history[line][1].cycle <= oldest)
    void'(history[line].pop_front());
  endfunction

  // Report operations still open at the end of a run
  function void check_drained(string where);
    check_uc_drained(where);
    foreach (open_ops[id]) begin
      tb_fail($sformatf(
              "%s: agent %0d %s line %h issued at %0d never completed",
              where,
              open_ops[id].agent,
              open_ops[id].kind.name(),
              open_ops[id].line,
              open_ops[id].issue
              ));
    end
  endfunction
  // ---------------------------------------------------------------------
  // Uncached order
  // ---------------------------------------------------------------------

  function int uc_key(int source, int target);
    return source * MAX_NODES + target;
  endfunction

  // An uncached operation leaves its socket: queue it for its target
  function void uc_sent(int source, tb_cop op);
    op.performed = 0;
    uc_order[uc_key(source, op.target)].push_back(op);
  endfunction

  function bit uc_same(tb_cop op, sl_op_e opcode, pa_t addr, logic [7:0] info,
                       longint unsigned data, bit poison);
    return op.uc_opcode == opcode && op.addr == addr && op.info == info &&
        (opcode != SL_UC_WR || (tb_uc_bytes(data, info) == tb_uc_bytes(op.uc_data, info) &&
                                poison == op.uc_poison));
  endfunction

  // The target's socket performs an uncached operation. It must be the
  // oldest one of its source to that target that has not failed, or a
  // failed one ahead of that. A timed-out operation has failed at its source
  // but can still arrive late, and the rest of the failed ones were never
  // sent. The failed operations before the one performed are dropped.
  function void uc_performed(int target, sl_op_e opcode, pa_t addr, logic [7:0] info,
                             longint unsigned data, bit poison);
    int source;
    int key;
    int found;
    tb_cop expected;
    source = int'(tb_uc_source(addr));
    key = uc_key(source, target);
    found = -1;
    expected = null;
    if (uc_order.exists(key))
      foreach (uc_order[key][i]) begin
        if (uc_same(uc_order[key][i], opcode, addr, info, data, poison)) begin
          found = i;
          break;
        end
        if (!uc_order[key][i].failed) begin
          expected = uc_order[key][i];
          break;
        end
      end
    if (found < 0 && expected == null) begin
      tb_fail($sformatf(
              "node %0d performs %s at %h for node %0d, which has nothing outstanding to it",
              target,
              opcode.name(),
              addr,
              source
              ));
      return;
    end
    if (found < 0) begin
      tb_fail($sformatf(
              "node %0d performs %s at %h info %h data %h poison %b from node %0d, socket order expects %s at %h info %h data %h poison %b",
              target,
              opcode.name(),
              addr,
              info,
              data,
              poison,
              source,
              expected.uc_opcode.name(),
              expected.addr,
              expected.info,
              expected.uc_data,
              expected.uc_poison
              ));
      return;
    end
    if (uc_order[key][found].failed)
      tb_note($sformatf("node %0d performs the failed %s at %h from node %0d late", target,
                        opcode.name(), addr, source));
    begin
      tb_cop op;
      longint unsigned value;
      bit reg_poison;
      op = uc_order[key][found];
      value = uc_regs.exists(addr) ? uc_regs[addr] : tb_uc_init(addr);
      reg_poison = uc_reg_poison.exists(addr) ? uc_reg_poison[addr] : 1'b0;
      op.performed = 1;
      case (opcode)
        SL_UC_WR: begin
          uc_regs[addr] = tb_uc_merge(value, data, info);
          uc_reg_poison[addr] = poison;
        end
        SL_UC_RD: begin
          op.expect_data   = value;
          op.expect_poison = reg_poison;
        end
        default: ;
      endcase
    end
    for (int i = 0; i <= found; i++) void'(uc_order[key].pop_front());
    uc_performed_count++;
    last_progress = tb_cycle;
  endfunction

  // Completion at the source; a read returns what its source last wrote
  function void uc_complete(tb_cop op, longint unsigned data, bit poison, bit error);
    complete(op);
    op.result = data;
    if (error) begin
      op.failed = 1;
      uc_failed++;
      return;
    end
    if (op.uc_opcode != SL_UC_RD) return;

    // Data that no target read, for example the answer of another read
    if (!op.performed) begin
      tb_fail($sformatf("UcRd of %h by node %0d returned %h before its target performed it",
                        op.addr, op.agent / 4, data));
      return;
    end
    if (tb_uc_bytes(data, op.info) != tb_uc_bytes(op.expect_data, op.info) ||
        poison != op.expect_poison)
      tb_fail($sformatf(
              "UcRd of %h by node %0d returned %h poison %b, the writes performed before it left %h poison %b (byte enables %h)",
              op.addr,
              op.agent / 4,
              tb_uc_bytes(
                  data, op.info
              ),
              poison,
              tb_uc_bytes(
                  op.expect_data, op.info
              ),
              op.expect_poison,
              op.info
              ));
    uc_reads_checked++;
  endfunction

  // Operations sent and not yet performed, failed ones left out
  function int unsigned uc_pending();
    int unsigned count;
    count = 0;
    foreach (uc_order[key]) foreach (uc_order[key][i]) if (!uc_order[key][i].failed) count++;
    return count;
  endfunction

  function void check_uc_drained(string where);
    foreach (uc_order[key])
    foreach (uc_order[key][i])
    if (!uc_order[key][i].failed)
      tb_fail($sformatf(
              "%s: %s at %h from node %0d was never performed at node %0d",
              where,
              uc_order[key][i].uc_opcode.name(),
              uc_order[key][i].addr,
              key / MAX_NODES,
              key % MAX_NODES
              ));
  endfunction
endclass
