// Barrage-NC node controller top

module bnc_top
  import bnc_pkg::*;
#(
    parameter int unsigned NUM_NODES = 32,
    parameter int unsigned RRT_ENTRIES = 128,
    parameter int unsigned EXD_SETS = 8192,
    parameter int unsigned RLD_SETS = 8192,
    parameter int unsigned DIR_BANKS = 4,
    parameter int unsigned LB_ENTRIES = 256,
    parameter int unsigned EVICT_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // Socket link, socket to controller
    input logic sl_rx_valid,
    input logic [SL_FLIT_W-1:0] sl_rx_flit,

    // Socket link, controller to socket
    output logic sl_tx_valid,
    output logic [SL_FLIT_W-1:0] sl_tx_flit,

    // Fabric port 0
    input logic fab0_rx_valid,
    input logic [FAB_FLIT_W-1:0] fab0_rx_flit,
    output logic fab0_tx_valid,
    output logic [FAB_FLIT_W-1:0] fab0_tx_flit,

    // Fabric port 1
    input logic fab1_rx_valid,
    input logic [FAB_FLIT_W-1:0] fab1_rx_flit,
    output logic fab1_tx_valid,
    output logic [FAB_FLIT_W-1:0] fab1_tx_flit,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq_err
);

  assign sl_tx_valid = 1'b0;
  assign sl_tx_flit = '0;
  assign fab0_tx_valid = 1'b0;
  assign fab0_tx_flit = '0;
  assign fab1_tx_valid = 1'b0;
  assign fab1_tx_flit = '0;
  assign prdata = '0;
  assign pready = rst_n;
  assign pslverr = 1'b0;
  assign irq_err = 1'b0;

endmodule
