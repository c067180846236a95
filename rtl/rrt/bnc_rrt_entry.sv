// Tracker entry

module bnc_rrt_entry
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned IDX_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Opening and linking
    input  logic                         open,
    input  entry_open_t                  open_data,
    input  logic                         link,
    input  logic         [    IDX_W-1:0] link_idx,
    input  logic                         link_req,
    input  logic                         merge,
    input  logic         [ WAITER_W-1:0] waiter_pick,
    input  logic                         promote,
    input  logic                         promote_held,
    // Probe effects
    input  logic                         mark_inv,
    input  logic                         park,
    input  parked_t                      parked,
    input  logic                         lend,
    input  logic                         victimize,
    // Bubble actions
    input  logic                         bubble,
    input  logic                         bubble_update,
    input  logic                         bubble_rld,
    input  logic                         bubble_rld_result,
    input  logic                         bubble_poll,
    input  logic                         bubble_free,
    // Directory result
    input  logic                         rr,
    input  rld_ctx_e                     rr_kind,
    input  logic                         rr_full,
    input  logic                         rr_hit,
    input  logic                         rr_unknown,
    input  logic                         rr_marked,
    input  logic                         rr_empty,
    // Fabric response
    input  logic                         rsp,
    input  entry_rsp_t                   rsp_data,
    input  logic                         served,
    // Ports
    input  logic                         send,
    input  logic                         cmp_issue,
    input  logic                         cmp_held,
    input  logic         [ WAITER_W-1:0] waiter_next,
    input  logic                         sent,
    input  logic                         rc_reserved,
    input  logic                         rc_alloc,
    input  lb_id_t                       alloc_id,
    input  logic                         rc_snooped,
    input  logic                         rc_held,
    input  logic                         rc_drop,
    input  logic                         rc_rsp,
    input  logic                         rc_rsp_data,
    input  logic                         follow_set,
    input  logic                         follow_set_data,
    input  logic                         buf_freed,
    input  logic                         released,
    input  logic                         age_tick,
    input  logic                         timeout_logged,
    // Entry state
    output logic                         valid_q,
    output entry_state_e                 state_q,
    output entry_kind_e                  kind_q,
    output req_op_e                      op_q,
    output line_addr_t                   line_q,
    output node_t                        home_q,
    output sl_tag_t                      tag_q,
    output logic         [    IDX_W-1:0] next_q,
    output logic                         has_prev_q,
    output logic                         has_next_q,
    output logic                         next_req_q,
    output logic                         token_q,
    output logic                         rld_todo_q,
    output logic                         rld_pending_q,
    output logic                         full_retry_q,
    output logic                         way_ok_q,
    output logic                         rld_hit_q,
    output logic                         installed_q,
    output logic                         held_q,
    output logic                         inv_q,
    output logic                         grant_m_q,
    output logic                         error_q,
    output logic                         buf_held_q,
    output lb_id_t                       buffer_q,
    output logic                         own_done_q,
    output logic                         wl_any_q,
    output logic         [ WAITER_W-1:0] wl_head_q,
    output logic         [ WAITER_W-1:0] wl_tail_q,
    output logic         [CMP_OUT_W-1:0] cmp_out_q,
    output logic                         park_q,
    output parked_t                      parked_q,
    output logic                         served_q,
    output logic                         wb_cmp_q,
    output logic                         lent_q,
    output logic                         updated_q,
    output logic         [    AGE_W-1:0] age_q,
    output logic                         timed_out_q,
    output logic                         rc_data_q,
    output logic                         rc_dropped_q,
    output logic                         cmp_last
);

  logic     got_grant_q;
  ack_cnt_t acks_need_q;
  ack_cnt_t acks_rcv_q;
  logic     victimized_q;
  logic     follow_q;
  logic     follow_data_q;

  assign cmp_last = own_done_q ? (wl_head_q == wl_tail_q) : !wl_any_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q       <= 1'b0;
      state_q       <= ST_FREE;
      has_prev_q    <= 1'b0;
      has_next_q    <= 1'b0;
      token_q       <= 1'b0;
      rld_todo_q    <= 1'b0;
      rld_pending_q <= 1'b0;
      full_retry_q  <= 1'b0;
      way_ok_q      <= 1'b0;
      rld_hit_q     <= 1'b0;
      installed_q   <= 1'b0;
      held_q        <= 1'b0;
      inv_q         <= 1'b0;
      got_grant_q   <= 1'b0;
      grant_m_q     <= 1'b0;
      error_q       <= 1'b0;
      buf_held_q    <= 1'b0;
      acks_need_q   <= '0;
      acks_rcv_q    <= '0;
      own_done_q    <= 1'b0;
      wl_any_q      <= 1'b0;
      cmp_out_q     <= '0;
      park_q        <= 1'b0;
      served_q      <= 1'b0;
      victimized_q  <= 1'b0;
      follow_q      <= 1'b0;
      follow_data_q <= 1'b0;
      rc_data_q     <= 1'b0;
      rc_dropped_q  <= 1'b0;
      wb_cmp_q      <= 1'b0;
      lent_q        <= 1'b0;
      updated_q     <= 1'b0;
      age_q         <= '0;
      timed_out_q   <= 1'b0;
    end else if (open) begin
      // Open the entry
      valid_q       <= 1'b1;
      state_q       <= open_data.state;
      kind_q        <= open_data.kind;
      op_q          <= open_data.op;
      line_q        <= open_data.line;
      home_q        <= open_data.home;
      tag_q         <= open_data.tag;
      buffer_q      <= open_data.buffer;
      has_prev_q    <= open_data.has_prev;
      has_next_q    <= 1'b0;
      token_q       <= open_data.token;
      rld_todo_q    <= open_data.rld_todo;
      rld_pending_q <= open_data.rld_pending;
      full_retry_q  <= 1'b0;
      way_ok_q      <= open_data.way_ok;
      rld_hit_q     <= open_data.rld_hit;
      installed_q   <= open_data.installed;
      held_q        <= 1'b0;
      inv_q         <= 1'b0;
      got_grant_q   <= 1'b0;
      grant_m_q     <= 1'b0;
      error_q       <= 1'b0;
      buf_held_q    <= open_data.buf_held;
      acks_need_q   <= '0;
      acks_rcv_q    <= '0;
      own_done_q    <= 1'b0;
      wl_any_q      <= 1'b0;
      cmp_out_q     <= '0;
      park_q        <= 1'b0;
      served_q      <= 1'b0;
      victimized_q  <= 1'b0;
      follow_q      <= open_data.follow;
      follow_data_q <= open_data.follow_data;
      rc_data_q     <= 1'b0;
      rc_dropped_q  <= 1'b0;
      // A WbMtoI or Evict is completed as soon as its entry opens
      wb_cmp_q      <= open_data.kind inside {KIND_WB, KIND_EVICT};
      lent_q        <= 1'b0;
      updated_q     <= 1'b0;
      age_q         <= '0;
      timed_out_q   <= 1'b0;
    end else if (valid_q) begin
      // Link a new entry or a merged read behind this one
      if (link) begin
        has_next_q <= 1'b1;
        next_req_q <= link_req;
        next_q     <= link_idx;
      end
      if (merge) begin
        wl_any_q  <= 1'b1;
        wl_tail_q <= waiter_pick;
        if (!wl_any_q) begin
          wl_head_q <= waiter_pick;
        end
      end

      // Probe effects
      if (mark_inv) begin
        inv_q <= 1'b1;
      end
      if (park) begin
        park_q   <= 1'b1;
        parked_q <= parked;
      end
      if (lend) begin
        lent_q <= 1'b1;
      end
      if (victimize) begin
        victimized_q <= 1'b1;
      end

      // Bubble actions
      if (bubble) begin
        if (bubble_update) begin
          updated_q <= 1'b1;
        end
        if (bubble_rld) begin
          rld_todo_q    <= 1'b0;
          full_retry_q  <= 1'b0;
          rld_pending_q <= bubble_rld_result;
          if (kind_q == KIND_REQ) begin
            token_q <= 1'b1;
          end
        end
        if (bubble_poll) begin
          rld_pending_q <= 1'b1;
        end
        if (bubble_free) begin
          valid_q    <= 1'b0;
          state_q    <= ST_FREE;
          has_next_q <= 1'b0;
          park_q     <= 1'b0;
        end
      end

      // Start once the predecessor has left
      if (promote) begin
        has_prev_q <= 1'b0;
        held_q     <= promote_held;
        if ((state_q == ST_WAIT) && follow_q && (kind_q == KIND_WB)) begin
          // Send the data home only if the recall ahead got none from its snoop
          state_q <= follow_data_q ? ST_WB_END : ST_WB_PUTM;
        end else if (state_q == ST_WAIT) begin
          rld_todo_q <= 1'b1;
          case (kind_q)
            KIND_WB: state_q <= ST_WB_CHECK;
            KIND_EVICT: state_q <= ST_EVICT;
            default: state_q <= ST_SEND;
          endcase
        end
      end

      // Directory result
      if (rr) begin
        rld_pending_q <= 1'b0;
        case (rr_kind)
          CTX_ALLOCATE, CTX_LOOK: begin
            if (rr_full) begin
              full_retry_q <= 1'b1;
              rld_todo_q   <= 1'b1;
            end else begin
              way_ok_q <= 1'b1;
              token_q <= 1'b0;
              // A way left at I by a snoop holds no copy to upgrade, unless
              // an entry ahead granted the line and left without updating it
              rld_hit_q <= rr_hit && !rr_unknown && !rr_marked && (!rr_empty || held_q);
              // A way without permission is taken over as if installed,
              // since the early lookup of a read merged into this entry may
              // have put it there first. The socket still holds the grant of
              // an entry ahead, so such a way is not this entry's own.
              installed_q <= !rr_hit || (rr_empty && !held_q);
            end
          end
          // A miss is held like a mark until a victim in flight has had the
          // chance to flag the entry. A held writeback keeps its data, which
          // serves the forward if the completion overtook the snoop. A way
          // left at I by a snoop counts as a miss unless an entry ahead
          // granted the line, because the socket's data answer to that snoop
          // already took this writeback's data.
          CTX_WB_CHECK: begin
            if (victimized_q || (!rr_marked && (rr_unknown || (rr_hit && (!rr_empty || held_q))))) begin
              state_q    <= ST_WB_PUTM;
              rld_todo_q <= !victimized_q;
            end else begin
              state_q <= ST_WB_HOLD;
            end
          end
          CTX_POLL: begin
            if (state_q == ST_WB_HOLD) begin
              if (victimized_q) begin
                state_q <= ST_WB_PUTM;
              end else if (!rr_marked) begin
                state_q <= ST_WB_END;
              end
            end
          end
          default: begin
          end
        endcase
      end

      // Fabric response
      if (rsp) begin
        case (rsp_data.opcode)
          F_DATA_S, F_DATA_M, F_GRANT_M: begin
            got_grant_q <= 1'b1;
            grant_m_q   <= (rsp_data.opcode != F_DATA_S);
            acks_need_q <= rsp_data.ack_cnt;
            if (rsp_data.has_data) begin
              buf_held_q <= 1'b1;
              buffer_q   <= rsp_data.buffer;
            end
          end
          F_INV_ACK: begin
            acks_rcv_q <= acks_rcv_q + 1'b1;
          end
          F_ERR_RSP: begin
            got_grant_q <= 1'b1;
            error_q     <= 1'b1;
            // A home that refuses the PutM has lost the line, so the data is dropped
            if (state_q == ST_WB_ACK) begin
              state_q <= ST_WB_END;
            end
          end
          F_WB_ACK: begin
            if (state_q == ST_WB_ACK) begin
              state_q <= (rsp_data.stale && !served_q && !served) ? ST_WB_SERVE : ST_WB_END;
            end
          end
          default: begin
          end
        endcase
      end

      // Request or writeback sent
      if (send) begin
        state_q <= (state_q == ST_WB_PUTM) ? ST_WB_ACK : ST_GRANT;
      end

      // Completion handed over
      if (cmp_issue) begin
        if (state_q == ST_CMP) begin
          if (!own_done_q) begin
            own_done_q <= 1'b1;
          end else begin
            wl_head_q <= waiter_next;
            if (wl_head_q == wl_tail_q) begin
              wl_any_q <= 1'b0;
            end
          end
          if (cmp_last) begin
            buf_held_q <= 1'b0;
          end
        end else begin
          wb_cmp_q <= 1'b0;
        end
      end
      cmp_out_q <= cmp_out_q + CMP_OUT_W'(cmp_issue) - CMP_OUT_W'(sent);

      // Recall steps
      if (rc_reserved) begin
        state_q <= ST_RC_ALLOC;
      end
      if (rc_alloc) begin
        state_q    <= ST_RC_SNOOP;
        buf_held_q <= 1'b1;
        buffer_q   <= alloc_id;
      end
      if (rc_snooped) begin
        state_q <= ST_RC_RSP;
      end

      // Drop a recall whose line the socket has evicted before the snoop.
      // A snoop already offered to the snoop engine still goes.
      if (rc_drop) begin
        rc_dropped_q <= 1'b1;
      end
      if ((state_q == ST_RC_SNOOP) && rc_dropped_q && !rc_held) begin
        state_q <= ST_WB_END;
      end
      if (rc_rsp && (state_q == ST_RC_RSP)) begin
        state_q   <= rc_rsp_data ? ST_WB_PUTM : ST_WB_END;
        rc_data_q <= rc_rsp_data;
      end
      if (follow_set) begin
        follow_data_q <= follow_set_data;
      end

      // Buffer returned to the pool
      if (buf_freed) begin
        buf_held_q <= 1'b0;
      end

      // Parked forward handed back
      if (released) begin
        park_q <= 1'b0;
        if (state_q == ST_RELEASE) begin
          state_q <= ST_DONE;
        end
      end

      // Forward served from this entry's data
      if (served) begin
        served_q <= 1'b1;
        if (state_q == ST_WB_SERVE) begin
          state_q <= ST_WB_END;
        end else if (state_q == ST_WB_HOLD) begin
          state_q <= ST_WB_END;
        end
      end

      // Progress on the entry's own flags
      if ((state_q == ST_GRANT) && got_grant_q && (acks_rcv_q == acks_need_q) && way_ok_q &&
          !rld_pending_q && !rsp && !rr) begin
        state_q <= ST_CMP;
      end
      // Leave completion once the link agent holds the last response. Its
      // CompAck table keeps the line busy for the snoop engine from then on,
      // so the entry need not wait for the response to be sent.
      if ((state_q == ST_CMP) && own_done_q && !wl_any_q && !cmp_held && !cmp_issue) begin
        state_q <= (park_q || park) ? ST_RELEASE : ST_DONE;
      end
      if ((state_q == ST_EVICT) && !rld_todo_q && !wb_cmp_q && (cmp_out_q == '0) && !cmp_issue) begin
        state_q <= ST_DONE;
      end
      if ((state_q == ST_WB_END) && !buf_held_q && !wb_cmp_q && (cmp_out_q == '0) && !park_q &&
          !rld_pending_q && !rld_todo_q && !cmp_issue) begin
        state_q <= ST_DONE;
      end

      // Age request entries for the timeout
      if (age_tick && (kind_q == KIND_REQ) && !(&age_q)) begin
        age_q <= age_q + 1'b1;
      end
      if (timeout_logged) begin
        timed_out_q <= 1'b1;
      end
    end
  end

endmodule
