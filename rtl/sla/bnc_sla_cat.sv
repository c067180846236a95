// CompAck table

module bnc_sla_cat
  import bnc_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter int PROBES  = 4,
    parameter int WAITS   = 6
) (
    input logic clk,
    input logic rst_n,

    // Completions accepted from the trackers but not yet inserted
    input logic [WAITS-1:0] wait_valid,
    input line_addr_t [WAITS-1:0] wait_line,
    input logic [WAITS-1:0] wait_owned,

    // Completion queued toward the socket
    input logic insert_valid,
    input sl_tag_t insert_tag,
    input line_addr_t insert_line,
    input logic insert_owned,
    input logic insert_use_once,
    output logic full,

    // First transfer of a completion leaving on the link, as a Cmp or as the
    // first beat of a line
    input logic [1:0] start_valid,
    input sl_tag_t [1:0] start_tag,

    // Line beat at the head of the data slot, and whether its grant is use-once
    input sl_tag_t send_tag,
    output logic send_use_once,

    // Snoop at the head of the snoop queue, held while a completion of its line
    // that has started on the link waits for its CompAck
    input line_addr_t snoop_line,
    output logic snoop_held,

    // Error completion of a read sent to the socket, which holds no line
    input logic mark_valid,
    input sl_tag_t mark_tag,

    // Tags of completions waiting to be inserted
    input sl_tag_t [PROBES-1:0] probe_tag,
    output logic [PROBES-1:0] probe_hit,

    // CompAcks received from the socket
    input logic [SL_MSG_SLOTS-1:0] ack_valid,
    input sl_tag_t [SL_MSG_SLOTS-1:0] ack_tag,
    output logic [SL_MSG_SLOTS-1:0] ack_hit,

    bnc_cat_if.table_port cat
);

  localparam int IndexW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int Tags = 1 << SL_TAG_W;

  logic [ENTRIES-1:0] valid_q;
  sl_tag_t [ENTRIES-1:0] tag_q;
  line_addr_t [ENTRIES-1:0] line_q;
  // Grant of M, which an Inv never downgrades
  logic [ENTRIES-1:0] owned_q;
  // Completion has started on the link
  logic [ENTRIES-1:0] started_q;
  // Completion grants no copy: I, or a shared grant that an Inv has passed
  logic [ENTRIES-1:0] use_once_q;
  logic [ENTRIES-1:0] starting;
  logic [ENTRIES-1:0] downgrade;
  logic insert_downgrade;
  logic [ENTRIES-1:0] clear;
  logic [Tags-1:0] mark_q;
  logic [Tags-1:0] mark_clear;
  logic free_found;
  logic [ENTRIES-1:0] free_onehot;
  logic [IndexW-1:0] free_index;
  logic [ENTRIES-1:0] line_match;
  logic [WAITS-1:0] wait_match;
  logic busy;
  logic result_valid_q;
  logic result_busy_q;

  assign full = !free_found;

  // Pick a free entry
  bnc_ffs #(
      .N(ENTRIES)
  ) u_free (
      .request(~valid_q),
      .found  (free_found),
      .onehot (free_onehot),
      .index  (free_index)
  );

  // Find the tags already in the table. A completion whose tag is there waits,
  // so each tag is held at most once and a CompAck clears exactly one entry.
  always_comb begin
    for (int probe = 0; probe < PROBES; probe++) begin
      probe_hit[probe] = mark_q[probe_tag[probe]];
      for (int entry = 0; entry < ENTRIES; entry++) begin
        probe_hit[probe] = probe_hit[probe] || (valid_q[entry] && tag_q[entry] == probe_tag[probe]);
      end
    end
  end

  // Match CompAcks by tag
  always_comb begin
    clear      = '0;
    mark_clear = '0;
    ack_hit    = '0;
    for (int slot = 0; slot < SL_MSG_SLOTS; slot++) begin
      if (ack_valid[slot] && mark_q[ack_tag[slot]]) begin
        mark_clear[ack_tag[slot]] = 1'b1;
        ack_hit[slot] = 1'b1;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (ack_valid[slot] && valid_q[entry] && tag_q[entry] == ack_tag[slot]) begin
          clear[entry]  = 1'b1;
          ack_hit[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~clear) | ({ENTRIES{insert_valid && free_found}} & free_onehot);
    end
  end

  // Keep one mark per tag for error completions of reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      mark_q <= (mark_q & ~mark_clear) | (Tags'(mark_valid) << mark_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid && free_found) begin
      tag_q[free_index]   <= insert_tag;
      line_q[free_index]  <= insert_line;
      owned_q[free_index] <= insert_owned;
    end
  end

  // Note the completions whose first transfer leaves this cycle
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      starting[entry] = 1'b0;
      for (int port = 0; port < 2; port++) begin
        starting[entry] = starting[entry] || (start_valid[port] && tag_q[entry] == start_tag[port]);
      end
    end
  end

  // Downgrade the line's unstarted grants for an Inv, including one inserted
  // in the query cycle
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      downgrade[entry] = cat.query_valid && cat.query_inv && line_match[entry] && !owned_q[entry]
          && !started_q[entry] && !starting[entry];
    end
    insert_downgrade = cat.query_valid && cat.query_inv && insert_line == cat.query_line
        && !insert_owned;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q  <= '0;
      use_once_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (insert_valid && free_found && free_onehot[entry]) begin
          started_q[entry]  <= 1'b0;
          use_once_q[entry] <= insert_use_once || insert_downgrade;
        end else begin
          started_q[entry]  <= started_q[entry] || starting[entry];
          use_once_q[entry] <= use_once_q[entry] || downgrade[entry];
        end
      end
    end
  end

  // Look up the beat's tag, held at most once in the table
  always_comb begin
    send_use_once = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      send_use_once = send_use_once || (valid_q[entry] && use_once_q[entry] && tag_q[entry] == send_tag);
    end
  end

  // Hold a snoop behind a completion of its line already on the link. One
  // that starts in the snoop's own flit is fine, because the message slots
  // come ahead of the data slot.
  always_comb begin
    snoop_held = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      snoop_held = snoop_held || (valid_q[entry] && started_q[entry] && line_q[entry] == snoop_line);
    end
  end

  // Answer a query in the next cycle. An insert in the query cycle counts,
  // and so does a completion still queued ahead of the table. For an Inv only
  // completions that have started, or that grant M, count.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      line_match[entry] = valid_q[entry] && (line_q[entry] == cat.query_line);
    end
    for (int index = 0; index < WAITS; index++) begin
      wait_match[index] = wait_valid[index] && (wait_line[index] == cat.query_line);
    end
    if (cat.query_inv) begin
      busy = |(line_match & (owned_q | started_q | starting)) || |(wait_match & wait_owned)
          || (insert_valid && insert_line == cat.query_line && insert_owned);
    end else begin
      busy = (|line_match) || (|wait_match) || (insert_valid && insert_line == cat.query_line);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_busy_q  <= 1'b0;
    end else begin
      result_valid_q <= cat.query_valid;
      result_busy_q  <= cat.query_valid && busy;
    end
  end

  assign cat.result_valid = result_valid_q;
  assign cat.result_busy  = result_busy_q;

endmodule
