// Fabric link layer model, one end of a link

typedef enum int {
  CORRUPT_ANY,
  CORRUPT_IDLE,
  CORRUPT_CTRL,
  CORRUPT_DATA
} tb_corrupt_e;

class tb_fab_link;
  string name;
  tb_rng rng;

  // Settings
  int replay_depth = 64;
  int replay_timeout = 256;
  int rx_capacity[FAB_VNETS] = '{16, 16, 16};
  // Fail on any bad CRC or gap, for a partner whose flits are never corrupted
  bit strict = 0;
  bit tail_due;

  // Transmit side
  bit up;
  seq_t next_seq;
  fab_flit_t replay[$];
  int replay_index;
  bit replaying;
  fab_flit_t tx_q[$];
  fab_credit_t peer_credit[FAB_VNETS];
  int consumed[FAB_VNETS];
  longint unsigned last_ack_move;

  // Receive side
  seq_t expected;
  bit in_error;
  bit nak_owed;
  fab_credit_t credit_out[FAB_VNETS];
  int held[FAB_VNETS];
  fab_flit_t rx_out[$];

  // Error injection
  tb_corrupt_e corrupt_kind[$];
  int corrupt_skip[$];
  // Freeze the ack field, and corrupt the next flit that carries a nak
  bit ack_hold;
  seq_t held_ack;
  bit corrupt_nak;

  // Statistics
  longint unsigned sent_new;
  longint unsigned sent_replay;
  longint unsigned naks_sent;
  longint unsigned naks_taken;
  longint unsigned timer_replays;
  longint unsigned crc_errors;
  longint unsigned corrupted;
  longint unsigned first_corrupted_at;
  longint unsigned accepted;
  longint unsigned last_accepted_at;
  fab_flit_t last_accepted;
  longint unsigned duplicates;

  function new(string link_name, longint unsigned seed);
    name = link_name;
    rng  = new(seed);
    reset();
  endfunction

  function void reset();
    up = 0;
    next_seq = 0;
    replay.delete();
    replay_index = 0;
    replaying = 0;
    tx_q.delete();
    last_ack_move = tb_cycle;
    expected = 0;
    tail_due = 0;
    in_error = 0;
    nak_owed = 0;
    rx_out.delete();
    corrupt_kind.delete();
    corrupt_skip.delete();
    ack_hold = 0;
    held_ack = 0;
    corrupt_nak = 0;
    for (int v = 0; v < FAB_VNETS; v++) begin
      peer_credit[v] = 0;
      consumed[v] = 0;
      credit_out[v] = 0;
      held[v] = 0;
    end
  endfunction

  // Corrupt the flit that matches after skipping some matching flits
  function void inject(tb_corrupt_e kind, int skip);
    corrupt_kind.push_back(kind);
    corrupt_skip.push_back(skip);
  endfunction

  function void hold_acks(bit on);
    if (on && !ack_hold) held_ack = expected - 1;
    ack_hold = on;
  endfunction

  // Sequenced flits the partner still holds for replay, as seen from here
  function int partner_unacked();
    return int'(seq_t'(expected - seq_t'(1) - held_ack));
  endfunction

  function int credits(int vnet);
    return int'(fab_credit_t'(peer_credit[vnet] - fab_credit_t'(consumed[vnet])));
  endfunction

  // Room for a packet of the given flits, in credits and in the replay buffer
  function bit can_send(int vnet, int flits);
    return up && credits(vnet) - pending_flits(vnet) >= flits &&
        replay.size() + tx_q.size() + flits <= replay_depth;
  endfunction

  function int pending_flits(int vnet);
    int count;
    count = 0;
    foreach (tx_q[i]) if (int'(tx_q[i].sb.vnet) == vnet) count++;
    return count;
  endfunction

  function void queue_flit(fab_flit_t flit);
    tx_q.push_back(flit);
  endfunction

  // Upper layer frees receive buffers, returned through the cumulative counter
  function void free(int vnet, int flits);
    held[vnet] -= flits;
    if (held[vnet] < 0) tb_fail($sformatf("%s freed more buffers than held", name));
    credit_out[vnet] += fab_credit_t'(flits);
  endfunction

  function bit flit_matches(tb_corrupt_e kind, fab_flit_t flit);
    case (kind)
      CORRUPT_IDLE: return flit.sb.ftype == FT_IDLE;
      CORRUPT_CTRL: return flit.sb.ftype == FT_CTRL;
      CORRUPT_DATA: return flit.sb.ftype inside {FT_DHEAD, FT_DTAIL};
      default: return 1;
    endcase
  endfunction

  function void tx_cycle(output bit valid, output fab_flit_t flit);
    flit  = '0;
    valid = 0;
    if (!up) return;
    valid = 1;

    // Replay stored flits first, then new ones, else idle
    if (replaying && replay_index < replay.size()) begin
      flit = replay[replay_index];
      replay_index++;
      sent_replay++;
      if (replay_index >= replay.size()) replaying = 0;
    end else if (tx_q.size() != 0 && replay.size() < replay_depth) begin
      replaying = 0;
      flit = tx_q.pop_front();
      flit.sb.seq = next_seq;
      next_seq++;
      consumed[int'(flit.sb.vnet)]++;
      replay.push_back(flit);
      sent_new++;
    end else begin
      replaying = 0;
      flit.sb.ftype = FT_IDLE;
    end

    // Piggyback ack, nak and credits
    flit.sb.ack = ack_hold ? held_ack : expected - 1;
    flit.sb.nak = nak_owed;
    nak_owed = 0;
    for (int v = 0; v < FAB_VNETS; v++) flit.sb.credit[v] = credit_out[v];
    flit.sb.crc = tb_flit_crc(flit);

    if (corrupt_nak && flit.sb.nak) begin
      flit.payload[7] = ~flit.payload[7];
      corrupt_nak = 0;
      if (corrupted == 0) first_corrupted_at = tb_cycle;
      corrupted++;
      tb_note($sformatf("%s corrupts the %s flit that carries the nak", name, flit.sb.ftype.name()
              ));
    end

    if (corrupt_kind.size() != 0 && flit_matches(corrupt_kind[0], flit)) begin
      if (corrupt_skip[0] == 0) begin
        int bit_index;
        bit_index = rng.below(BEAT_W);
        flit.payload[bit_index] = ~flit.payload[bit_index];
        void'(corrupt_kind.pop_front());
        void'(corrupt_skip.pop_front());
        if (corrupted == 0) first_corrupted_at = tb_cycle;
        corrupted++;
        if (tb_verbose) tb_note($sformatf("%s corrupts a %s flit", name, flit.sb.ftype.name()));
      end else begin
        corrupt_skip[0]--;
      end
    end
  endfunction

  // Drop acknowledged flits from the replay buffer
  function void take_ack(seq_t ack);
    int count;
    count = int'(seq_t'(ack - (next_seq - seq_t'(replay.size())))) + 1;
    if (count > replay.size()) return;
    if (count > 0) begin
      repeat (count) void'(replay.pop_front());
      replay_index  = replay_index > count ? replay_index - count : 0;
      last_ack_move = tb_cycle;
    end
  endfunction

  function void rx_cycle(bit valid, fab_flit_t flit);
    if (!valid) begin
      if (up && strict) tb_fail($sformatf("%s: the partner sent no flit in a cycle", name));
      return;
    end
    if (strict && flit.sb.crc != tb_flit_crc(flit))
      tb_fail($sformatf(
              "%s: bad CRC %h on a %s flit, expected %h",
              name,
              flit.sb.crc,
              flit.sb.ftype.name(),
              tb_flit_crc(
                  flit
              )
              ));
    if (flit.sb.crc != tb_flit_crc(flit)) begin
      crc_errors++;
      if (!in_error) begin
        in_error = 1;
        nak_owed = 1;
        naks_sent++;
      end
      return;
    end
    if (!up) begin
      up = 1;
      for (int v = 0; v < FAB_VNETS; v++) credit_out[v] = fab_credit_t'(rx_capacity[v]);
      tb_note($sformatf("%s link up", name));
    end

    // Acks, naks and credits from any good flit
    for (int v = 0; v < FAB_VNETS; v++) peer_credit[v] = flit.sb.credit[v];
    take_ack(flit.sb.ack);
    if (flit.sb.nak && replay.size() != 0) begin
      replaying = 1;
      replay_index = 0;
      naks_taken++;
    end

    if (flit.sb.ftype == FT_IDLE) return;

    // Drop a replayed duplicate quietly; a gap starts an error episode
    if (seq_t'(expected - flit.sb.seq) != 0 && seq_t'(expected - flit.sb.seq) <= 128) begin
      duplicates++;
      return;
    end
    if (flit.sb.seq != expected) begin
      if (strict)
        tb_fail($sformatf(
                "%s: sequence %0d where %0d was due, with no error injected",
                name,
                flit.sb.seq,
                expected
                ));
      if (!in_error) begin
        in_error = 1;
        nak_owed = 1;
        naks_sent++;
      end
      return;
    end
    in_error = 0;

    // A data packet is a head and its tail on consecutive sequence numbers
    if (tail_due != (flit.sb.ftype == FT_DTAIL))
      tb_fail($sformatf(
              "%s: %s flit where %s",
              name,
              flit.sb.ftype.name(),
              tail_due ? "a data tail was due" : "no data tail was due"
              ));
    tail_due = flit.sb.ftype == FT_DHEAD;
    expected++;
    accepted++;
    last_accepted_at = tb_cycle;
    last_accepted = flit;
    held[int'(flit.sb.vnet)]++;
    if (held[int'(flit.sb.vnet)] > rx_capacity[int'(flit.sb.vnet)])
      tb_fail($sformatf("%s: peer sent on %s beyond its credits", name, flit.sb.vnet.name()));
    rx_out.push_back(flit);
  endfunction

  // Replay from the oldest unacked flit when acks stall
  function void tick();
    if (up && replay.size() != 0 && !replaying && tb_cycle - last_ack_move > longint'(replay_timeout)) begin
      replaying = 1;
      replay_index = 0;
      last_ack_move = tb_cycle;
      timer_replays++;
    end
  endfunction
endclass
