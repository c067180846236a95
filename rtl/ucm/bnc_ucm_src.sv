// Uncached source queue

module bnc_ucm_src
  import bnc_pkg::*;
  import bnc_ucm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input node_t node_id,
    input logic [UC_TIMEOUT_W-1:0] timeout,

    bnc_sreq_if.dst req,
    bnc_scmp_if.src cmp,
    bnc_pkt_if.src  fab_req,
    bnc_pkt_if.dst  fab_rsp,

    // Read reservations, and buffers given back to the pool
    output logic      reserve_valid,
    input  logic      reserve_busy,
    input  logic      reserve_answer,
    input  logic      reserve_grant,
    output logic      cancel_valid,
    output logic      free_valid,
    output lb_class_e free_class,
    output lb_id_t    free_id,

    // Entries freed in the previous cycle, each returning a socket REQ credit
    output logic [1:0] freed,

    // Timeout reports
    output logic err_valid,
    output pa_t err_addr,
    output logic [APB_DATA_W-1:0] err_detail
);

  localparam int unsigned Entries = UCM_SOURCE_ENTRIES;
  localparam int unsigned IndexW = UCM_SOURCE_IDX_W;
  localparam int unsigned ReadCountW = $clog2(UCM_SOURCE_READS + 1);
  localparam int unsigned CmpDepth = 4;
  localparam int unsigned PostDepth = 2;

  // Every operation keeps its socket REQ credit until its entry is freed, so
  // an entry is free for every operation the link agent can hand on
  if (UCM_SOURCE_ENTRIES < SL_RX_REQ_CREDITS) begin : g_entry_check
    $error("bnc_ucm_src: fewer entries than socket REQ credits");
  end

  // Entries in socket order per destination
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] sent_q;
  ucm_source_entry_t [Entries-1:0] entry_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][UC_TIMEOUT_W-1:0] timer_q;
  logic [Entries-1:0] timer_on_q;
  logic [ReadCountW-1:0] reads_q;

  // Destinations that owe the answer of a timed-out operation
  logic [MAX_NODES-1:0] silent_q;
  logic [MAX_NODES-1:0] orphan_read_q;

  // Completion queues: posted Cmps, and read completions
  logic cmp_push;
  ucm_cmp_t cmp_push_data;
  logic cmp_in_ready;
  logic cmp_head_valid;
  logic cmp_head_pop;
  ucm_cmp_t cmp_head;
  logic post_push;
  ucm_cmp_t post_push_data;
  logic post_in_ready;
  logic post_head_valid;
  logic post_head_pop;
  ucm_cmp_t post_head;
  // Pushes wait for ready, so the fill levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CmpDepth+1)-1:0] cmp_count;
  logic [$clog2(PostDepth+1)-1:0] post_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------
  // Intake
  // -----------------------------------------------------------------

  // The index is used instead, and the found flag is read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_found;
  logic [Entries-1:0] free_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] free_index;
  ucm_kind_e req_kind;
  logic intake;
  logic [Entries-1:0] data_wait_q;
  logic [Entries-1:0] data_match;
  logic data_take;

  bnc_ffs #(
      .N(Entries)
  ) u_free (
      .request(~valid_q),
      .found  (free_found),
      .onehot (free_onehot),
      .index  (free_index)
  );

  // A UcWr arrives as an operation without data, in socket order, and its
  // buffer follows once the write data is in. A new operation always finds a
  // free entry, because each holds a socket REQ credit, and a buffer needs
  // none, so the ready looks at neither.
  assign req_kind = ucm_kind_of_socket(req.opcode);
  assign req.ready = post_in_ready;
  assign intake = req.valid && req.ready && !req.has_data;
  assign data_take = req.valid && req.ready && req.has_data;

  // Match a buffer to its write by tag
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      data_match[e] = data_wait_q[e] && entry_q[e].tag == req.tag;
    end
  end

  // Complete an IntMsg as soon as it is queued, and a UcWr when its buffer arrives
  assign post_push = (intake && req_kind == UCM_MESSAGE) || data_take;
  assign post_push_data = '{
          tag: req.tag,
          addr: req.addr,
          error: 1'b0,
          has_data: 1'b0,
          buffer: '0
      };

  // -----------------------------------------------------------------
  // Answers from the targets
  // -----------------------------------------------------------------

  // An answer is matched by its source node and entry alone
  /* verilator lint_off UNUSEDSIGNAL */
  fab_hdr_t rsp_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] rsp_index;
  logic rsp_match;
  logic rsp_read;
  logic rsp_data;
  logic rsp_refused;
  logic rsp_late;
  logic rsp_cmp;
  logic rsp_free;
  logic rsp_take;

  assign rsp_hdr = fab_rsp.pkt.hdr;
  assign rsp_index = rsp_hdr.req_txn[IndexW-1:0];
  assign rsp_match = valid_q[rsp_index] && sent_q[rsp_index]
      && entry_q[rsp_index].dest == rsp_hdr.src && rsp_hdr.req_txn < txn_t'(Entries);
  assign rsp_read = entry_q[rsp_index].kind == UCM_READ;
  assign rsp_data = rsp_hdr.opcode == F_UC_DATA;
  assign rsp_refused = rsp_hdr.opcode == F_UC_ERR;
  assign rsp_late = !rsp_match && silent_q[rsp_hdr.src];

  // A read completes to the socket. The late data of a timed-out read goes
  // back to the pool against the reservation the read kept.
  assign rsp_cmp = rsp_match && rsp_read;
  assign rsp_free = rsp_late && rsp_data && orphan_read_q[rsp_hdr.src];

  // Hold every answer while the completion queue is full, so that the ready
  // does not wait for the entry match
  assign fab_rsp.ready = rst_n && cmp_in_ready;
  assign rsp_take = fab_rsp.valid && fab_rsp.ready;

  // -----------------------------------------------------------------
  // Timeouts
  // -----------------------------------------------------------------

  logic [Entries-1:0] expired;
  logic tmo_found;
  // The index is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] tmo_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] tmo_index;
  // A timeout needs neither the info nor the buffer of its operation
  /* verilator lint_off UNUSEDSIGNAL */
  ucm_source_entry_t tmo_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tmo_read;
  logic tmo_go;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      expired[e] = valid_q[e] && sent_q[e] && timer_on_q[e] && timer_q[e] == '0;
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_expired (
      .request(expired),
      .found  (tmo_found),
      .onehot (tmo_onehot),
      .index  (tmo_index)
  );

  assign tmo_entry = entry_q[tmo_index];
  assign tmo_read = tmo_entry.kind == UCM_READ;

  // An answer present for the same entry wins over its timeout
  assign tmo_go = tmo_found && (!tmo_read || (cmp_in_ready && !(fab_rsp.valid && rsp_cmp)))
      && !(fab_rsp.valid && rsp_match && rsp_index == tmo_index);

  // -----------------------------------------------------------------
  // Issue
  // -----------------------------------------------------------------

  // An entry may go when no older entry of its destination is left, and a
  // read also needs a reservation slot unless its destination is silent
  logic [Entries-1:0] eligible;
  // The index is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] pick_index;
  logic pick;
  logic act_valid_q;
  logic [IndexW-1:0] act_index_q;
  logic act_reserved_q;
  ucm_source_entry_t act_entry;
  logic act_read;
  logic act_silent;
  logic act_fail;
  logic fail_go;
  logic send_fire;
  logic reserve_fire;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic blocked;
      blocked = 1'b0;
      for (int j = 0; j < Entries; j++) begin
        blocked |= older_q[e][j] && valid_q[j] && entry_q[j].dest == entry_q[e].dest;
      end
      eligible[e] = valid_q[e] && !sent_q[e] && !data_wait_q[e] && !blocked
          && !(entry_q[e].kind == UCM_READ && reads_q == ReadCountW'(UCM_SOURCE_READS)
               && !silent_q[entry_q[e].dest]);
    end
  end

  bnc_rr_arb #(
      .N(Entries)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .accept     (pick),
      .grant      (pick_grant),
      .grant_index(pick_index)
  );

  assign pick = !act_valid_q && |eligible;

  assign act_entry = entry_q[act_index_q];
  assign act_read = act_entry.kind == UCM_READ;
  assign act_silent = silent_q[act_entry.dest];

  // Finish an operation to a silent destination as if it had timed out,
  // after any answer or timeout of this cycle
  assign act_fail = act_valid_q && act_silent && !fab_rsp.valid && !tmo_found;
  // Keep the operation in hand until its reservation request is answered
  assign fail_go = act_fail && (!act_read || cmp_in_ready) && !reserve_busy;

  assign reserve_valid = act_valid_q && !act_silent && act_read && !act_reserved_q && !reserve_busy;
  assign reserve_fire = reserve_grant;

  assign fab_req.valid = act_valid_q && !act_silent && (!act_read || act_reserved_q);
  assign send_fire = fab_req.valid && fab_req.ready;

  assign fab_req.pkt = '{
          hdr: '{
              opcode: ucm_fabric_op(act_entry.kind),
              dst: act_entry.dest,
              src: node_id,
              req_node: node_id,
              req_txn: txn_t'(act_index_q),
              home_txn: '0,
              to_home: 1'b0,
              addr: act_entry.addr,
              ack_cnt: '0,
              stale: 1'b0,
              info: act_entry.info
          },
          has_data: act_entry.kind == UCM_WRITE,
          buffer: act_entry.buffer,
          release_buffer: act_entry.kind == UCM_WRITE,
          buffer_class: LB_CLS_UC
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_valid_q    <= 1'b0;
      act_index_q    <= '0;
      act_reserved_q <= 1'b0;
    end else begin
      if (pick) begin
        act_valid_q <= 1'b1;
        act_index_q <= pick_index;
      end else if (send_fire || fail_go) begin
        act_valid_q <= 1'b0;
      end else if (reserve_answer && !reserve_grant) begin
        // Give the other destinations a turn while the pool is short
        act_valid_q <= 1'b0;
      end
      if (send_fire || fail_go) begin
        act_reserved_q <= 1'b0;
      end else if (reserve_fire) begin
        act_reserved_q <= 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------
  // Entry state
  // -----------------------------------------------------------------

  logic [ReadCountW-1:0] reads_next;
  logic [1:0] ended;

  always_comb begin
    reads_next = reads_q + ReadCountW'(reserve_fire);
    if (rsp_take && rsp_cmp) reads_next = reads_next - 1'b1;
    if (tmo_go && tmo_read) reads_next = reads_next - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      sent_q <= '0;
      data_wait_q <= '0;
      older_q <= '0;
      timer_on_q <= '0;
      reads_q <= '0;
      silent_q <= '0;
      orphan_read_q <= '0;
    end else begin
      reads_q <= reads_next;

      // Count down the sent operations
      for (int e = 0; e < Entries; e++) begin
        if (sent_q[e] && timer_q[e] != '0) begin
          timer_q[e] <= timer_q[e] - 1'b1;
        end
      end

      // Free the entries that end
      if (rsp_take && rsp_match) begin
        valid_q[rsp_index] <= 1'b0;
        sent_q[rsp_index]  <= 1'b0;
      end
      if (tmo_go) begin
        valid_q[tmo_index] <= 1'b0;
        sent_q[tmo_index] <= 1'b0;
        silent_q[tmo_entry.dest] <= 1'b1;
        orphan_read_q[tmo_entry.dest] <= tmo_read;
      end
      if (fail_go) begin
        valid_q[act_index_q] <= 1'b0;
      end
      if (rsp_take && rsp_late) begin
        silent_q[rsp_hdr.src] <= 1'b0;
        orphan_read_q[rsp_hdr.src] <= 1'b0;
      end

      // Start the timer with the packet
      if (send_fire) begin
        sent_q[act_index_q] <= 1'b1;
        timer_q[act_index_q] <= timeout;
        timer_on_q[act_index_q] <= timeout != '0;
      end

      // Take a new operation, younger than every entry held
      if (data_take) begin
        data_wait_q <= data_wait_q & ~data_match;
      end
      if (intake) begin
        valid_q[free_index] <= 1'b1;
        sent_q[free_index] <= 1'b0;
        data_wait_q[free_index] <= req_kind == UCM_WRITE;
        older_q[free_index] <= valid_q;
        for (int e = 0; e < Entries; e++) begin
          older_q[e][free_index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake) begin
      entry_q[free_index] <= '{
          kind: req_kind,
          dest: req.home,
          tag: req.tag,
          addr: req.addr,
          info: req.info,
          buffer: '0
      };
    end
    for (int e = 0; e < Entries; e++) begin
      if (data_take && data_match[e]) begin
        entry_q[e].buffer <= req.buffer;
      end
    end
  end

  // -----------------------------------------------------------------
  // Completions, pool returns and reports
  // -----------------------------------------------------------------

  // Answers first, then timeouts, then operations to silent destinations
  always_comb begin
    cmp_push = 1'b0;
    cmp_push_data = '{
        tag: act_entry.tag,
        addr: act_entry.addr,
        error: 1'b1,
        has_data: 1'b0,
        buffer: '0
    };
    if (rsp_take && rsp_cmp) begin
      cmp_push = 1'b1;
      cmp_push_data = '{
          tag: entry_q[rsp_index].tag,
          addr: entry_q[rsp_index].addr,
          error: rsp_refused,
          has_data: rsp_data,
          buffer: fab_rsp.pkt.buffer
      };
    end else if (tmo_go && tmo_read) begin
      cmp_push = 1'b1;
      cmp_push_data = '{
          tag: tmo_entry.tag,
          addr: tmo_entry.addr,
          error: 1'b1,
          has_data: 1'b0,
          buffer: '0
      };
    end else if (fail_go && act_read) begin
      cmp_push = 1'b1;
    end
  end

  bnc_fifo #(
      .WIDTH($bits(ucm_cmp_t)),
      .DEPTH(CmpDepth)
  ) u_cmp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmp_push),
      .in_ready (cmp_in_ready),
      .in_data  (cmp_push_data),
      .out_valid(cmp_head_valid),
      .out_ready(cmp_head_pop),
      .out_data (cmp_head),
      .count    (cmp_count)
  );

  bnc_fifo #(
      .WIDTH($bits(ucm_cmp_t)),
      .DEPTH(PostDepth)
  ) u_post_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (post_push),
      .in_ready (post_in_ready),
      .in_data  (post_push_data),
      .out_valid(post_head_valid),
      .out_ready(post_head_pop),
      .out_data (post_head),
      .count    (post_count)
  );

  // Hold each completion in a register until the link agent takes it
  logic out_valid_q;
  ucm_cmp_t out_q;
  logic out_load;
  logic data_ok;
  logic cmp_go;

  // Load a read completion only while the link agent's data queue has room
  // for it, so that a posted Cmp never waits behind it
  assign data_ok = cmp.data_room;
  assign cmp_go = cmp_head_valid && (data_ok || !(cmp_head.has_data || cmp_head.error));

  assign out_load = !out_valid_q || cmp.ready;
  assign cmp_head_pop = out_load && cmp_go;
  assign post_head_pop = out_load && !cmp_go && post_head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= cmp_go || post_head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q <= cmp_go ? cmp_head : post_head;
    end
  end

  assign cmp.valid = out_valid_q;
  assign cmp.tag = out_q.tag;
  assign cmp.addr = out_q.addr;
  assign cmp.state = MESI_I;
  assign cmp.error = out_q.error;
  assign cmp.has_data = out_q.has_data;
  assign cmp.buffer = out_q.buffer;
  assign cmp.buffer_class = LB_CLS_UC_RD;
  assign cmp.keep_buffer = 1'b0;

  // Give back the reservation of a refused read, or the buffers of late data
  // and of a write that is dropped
  assign cancel_valid = rsp_take && rsp_refused
      && (rsp_cmp || (rsp_late && orphan_read_q[rsp_hdr.src]));
  assign free_valid = (rsp_take && rsp_free) || (fail_go && act_entry.kind == UCM_WRITE);
  assign free_class = (rsp_take && rsp_free) ? LB_CLS_UC_RD : LB_CLS_UC;
  assign free_id = (rsp_take && rsp_free) ? fab_rsp.pkt.buffer : act_entry.buffer;

  // Count the entries that end: an answer and a timeout of another entry can
  // share a cycle, and an operation to a silent destination fails alone
  assign ended = 2'(rsp_take && rsp_match) + 2'(tmo_go) + 2'(fail_go);

  // Return the credits a cycle later from a register, because the count
  // depends on the answer's entry match
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed <= '0;
    end else begin
      freed <= ended;
    end
  end

  // Report a timeout with the address of its operation
  assign err_valid  = tmo_go || fail_go;
  assign err_addr   = tmo_go ? tmo_entry.addr : act_entry.addr;
  assign err_detail = APB_DATA_W'(1 << 8) | APB_DATA_W'(tmo_go ? tmo_entry.dest : act_entry.dest);

endmodule
