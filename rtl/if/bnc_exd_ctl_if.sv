// Home tracker side band to the export directory

interface bnc_exd_ctl_if;
  import bnc_pkg::*;

  localparam int unsigned EntryW = $clog2(HT_ENTRIES);

  // Lookup of a refused request, cancelled before it reaches CMP
  logic              cancel_valid;
  logic [EntryW-1:0] cancel_entry;

  modport ht(output cancel_valid, output cancel_entry);

  modport exd(input cancel_valid, input cancel_entry);
endinterface
