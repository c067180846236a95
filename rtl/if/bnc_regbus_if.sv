// Register access from the CSR block to a unit's own registers

// A write or read completes in the cycle it is presented.
interface bnc_regbus_if;
  import bnc_pkg::*;

  logic write;
  logic read;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_DATA_W-1:0] rdata;

  modport host(output write, output read, output addr, output wdata, input rdata);
  modport device(input write, input read, input addr, input wdata, output rdata);
endinterface
