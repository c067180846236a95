// Independent link checks on one direction of one port

module fpl_tb_monitor
  import bnc_pkg::*;
  import fpl_tb_pkg::*;
#(
    parameter int PORT = 0,
    parameter string NAME = "link"
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   running,
    input route_e [MAX_NODES-1:0] route,

    // Flits sent in this direction and in the opposite one, at the senders
    input logic      fwd_valid,
    input fab_flit_t fwd_flit,
    input logic      rev_valid,
    input fab_flit_t rev_flit,

    output int errors,
    output int new_flits,
    output int replayed_flits,
    output int naks,
    output int req_credit_zero
);

  fab_flit_t   stored    [      256];
  seq_t        next_new;
  fab_credit_t first_sent[FAB_VNETS];
  fab_credit_t advertised[FAB_VNETS];
  seq_t        last_ack;
  bit          in_packet;

  task automatic report(input string text);
    if (errors < 10) $display("%s: ERROR %s", NAME, text);
    errors++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      next_new        = '0;
      last_ack        = '1;
      in_packet       = 1'b0;
      errors          = 0;
      new_flits       = 0;
      replayed_flits  = 0;
      naks            = 0;
      req_credit_zero = 0;
      foreach (first_sent[v]) begin
        first_sent[v] = '0;
        advertised[v] = '0;
      end
    end else begin
      // Nothing is sent before the link runs
      if (fwd_valid && !running) report("flit sent while not running");

      // Credits advertised by the far end, as sent
      if (rev_valid) begin
        seq_t step;
        foreach (advertised[v]) begin
          fab_credit_t grow;
          grow = rev_flit.sb.credit[v] - advertised[v];
          if (grow[FAB_CREDIT_W-1]) report($sformatf("credit of vnet %0d went back", v));
          advertised[v] = rev_flit.sb.credit[v];
        end

        // Acks from the far end are cumulative and never run ahead of what was sent
        step = rev_flit.sb.ack - last_ack;
        if (step[FAB_SEQ_W-1])
          report($sformatf("ack went back from %0d to %0d", last_ack, rev_flit.sb.ack));
        if (seq_t'(next_new - seq_t'(1) - rev_flit.sb.ack) >= seq_t'(128))
          report($sformatf("ack %0d ahead of sent %0d", rev_flit.sb.ack, next_new));
        last_ack = rev_flit.sb.ack;
      end

      if (fwd_valid) begin
        fab_sideband_t side;
        side = fwd_flit.sb;
        if (flit_crc(fwd_flit) != side.crc)
          report($sformatf("bad CRC on sent flit seq %0d", side.seq));
        if (side.nak) naks++;
        if (side.ftype != FT_IDLE) begin
          if (side.seq == next_new) begin
            // New flit: credits, routing and packet framing
            new_flits++;
            stored[side.seq] = fwd_flit;
            next_new++;
            first_sent[side.vnet]++;
            if (side.ftype == FT_DTAIL) begin
              if (!in_packet) report("tail without head");
              in_packet = 1'b0;
            end else begin
              if (in_packet) report("head inside a data packet");
              in_packet = (side.ftype == FT_DHEAD);
              if (route_model(route[side.hdr.dst], side.hdr.addr) != PORT)
                report($sformatf(
                       "packet to node %0d addr %h on wrong port", side.hdr.dst, side.hdr.addr));
              if (side.vnet != vnet_of(side.hdr.opcode)) report("vnet does not match opcode");
            end
            foreach (first_sent[v]) begin
              fab_credit_t left;
              left = advertised[v] - first_sent[v];
              if (left[FAB_CREDIT_W-1]) report($sformatf("credits of vnet %0d exceeded", v));
              if ((v == int'(VN_REQ)) && (left == '0)) req_credit_zero++;
            end
          end else begin
            // Replayed flit equals the one first sent
            fab_flit_t first;
            if (seq_t'(next_new - side.seq) > seq_t'(128) || side.seq == next_new)
              report($sformatf("sequence %0d out of window, next %0d", side.seq, next_new));
            first = stored[side.seq];
            replayed_flits++;
            if (first.payload != fwd_flit.payload || first.sb.hdr != side.hdr ||
                first.sb.ftype != side.ftype || first.sb.vnet != side.vnet ||
                first.sb.poison != side.poison)
              report($sformatf("replayed flit %0d differs", side.seq));
          end
        end
      end
    end
  end

endmodule
