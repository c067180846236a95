// Export directory lookup change

module bnc_exd_apply
  import bnc_pkg::*;
(
    input  exd_apply_e code,
    input  exd_state_t request_state,
    input  exd_state_t state_in,
    output exd_state_t state_out
);

  localparam exd_state_t HomeState = '{kind: EXD_INVALID, sharers: '0};

  node_t      requester;
  node_t      owner;
  exd_state_t state_added;

  // The request's own state names the requester in pointer 0
  assign requester = request_state.sharers[NODE_W-1:0];
  assign owner     = state_in.sharers[NODE_W-1:0];

  // Only the sharer addition is used here
  /* verilator lint_off UNUSEDSIGNAL */
  node_mask_t inv_targets;
  ack_cnt_t   inv_count;
  logic       requester_listed;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_exd_sharers u_sharers (
      .state_in        (state_in),
      .add_node        (requester),
      .state_added     (state_added),
      .requester       (requester),
      .requester_valid (1'b0),
      .home_node       ('0),
      .node_count      ('0),
      .inv_targets     (inv_targets),
      .inv_count       (inv_count),
      .requester_listed(requester_listed)
  );

  // Apply the code to a line the directory holds
  always_comb begin
    state_out = state_in;
    case (code)
      EXD_APPLY_SHARE: begin
        state_out = state_added;
      end
      EXD_APPLY_OWN: begin
        state_out = request_state;
      end
      EXD_APPLY_PUTM: begin
        if (state_in.kind == EXD_GONE && owner == requester) begin
          state_out = HomeState;
        end
      end
      EXD_APPLY_SNP_INV: begin
        state_out = HomeState;
      end
      EXD_APPLY_SNP_DATA: begin
        if (state_in.kind == EXD_GONE) begin
          state_out = '{kind: EXD_FRESH_PTR, sharers: {PTR_SLOTS{owner}}};
        end
      end
      default: begin
      end
    endcase
  end

endmodule
