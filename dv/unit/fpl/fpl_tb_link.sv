// Fabric wire model with delay, corruption and loss

module fpl_tb_link
  import bnc_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  int        latency,
    input  int        corrupt_permille,
    input  int        drop_permille,
    input  logic      arm_valid,
    input  int        arm_type,
    input  logic      arm_nak,
    output logic      arm_hit,
    input  logic      corrupt_now,
    input  logic      in_valid,
    input  fab_flit_t in_flit,
    output logic      out_valid,
    output fab_flit_t out_flit,
    output int        corrupted,
    output int        dropped
);

  typedef struct {
    bit        valid;
    fab_flit_t flit;
  } slot_t;

  slot_t line[$];

  // Flip one random bit, so the CRC must catch it
  function automatic fab_flit_t flip(input fab_flit_t flit);
    bit [FAB_FLIT_W-1:0] raw;
    raw = FAB_FLIT_W'(flit);
    raw[$urandom_range(FAB_FLIT_W-1)] ^= 1'b1;
    return fab_flit_t'(raw);
  endfunction

  always @(posedge clk) begin
    slot_t slot;
    if (!rst_n) begin
      line.delete();
      out_valid <= 1'b0;
      out_flit  <= '0;
      arm_hit   <= 1'b0;
      corrupted <= 0;
      dropped   <= 0;
    end else begin
      slot.valid = in_valid;
      slot.flit  = in_flit;
      arm_hit <= 1'b0;
      if (slot.valid) begin
        // Corrupt the flit of this cycle when told, else the armed flit once
        if (corrupt_now) begin
          slot.flit = flip(slot.flit);
          corrupted <= corrupted + 1;
        end else if (arm_valid && ((arm_nak && slot.flit.sb.nak) ||
                          (!arm_nak && (int'(slot.flit.sb.ftype) == arm_type)))) begin
          slot.flit = flip(slot.flit);
          arm_hit   <= 1'b1;
          corrupted <= corrupted + 1;
        end else if ($urandom_range(999) < corrupt_permille) begin
          slot.flit = flip(slot.flit);
          corrupted <= corrupted + 1;
        end else if ($urandom_range(999) < drop_permille) begin
          slot.valid = 1'b0;
          dropped <= dropped + 1;
        end
      end
      line.push_back(slot);
      if (line.size() > latency) begin
        slot = line.pop_front();
        out_valid <= slot.valid;
        out_flit  <= slot.flit;
      end else begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
