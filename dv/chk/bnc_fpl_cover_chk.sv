// Packet layer cover points

module bnc_fpl_cover_chk
  import bnc_pkg::*;
#(
    parameter int REPLAY_DEPTH = 32,
    localparam int WindowW = FAB_SEQ_W + 1
) (
    input logic clk,
    input logic rst_n
);

  // Collect the replay events of both ports
  logic [FAB_PORTS-1:0] nak_sent;
  logic [FAB_PORTS-1:0] nak_replay;
  logic [FAB_PORTS-1:0] timer_replay;
  logic [FAB_PORTS-1:0] window_full;

  assign nak_sent = bnc_fpl.local_nak & bnc_fpl.local_nak_taken;
  assign nak_replay = {bnc_fpl.g_port[1].u_tx.nak_replay, bnc_fpl.g_port[0].u_tx.nak_replay};
  assign timer_replay = {
    bnc_fpl.g_port[1].u_tx.timer_expired, bnc_fpl.g_port[0].u_tx.timer_expired
  };
  assign window_full = {
    (WindowW'(bnc_fpl.g_port[1].u_tx.unacked) + bnc_fpl.g_port[1].u_tx.pending_q) ==
        WindowW'(REPLAY_DEPTH),
    (WindowW'(bnc_fpl.g_port[0].u_tx.unacked) + bnc_fpl.g_port[0].u_tx.pending_q) ==
        WindowW'(REPLAY_DEPTH)
  };

  cp_crc_nak :
  cover property (@(posedge clk) disable iff (!rst_n) |nak_sent);

  cp_crc_nak_replay :
  cover property (@(posedge clk) disable iff (!rst_n) |nak_replay);

  cp_replay_timer :
  cover property (@(posedge clk) disable iff (!rst_n) |timer_replay);

  cp_replay_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) |(nak_replay & window_full));

  cp_replay_limit :
  cover property (@(posedge clk) disable iff (!rst_n) |bnc_fpl.status_bus.link_fail_pulse);

  // Find a network whose credit count has just reached zero on either port
  fab_credit_t [FAB_PORTS-1:0][FAB_VNETS-1:0] available;
  fab_credit_t [FAB_PORTS-1:0][FAB_VNETS-1:0] available_before;
  logic        [FAB_VNETS-1:0]                 credit_gone;

  assign available = {bnc_fpl.g_port[1].u_tx.available, bnc_fpl.g_port[0].u_tx.available};

  always_ff @(posedge clk) begin
    available_before <= available;
  end

  always_comb begin
    credit_gone = '0;
    for (int p = 0; p < FAB_PORTS; p++) begin
      for (int v = 0; v < FAB_VNETS; v++) begin
        if ((available_before[p][v] != '0) && (available[p][v] == '0)) begin
          credit_gone[v] = 1'b1;
        end
      end
    end
  end

  cp_credit_zero_vn_req :
  cover property (@(posedge clk) disable iff (!rst_n) credit_gone[VN_REQ]);

  cp_credit_zero_vn_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) credit_gone[VN_FWD]);

  cp_credit_zero_vn_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) credit_gone[VN_RSP]);

  // Record the ports by which each node reached through both has been sent to
  logic [MAX_NODES-1:0][FAB_PORTS-1:0] hash_ports_q;
  logic                                hash_both;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_ports_q <= '0;
    end else begin
      for (int s = 0; s < $bits(bnc_fpl.src_valid); s++) begin
        for (int p = 0; p < FAB_PORTS; p++) begin
          if (bnc_fpl.src_push[p][s] &&
              (bnc_fpl.cfg.route[bnc_fpl.src_pkt[s].hdr.dst] == ROUTE_BOTH)) begin
            hash_ports_q[bnc_fpl.src_pkt[s].hdr.dst][p] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    hash_both = 1'b0;
    for (int n = 0; n < MAX_NODES; n++) begin
      hash_both |= &hash_ports_q[n];
    end
  end

  cp_port_hash :
  cover property (@(posedge clk) disable iff (!rst_n) hash_both);

endmodule

bind bnc_fpl bnc_fpl_cover_chk #(
    .REPLAY_DEPTH(REPLAY_DEPTH)
) u_bnc_fpl_cover_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
