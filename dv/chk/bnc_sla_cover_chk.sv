// Socket link credit and order cover points

module bnc_sla_cover_chk
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Record last cycle's credit counts toward the socket
  sla_credit_count_t [3:0] credit;
  sla_credit_count_t [3:0] credit_before;
  logic              [3:0] credit_gone;

  assign credit = {
    bnc_sla_pack.credit_dat_q,
    bnc_sla_pack.credit_rsp_q,
    bnc_sla_pack.credit_snp_q,
    bnc_sla_pack.credit_req_q
  };

  always_ff @(posedge clk) begin
    credit_before <= credit;
  end

  always_comb begin
    for (int channel = 0; channel < 4; channel++) begin
      credit_gone[channel] = (credit_before[channel] != '0) && (credit[channel] == '0);
    end
  end

  cp_credit_zero_req :
  cover property (@(posedge clk) disable iff (!rst_n) credit_gone[0]);

  cp_credit_zero_snp :
  cover property (@(posedge clk) disable iff (!rst_n) credit_gone[1]);

  cp_credit_zero_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) credit_gone[2]);

  cp_credit_zero_dat :
  cover property (@(posedge clk) disable iff (!rst_n) credit_gone[3]);

  // DAT credit held back while CompAcks are owed
  cp_ack_credit_held :
  cover property (@(posedge clk) disable iff (!rst_n) bnc_sla_pack.ack_backlog);

  // An older Cmp or CompAck placed while a Defer waits for RSP credit
  cp_rsp_older_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnc_sla_pack.wanted[SLA_CAND_FIRST] && !bnc_sla_pack.placed[SLA_CAND_FIRST]
      && (bnc_sla_pack.placed[SLA_CAND_CMP] || bnc_sla_pack.placed[SLA_CAND_ACK]));

endmodule

bind bnc_sla_pack bnc_sla_cover_chk u_bnc_sla_cover_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
