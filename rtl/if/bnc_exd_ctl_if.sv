// Home tracker side band to the export directory

interface bnc_exd_ctl_if;
  import bnc_pkg::*;

  localparam int unsigned EntryW = $clog2(HT_ENTRIES);

  // Change carried by a lookup, beside the request on the directory port
  exd_apply_e                  apply;

  // Lookup of a refused request, cancelled before it reaches CMP
  logic                        cancel_valid;
  logic       [    EntryW-1:0] cancel_entry;

  // Busy marks of the tracker entries freed in this cycle
  logic       [HT_ENTRIES-1:0] clear_mask;

  // The answer's lookup applied its change, beside the response
  logic                        applied;

  modport ht(
      output apply,
      output cancel_valid,
      output cancel_entry,
      output clear_mask,
      input applied
  );

  modport exd(
      input apply,
      input cancel_valid,
      input cancel_entry,
      input clear_mask,
      output applied
  );
endinterface
