// Snoop engine entries and the picks of their port arbiters

interface bnc_ise_entry_if;
  import bnc_pkg::*;
  import bnc_ise_pkg::*;

  // Entry state
  logic       [ISE_ENTRIES-1:0] valid;
  job_state_e [ISE_ENTRIES-1:0] state;
  job_e       [ISE_ENTRIES-1:0] job;
  fab_hdr_t   [ISE_ENTRIES-1:0] hdr;
  lb_id_t     [ISE_ENTRIES-1:0] buffer;
  sl_tag_t    [ISE_ENTRIES-1:0] recall_tag;
  logic       [ISE_ENTRIES-1:0] reserved;
  logic       [ISE_ENTRIES-1:0] has_data;
  logic       [ISE_ENTRIES-1:0] poison;
  logic       [ISE_ENTRIES-1:0] no_copy;
  logic       [ISE_ENTRIES-1:0] mark_blocked;

  // Entries served by an arbiter this cycle
  logic       [ISE_ENTRIES-1:0] rld_fire;
  logic                         rld_answer;
  ise_idx_t                     rld_answer_index;
  logic       [ISE_ENTRIES-1:0] cat_query;
  ise_idx_t                     cat_owner;
  logic       [ISE_ENTRIES-1:0] reserve_grant;
  logic       [ISE_ENTRIES-1:0] alloc_grant;
  logic       [ISE_ENTRIES-1:0] buffer_free;
  logic       [ISE_ENTRIES-1:0] snoop_fire;
  ise_idx_t                     snoop_answer_index;
  logic       [ISE_ENTRIES-1:0] recall_answer;

  modport entries(
      output valid,
      output state,
      output job,
      output hdr,
      output buffer,
      output recall_tag,
      output reserved,
      output has_data,
      output poison,
      output no_copy,
      output mark_blocked,
      input rld_fire,
      input rld_answer,
      input rld_answer_index,
      input cat_query,
      input cat_owner,
      input reserve_grant,
      input alloc_grant,
      input buffer_free,
      input snoop_fire,
      input snoop_answer_index,
      input recall_answer
  );

  modport arbiter(
      input valid,
      input state,
      input job,
      input hdr,
      input buffer,
      input recall_tag,
      input reserved,
      input has_data,
      input poison,
      input no_copy,
      input mark_blocked,
      output rld_fire,
      output rld_answer,
      output rld_answer_index,
      output cat_query,
      output cat_owner,
      output reserve_grant,
      output alloc_grant,
      output buffer_free,
      output snoop_fire,
      output snoop_answer_index,
      output recall_answer
  );
endinterface
