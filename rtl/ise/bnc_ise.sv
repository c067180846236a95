// Incoming snoop engine

module bnc_ise
  import bnc_pkg::*;
  import bnc_ise_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          bnc_cfg_if.unit           cfg,
          bnc_pkt_if.dst            fab_fwd,
          bnc_pkt_if.src            fab_rsp_out,
          bnc_dir_if.client         rld,
          bnc_rrt_probe_if.engine   probe,
          bnc_sl_txn_if.target      recall,
          bnc_sl_txn_if.initiator   sock,
          bnc_cat_if.client         cat,
          bnc_lb_ctl_if.client      lb,
          bnc_read_done_if.listener sent,
          bnc_err_if.source         err
);

  localparam int unsigned Entries = ISE_ENTRIES;
  localparam int unsigned RetryW = 3;
  // A forward served from a lent buffer sends at most two packets from it
  localparam int unsigned UnreadW = 2;

  typedef probe.probe_result_e probe_result_e;
  localparam probe_result_e ProbeMiss = probe_result_e'(0);
  localparam probe_result_e ProbeParked = probe_result_e'(1);
  localparam probe_result_e ProbeWriteback = probe_result_e'(2);
  localparam probe_result_e ProbeInvMarked = probe_result_e'(3);
  localparam probe_result_e ProbeRetry = probe_result_e'(4);

  typedef ise_idx_t idx_t;

  // ---------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------

  logic       [Entries-1:0] valid_q;
  job_state_e               state_q          [Entries];
  job_e                     job_q            [Entries];
  fab_hdr_t                 hdr_q            [Entries];
  sl_tag_t                  recall_tag_q     [Entries];
  logic       [Entries-1:0] reserved_q;
  logic       [Entries-1:0] buf_own_q;
  lb_id_t                   buffer_q         [Entries];
  logic       [Entries-1:0] rld_hit_q;
  logic       [Entries-1:0] inv_marked_q;
  logic       [Entries-1:0] kept_q;
  logic       [Entries-1:0] has_data_q;
  logic       [Entries-1:0] shared_left_q;
  logic       [Entries-1:0] poison_q;
  logic       [ RetryW-1:0] retry_q          [Entries];
  logic       [UnreadW-1:0] unread_q         [Entries];

  // Free entries, with a pool reservation for snoop data
  logic       [Entries-1:0] free_ready;
  // Picks below use the index or the one-hot form only, and the readies
  // use registered flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     free_found;
  logic       [Entries-1:0] free_onehot;
  idx_t                     free_idx;
  logic       [Entries-1:0] free_any;
  logic                     free_any_found;
  logic       [Entries-1:0] free_any_onehot;
  logic       [Entries-1:0] free_bare;
  logic                     free_bare_found;
  logic       [Entries-1:0] free_bare_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t                     free_any_idx;
  idx_t                     free_bare_idx;
  idx_t                     spare_idx;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      free_ready[e] = !valid_q[e] && reserved_q[e];
      free_any[e]   = !valid_q[e];
      free_bare[e]  = !valid_q[e] && !reserved_q[e];
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_free_pick (
      .request(free_ready),
      .found  (free_found),
      .onehot (free_onehot),
      .index  (free_idx)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_free_any_pick (
      .request(free_any),
      .found  (free_any_found),
      .onehot (free_any_onehot),
      .index  (free_any_idx)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_free_bare_pick (
      .request(free_bare),
      .found  (free_bare_found),
      .onehot (free_bare_onehot),
      .index  (free_bare_idx)
  );

  // Put an Inv or a recall, which needs no pool buffer, into an entry without
  // a reservation where one is free, so the reservations stay for forwards
  assign spare_idx = free_bare_found ? free_bare_idx : free_any_idx;

  // ---------------------------------------------------------------------
  // Intake: released forwards first, then the FWD network, then recalls
  // ---------------------------------------------------------------------

  logic     take_release;
  logic     take_fwd;
  logic     take_recall;
  fab_hdr_t take_hdr;
  logic     fwd_is_inv;

  assign fwd_is_inv = fab_fwd.pkt.hdr.opcode == F_INV;

  // The readies read registered free flags. A flag is set only if a free
  // entry of its kind is left after this cycle's take, so it never promises
  // an entry the pick cannot find. An entry freed in this cycle shows a
  // cycle later.
  logic                 ready_found_q;
  logic                 ready_any_found_q;
  logic [Entries-1:0]   taken;

  assign probe.release_ready = rst_n && ready_found_q;
  assign take_release = probe.release_valid && probe.release_ready;
  assign fab_fwd.ready = rst_n && !probe.release_valid &&
      (fwd_is_inv ? ready_any_found_q : ready_found_q);
  assign take_fwd = fab_fwd.valid && fab_fwd.ready;
  assign recall.req_ready = rst_n && !probe.release_valid && !fab_fwd.valid && ready_any_found_q;
  assign take_recall = recall.req_valid && recall.req_ready;
  assign take_hdr = take_release ? probe.release_hdr : fab_fwd.pkt.hdr;

  idx_t take_idx;
  assign take_idx = (take_fwd && fwd_is_inv) ? spare_idx : free_idx;

  // Keep the free flags for the next cycle
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      taken[e] = ((take_release || take_fwd) && (take_idx == idx_t'(e))) ||
          (take_recall && (spare_idx == idx_t'(e)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_found_q     <= 1'b0;
      ready_any_found_q <= 1'b0;
    end else begin
      ready_found_q     <= |(free_ready & ~taken);
      ready_any_found_q <= |(free_any & ~taken);
    end
  end

  // ---------------------------------------------------------------------
  // Line order of directory marks
  // ---------------------------------------------------------------------

  // A job marks its line only after every job of that line opened before it
  // has finished its directory work, because the mark is one bit per way and
  // the older job's unmark would clear the newer job's mark
  logic [Entries-1:0] dir_open_q;
  logic [Entries-1:0] line_open;
  logic [Entries-1:0] mark_after_q [Entries];
  logic [Entries-1:0] mark_blocked;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      line_open[e] = dir_open_q[e] && (line_of(hdr_q[e].addr) == line_of(take_hdr.addr));
    end
  end

  // Close a job's directory work at its first response or its free
  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (!rst_n) begin
        dir_open_q[e]   <= 1'b0;
        mark_after_q[e] <= '0;
      end else if ((take_release || take_fwd) && (take_idx == idx_t'(e))) begin
        dir_open_q[e]   <= 1'b1;
        mark_after_q[e] <= line_open & ~(Entries'(1) << e);
      end else begin
        if (!valid_q[e] || (state_q[e] == JS_SEND_FIRST)) begin
          dir_open_q[e] <= 1'b0;
        end
        mark_after_q[e] <= mark_after_q[e] & dir_open_q;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      mark_blocked[e] = |(mark_after_q[e] & dir_open_q);
    end
  end

  // ---------------------------------------------------------------------
  // Port arbiters
  // ---------------------------------------------------------------------

  bnc_ise_entry_if entry_bus ();

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_bus.valid[e]      = valid_q[e];
      entry_bus.state[e]      = state_q[e];
      entry_bus.job[e]        = job_q[e];
      entry_bus.hdr[e]        = hdr_q[e];
      entry_bus.buffer[e]     = buffer_q[e];
      entry_bus.recall_tag[e] = recall_tag_q[e];
      entry_bus.reserved[e]   = reserved_q[e];
      entry_bus.has_data[e]   = has_data_q[e];
      entry_bus.poison[e]     = poison_q[e];
      entry_bus.no_copy[e]    = !shared_left_q[e];
      entry_bus.mark_blocked[e] = mark_blocked[e];
    end
  end

  bnc_ise_arb u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .entry_bus(entry_bus),
      .rld      (rld),
      .recall   (recall),
      .sock     (sock),
      .cat      (cat),
      .lb       (lb)
  );

  // ---------------------------------------------------------------------
  // Tracker probe, one outstanding
  // ---------------------------------------------------------------------

  logic [Entries-1:0] want_probe;
  logic               probe_found;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] probe_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t               probe_idx;
  logic               probe_busy_q;
  idx_t               probe_owner_q;
  logic               probe_fire;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_probe[e] = valid_q[e] && (state_q[e] == JS_PROBE);
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_probe_pick (
      .request(want_probe),
      .found  (probe_found),
      .onehot (probe_onehot),
      .index  (probe_idx)
  );

  // Keep offering one probe until it is taken
  logic probe_hold_q;
  idx_t probe_hold_idx_q;
  idx_t probe_sel;

  assign probe_sel = probe_hold_q ? probe_hold_idx_q : probe_idx;
  assign probe.probe_valid = (probe_hold_q || probe_found) && !probe_busy_q;
  assign probe.probe_hdr = hdr_q[probe_sel];
  assign probe_fire = probe.probe_valid && probe.probe_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_hold_q <= 1'b0;
    end else begin
      probe_hold_q <= probe.probe_valid && !probe.probe_ready;
    end
  end

  always_ff @(posedge clk) begin
    probe_hold_idx_q <= probe_sel;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_busy_q <= 1'b0;
    end else if (probe_fire) begin
      probe_busy_q <= 1'b1;
    end else if (probe.result_valid) begin
      probe_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_fire) begin
      probe_owner_q <= probe_sel;
    end
  end

  // ---------------------------------------------------------------------
  // Fabric responses
  // ---------------------------------------------------------------------

  logic     [Entries-1:0] want_send;
  logic                   send_found;
  logic     [Entries-1:0] send_onehot;
  idx_t                   send_idx;
  logic                   send_fire;
  logic                   out_valid_q;
  pkt_t                   out_pkt_q;
  pkt_t                   send_pkt;
  // Only the routing fields of the forward are copied into responses
  /* verilator lint_off UNUSEDSIGNAL */
  fab_hdr_t               send_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_send[e] = valid_q[e] && (state_q[e] inside {JS_SEND_FIRST, JS_SEND_HOME});
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_send_pick (
      .request(want_send),
      .found  (send_found),
      .onehot (send_onehot),
      .index  (send_idx)
  );

  assign send_fire = send_found && (!out_valid_q || fab_rsp_out.ready);
  assign send_hdr  = hdr_q[send_idx];

  // Build data for the requester, the line for the home, or the InvAck
  always_comb begin
    send_pkt = '0;
    send_pkt.hdr.src = cfg.node_id;
    send_pkt.hdr.addr = send_hdr.addr;
    send_pkt.hdr.req_node = send_hdr.req_node;
    send_pkt.hdr.req_txn = send_hdr.req_txn;
    send_pkt.hdr.home_txn = send_hdr.home_txn;
    send_pkt.buffer = buffer_q[send_idx];
    send_pkt.buffer_class = buf_own_q[send_idx] ? LB_CLS_ISE : LB_CLS_RRT;
    if (job_q[send_idx] == JOB_INV) begin
      send_pkt.hdr.opcode = F_INV_ACK;
      send_pkt.hdr.to_home = send_hdr.to_home;
      send_pkt.hdr.dst = send_hdr.to_home ? send_hdr.src : send_hdr.req_node;
    end else if (!has_data_q[send_idx]) begin
      send_pkt.hdr.opcode = F_ERR_RSP;
      send_pkt.hdr.to_home = send_hdr.to_home;
      send_pkt.hdr.dst = send_hdr.to_home ? send_hdr.src : send_hdr.req_node;
    end else if (send_hdr.to_home || (state_q[send_idx] == JS_SEND_HOME)) begin
      send_pkt.hdr.opcode = F_HOME_DATA;
      send_pkt.hdr.to_home = 1'b1;
      send_pkt.hdr.dst = send_hdr.src;
      send_pkt.has_data = 1'b1;
    end else begin
      send_pkt.hdr.opcode = (job_q[send_idx] == JOB_FWD_SHARED) ? F_DATA_S : F_DATA_M;
      send_pkt.hdr.dst = send_hdr.req_node;
      send_pkt.has_data = 1'b1;
    end

    // The packet layer frees an own snoop buffer after its last data packet
    send_pkt.release_buffer = send_pkt.has_data && buf_own_q[send_idx] &&
        !((state_q[send_idx] == JS_SEND_FIRST) && (job_q[send_idx] == JOB_FWD_SHARED) &&
          !send_hdr.to_home);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (send_fire) begin
      out_valid_q <= 1'b1;
    end else if (fab_rsp_out.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_fire) begin
      out_pkt_q <= send_pkt;
    end
  end

  assign fab_rsp_out.valid = out_valid_q;
  assign fab_rsp_out.pkt   = out_pkt_q;

  // Served forwards end the wait of a writeback entry
  logic [Entries-1:0] want_served;
  logic               served_found;
  logic [Entries-1:0] served_onehot;
  idx_t               served_idx;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_served[e] = valid_q[e] && (state_q[e] == JS_SERVED);
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_served_pick (
      .request(want_served),
      .found  (served_found),
      .onehot (served_onehot),
      .index  (served_idx)
  );

  assign probe.served_valid = served_found;
  assign probe.served_line  = line_of(hdr_q[served_idx].addr);

  // Report a recall's snoop once it has gone to the link agent, which ends
  // the tracker's hold on the grants of its line
  logic    recall_sent_q;
  sl_tag_t recall_sent_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_sent_q <= 1'b0;
    end else begin
      recall_sent_q <= 1'b0;
      for (int e = 0; e < Entries; e++) begin
        if (entry_bus.snoop_fire[e] && (job_q[e] == JOB_RECALL)) begin
          recall_sent_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (entry_bus.snoop_fire[e]) begin
        recall_sent_tag_q <= recall_tag_q[e];
      end
    end
  end

  assign probe.recall_sent_valid = recall_sent_q;
  assign probe.recall_sent_tag   = recall_sent_tag_q;

  // Log a forward answered with ErrRsp, whose line is lost
  logic lost_valid_q;
  pa_t  lost_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_valid_q <= 1'b0;
    end else begin
      lost_valid_q <= send_fire && send_pkt.hdr.opcode == F_ERR_RSP;
    end
  end

  always_ff @(posedge clk) begin
    if (send_fire) begin
      lost_addr_q <= pa_of(line_of(send_hdr.addr));
    end
  end

  assign err.err_valid = lost_valid_q;
  assign err.err_class = ERR_POISON;
  assign err.err_addr = lost_addr_q;
  assign err.err_detail = APB_DATA_W'(2);
  assign err.event_pulse = '0;

  // ---------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------

  // Write the directory and clear the mark before any response leaves. Every
  // later grant of the line to the socket waits for one of the responses, so
  // a request entry that took the way under the mark writes after this. A
  // line whose mark missed has no way of the job's own to write.
  job_state_e finish_state[Entries];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      if (!rld_hit_q[e]) begin
        finish_state[e] = JS_SEND_FIRST;
      end else if ((job_q[e] == JOB_INV) && inv_marked_q[e]) begin
        finish_state[e] = JS_UNMARK;
      end else begin
        finish_state[e] = JS_UPDATE;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (!rst_n) begin
        valid_q[e]       <= 1'b0;
        state_q[e]       <= JS_FREE;
        reserved_q[e]    <= 1'b0;
        buf_own_q[e]     <= 1'b0;
        rld_hit_q[e]     <= 1'b0;
        inv_marked_q[e]  <= 1'b0;
        kept_q[e]        <= 1'b0;
        has_data_q[e]    <= 1'b0;
        shared_left_q[e] <= 1'b0;
        poison_q[e]      <= 1'b0;
        retry_q[e]       <= '0;
        unread_q[e]      <= '0;
      end else begin
        if (entry_bus.reserve_grant[e]) begin
          reserved_q[e] <= 1'b1;
        end

        // Open a job
        if ((take_release || take_fwd) && (take_idx == idx_t'(e))) begin
          valid_q[e]       <= 1'b1;
          state_q[e]       <= JS_MARK;
          hdr_q[e]         <= take_hdr;
          buf_own_q[e]     <= 1'b0;
          rld_hit_q[e]     <= 1'b0;
          inv_marked_q[e]  <= 1'b0;
          kept_q[e]        <= 1'b0;
          has_data_q[e]    <= 1'b0;
          shared_left_q[e] <= 1'b0;
          poison_q[e]      <= 1'b0;
          unread_q[e]      <= '0;
          case (take_hdr.opcode)
            F_FWD_RD_SHARED: job_q[e] <= JOB_FWD_SHARED;
            F_FWD_RD_OWN:    job_q[e] <= JOB_FWD_OWN;
            default:         job_q[e] <= JOB_INV;
          endcase
        end else if (take_recall && (spare_idx == idx_t'(e))) begin
          valid_q[e]      <= 1'b1;
          state_q[e]      <= JS_CAT;
          job_q[e]        <= JOB_RECALL;
          hdr_q[e]        <= '0;
          hdr_q[e].addr   <= recall.req_addr;
          recall_tag_q[e] <= recall.req_tag;
          buffer_q[e]     <= recall.req_buffer;
          buf_own_q[e]    <= 1'b0;
          has_data_q[e]   <= 1'b0;
          poison_q[e]     <= 1'b0;
        end else if (valid_q[e]) begin
          // Directory operations
          if (entry_bus.rld_fire[e]) begin
            case (state_q[e])
              JS_MARK:   state_q[e] <= JS_MARK_WAIT;
              JS_UPDATE: state_q[e] <= JS_UNMARK;
              JS_UNMARK: state_q[e] <= JS_DIR_WAIT;
              default: ;
            endcase
          end
          if (entry_bus.rld_answer && (entry_bus.rld_answer_index == idx_t'(e))) begin
            if (state_q[e] == JS_MARK_WAIT) begin
              rld_hit_q[e] <= rld.rsp_hit || rld.rsp_unknown;
              state_q[e]   <= JS_PROBE;
            end
            if (state_q[e] == JS_DIR_WAIT) begin
              state_q[e] <= JS_SEND_FIRST;
            end
          end

          // Probe answer
          if (probe.result_valid && (probe_owner_q == idx_t'(e)) && (state_q[e] == JS_PROBE_WAIT)) begin
            if ((job_q[e] == JOB_INV) && (probe.result == ProbeRetry)) begin
              state_q[e] <= JS_RETRY;
              retry_q[e] <= '1;
            end else if (job_q[e] == JOB_INV) begin
              inv_marked_q[e] <= (probe.result == ProbeInvMarked);
              if (rld_hit_q[e]) begin
                state_q[e] <= JS_CAT;
              end else begin
                state_q[e] <= JS_SEND_FIRST;
              end
            end else if (probe.result == ProbeWriteback) begin
              buffer_q[e]   <= probe.result_buffer;
              has_data_q[e] <= 1'b1;
              state_q[e]    <= finish_state[e];
            end else if (probe.result == ProbeParked) begin
              // Free the entry without an unmark, so that the parked forward
              // holds no entry while it waits. The job that the release opens
              // finds the line still marked and clears the mark once it has
              // served the forward.
              valid_q[e] <= 1'b0;
              state_q[e] <= JS_FREE;
            end else if ((probe.result == ProbeMiss) && kept_q[e]) begin
              state_q[e] <= finish_state[e];
            end else if (probe.result == ProbeMiss) begin
              state_q[e] <= JS_CAT;
            end else begin
              state_q[e] <= JS_RETRY;
              retry_q[e] <= '1;
            end
          end
          if (probe_fire && (probe_sel == idx_t'(e))) begin
            state_q[e] <= JS_PROBE_WAIT;
          end
          if (state_q[e] == JS_RETRY) begin
            retry_q[e] <= retry_q[e] - 1'b1;
            if (retry_q[e] == '0) begin
              state_q[e] <= JS_PROBE;
            end
          end

          // CompAck table
          if (entry_bus.cat_query[e]) begin
            state_q[e] <= JS_CAT_WAIT;
          end
          if (cat.result_valid && (entry_bus.cat_owner == idx_t'(e)) && (state_q[e] == JS_CAT_WAIT)) begin
            if (cat.result_busy) begin
              state_q[e] <= JS_CAT;
            end else begin
              state_q[e] <= ((job_q[e] == JOB_FWD_SHARED) || (job_q[e] == JOB_FWD_OWN)) ?
                  JS_ALLOC : JS_SNOOP;
            end
          end

          // Snoop data buffer
          if (entry_bus.alloc_grant[e]) begin
            buffer_q[e]   <= lb.alloc_id;
            buf_own_q[e]  <= 1'b1;
            reserved_q[e] <= 1'b0;
            state_q[e]    <= JS_SNOOP;
          end

          // Socket snoop
          if (entry_bus.snoop_fire[e]) begin
            state_q[e] <= JS_SNOOP_WAIT;
          end
          if (sock.rsp_valid && (entry_bus.snoop_answer_index == idx_t'(e)) &&
              (state_q[e] == JS_SNOOP_WAIT)) begin
            has_data_q[e] <= sock.rsp_has_data;
            poison_q[e] <= sock.rsp_poison;
            // A socket with a writeback of the line out answers with the data
            // in state I, so only the state it reports shows that it kept S
            shared_left_q[e] <= sock.rsp_has_data && (sock.rsp_state == MESI_S);
            if (job_q[e] == JOB_RECALL) begin
              state_q[e] <= JS_RECALL_RSP;
            end else if ((job_q[e] != JOB_INV) && !sock.rsp_has_data) begin
              // The writeback's completion overtook the snoop, so return the
              // snoop buffer and probe again for the data the tracker kept
              state_q[e] <= JS_FREE_BUF;
              kept_q[e]  <= 1'b1;
            end else begin
              state_q[e] <= finish_state[e];
            end
          end

          // Recall answered
          if (entry_bus.recall_answer[e]) begin
            valid_q[e] <= 1'b0;
            state_q[e] <= JS_FREE;
          end

          // Responses out
          if (send_fire && send_onehot[e]) begin
            if ((state_q[e] == JS_SEND_FIRST) && (job_q[e] == JOB_FWD_SHARED) && has_data_q[e] &&
                !hdr_q[e].to_home) begin
              state_q[e] <= JS_SEND_HOME;
            end else if (!buf_own_q[e] && has_data_q[e] && (job_q[e] != JOB_INV)) begin
              state_q[e] <= JS_DRAIN;
            end else begin
              valid_q[e]   <= 1'b0;
              buf_own_q[e] <= 1'b0;
              state_q[e]   <= JS_FREE;
            end
          end
          if (served_onehot[e] && served_found) begin
            valid_q[e] <= 1'b0;
            state_q[e] <= JS_FREE;
          end

          // Report a forward served from a writeback entry's buffer only once
          // the packet layer has read every packet sent from it, since the
          // tracker then frees the buffer
          begin
            logic [UnreadW-1:0] sends;
            logic [UnreadW-1:0] reads;
            sends = UnreadW'(send_fire && send_onehot[e] && send_pkt.has_data && !buf_own_q[e]);
            reads = '0;
            for (int p = 0; p < FAB_PORTS; p++) begin
              if (sent.valid[p] && (sent.buffer[p] == buffer_q[e]) && !buf_own_q[e] &&
                  (unread_q[e] != '0)) begin
                reads = reads + 1'b1;
              end
            end
            unread_q[e] <= unread_q[e] + sends - reads;
            if ((state_q[e] == JS_DRAIN) && (unread_q[e] == '0)) begin
              state_q[e] <= JS_SERVED;
            end
          end
          if (entry_bus.buffer_free[e] && kept_q[e] && (state_q[e] == JS_FREE_BUF) && !has_data_q[e]) begin
            buf_own_q[e] <= 1'b0;
            state_q[e]   <= JS_PROBE;
          end else if (entry_bus.buffer_free[e]) begin
            valid_q[e]   <= 1'b0;
            buf_own_q[e] <= 1'b0;
            state_q[e]   <= JS_FREE;
          end
        end
      end
    end
  end

endmodule
