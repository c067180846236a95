// Home tracker decision for one entry

module bnc_ht_decide
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
(
    input  ht_kind_e                      kind,
    input  exd_state_t                    state,
    input  logic                          applied,
    input  logic                          own_answer,
    input  logic                          unknown,
    input  logic                          refused,
    input  node_t                         requester,
    input  node_t                         home_node,
    input  logic       [NODE_COUNT_W-1:0] node_count,
    output ht_plan_t                      plan
);

  exd_state_t state_added;
  node_mask_t inv_targets;
  ack_cnt_t   inv_count;
  logic       requester_listed;
  logic       is_request;
  node_t      owner;

  assign is_request = kind inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE};
  assign owner      = state.sharers[NODE_W-1:0];

  bnc_exd_sharers u_sharers (
      .state_in        (state),
      .add_node        (requester),
      .state_added     (state_added),
      .requester       (requester),
      .requester_valid (is_request),
      .home_node       (home_node),
      .node_count      (node_count),
      .inv_targets     (inv_targets),
      .inv_count       (inv_count),
      .requester_listed(requester_listed)
  );

  always_comb begin
    plan           = '0;
    plan.state     = state;
    plan.sock_op   = SL_RD_SHARED;
    plan.rsp_op    = F_ERR_RSP;
    plan.fwd_op    = F_INV;
    plan.fwd_dst   = owner;
    plan.data_use  = HD_NONE;
    plan.snp_state = MESI_I;

    // The directory already holds the end state when the entry's own lookup
    // applied it, or when the entry was refused on its own answer
    plan.dir_clean = applied || (own_answer && (refused || unknown));

    // Refuse a failed address check or an unknown directory answer
    if ((refused || unknown) && kind inside {HK_RD_SHARED, HK_RD_OWN, HK_UPGRADE, HK_PUTM}) begin
      plan.rsp_pend  = 1'b1;
      plan.rsp_early = 1'b1;
      plan.rsp_op    = F_ERR_RSP;
      plan.free_pend = kind == HK_PUTM;
    end else begin
      case (kind)
        // Writeback from the owner or a stale one
        HK_PUTM: begin
          plan.rsp_pend  = 1'b1;
          plan.rsp_early = 1'b1;
          plan.rsp_op    = F_WB_ACK;
          plan.free_pend = 1'b1;
          if (state.kind == EXD_GONE && owner == requester) begin
            plan.state = ht_home_state();
            plan.sock_pend = 1'b1;
            plan.sock_op = SL_WB_MTOI;
          end else begin
            plan.rsp_stale = 1'b1;
          end
        end

        // Socket snoop of a local line
        HK_SNP_INV, HK_SNP_DATA: begin
          case (state.kind)
            EXD_INVALID: begin
              plan.snp_pend = 1'b1;
            end
            EXD_GONE: begin
              plan.need_reserve = 1'b1;
              plan.fwd_pend     = 1'b1;
              plan.fwd_op       = kind == HK_SNP_DATA ? F_FWD_RD_SHARED : F_FWD_RD_OWN;
              plan.to_home      = 1'b1;
              plan.data_wait    = 1'b1;
              plan.data_use     = HD_ANSWER;
              plan.snp_pend     = 1'b1;
              plan.snp_state    = kind == HK_SNP_DATA ? MESI_S : MESI_I;
              plan.state        = kind == HK_SNP_DATA ? ht_fresh_state(owner) : ht_home_state();
            end
            default: begin
              if (kind == HK_SNP_DATA) begin
                plan.snp_pend  = 1'b1;
                plan.snp_state = MESI_S;
              end else begin
                plan.inv_mask  = inv_targets;
                plan.to_home   = 1'b1;
                plan.acks_wait = inv_count;
                plan.snp_pend  = 1'b1;
                plan.state     = ht_home_state();
              end
            end
          endcase
        end

        // Back-invalidation or recall of a directory victim
        HK_EVICT: begin
          plan.state = ht_home_state();
          if (state.kind == EXD_GONE) begin
            plan.need_reserve = 1'b1;
            plan.fwd_pend     = 1'b1;
            plan.fwd_op       = F_FWD_RD_OWN;
            plan.to_home      = 1'b1;
            plan.data_wait    = 1'b1;
            plan.data_use     = HD_WRITE_I;
            plan.free_pend    = 1'b1;
          end else if (state.kind != EXD_INVALID) begin
            plan.inv_mask  = inv_targets;
            plan.to_home   = 1'b1;
            plan.acks_wait = inv_count;
          end
        end

        // Reads
        default: begin
          if (state.kind == EXD_GONE) begin
            plan.fwd_pend = 1'b1;
            if (kind == HK_RD_SHARED) begin
              plan.need_reserve = 1'b1;
              plan.fwd_op       = F_FWD_RD_SHARED;
              plan.data_wait    = 1'b1;
              plan.data_use     = HD_WRITE_S;
              plan.free_pend    = 1'b1;
              plan.state        = state_added;
            end else begin
              plan.fwd_op = F_FWD_RD_OWN;
              plan.state  = ht_gone_state(requester);
            end
          end else begin
            plan.need_reserve = 1'b1;
            plan.need_buffer  = 1'b1;
            plan.sock_pend    = 1'b1;
            plan.rsp_pend     = 1'b1;
            plan.free_pend    = 1'b1;
            if (kind == HK_RD_SHARED) begin
              plan.sock_op  = SL_RD_SHARED;
              plan.rsp_op   = F_DATA_S;
              plan.rsp_data = 1'b1;
              plan.state    = state_added;
            end else begin
              plan.sock_op  = SL_RD_OWN;
              plan.inv_mask = inv_targets;
              plan.ack_cnt  = inv_count;
              plan.state    = ht_gone_state(requester);
              if (kind == HK_UPGRADE && requester_listed) begin
                plan.rsp_op = F_GRANT_M;
              end else begin
                plan.rsp_op   = F_DATA_M;
                plan.rsp_data = 1'b1;
              end
            end
          end
        end
      endcase
    end
  end

endmodule
