// Tracker stage events for the entry table

interface bnc_rrt_event_if #(
    parameter int unsigned ENTRIES = 144,
    parameter int unsigned IDX_W   = 8
);
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;

  // Resolve stage. A new entry takes only some fields of the item.
  /* verilator lint_off UNUSEDSIGNAL */
  item_t res_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic res_created;
  logic [IDX_W-1:0] res_new_idx;
  logic res_new;
  logic res_link;
  logic res_merge;
  logic res_fast;
  logic res_is_wb;
  logic res_is_evict;
  logic res_rld_op;
  dir_op_e res_rld_kind;
  logic res_victim_new;
  logic res_victim_flag;
  logic res_victim_live;
  logic token_take_res;
  logic [ENTRIES-1:0] tail_vec;
  logic [ENTRIES-1:0] wb_match;
  logic [WAITER_W-1:0] waiter_pick;

  // Early lookup of the resolving request
  logic look_open;
  logic look_find;
  logic look_done;
  logic look_ok;
  logic look_hit;
  logic look_installed;

  // Probe effects
  logic res_probe;
  logic probe_inv;
  logic [ENTRIES-1:0] req_chain;
  logic probe_park;
  logic probe_lend;
  logic [IDX_W-1:0] probe_idx;
  parked_t probe_parked;

  // Directory port work and answers
  logic [ENTRIES-1:0] promote_vec;
  logic promote_held;
  logic [ENTRIES-1:0] bubble_onehot;
  logic bubble_update;
  logic bubble_rld;
  rld_ctx_e bubble_ctx;
  logic bubble_poll;
  logic bubble_free;
  logic [ENTRIES-1:0] rr_vec;
  rld_ctx_e rr_kind;
  logic rr_full;
  logic rr_hit;
  logic rr_unknown;
  logic rr_marked;
  logic rr_empty;

  // Fabric packets
  logic [ENTRIES-1:0] rsp_vec;
  entry_rsp_t rsp_data;
  logic send_fire;
  logic [ENTRIES-1:0] send_onehot;
  logic rsp_fast;
  logic [IDX_W-1:0] fast_idx;

  // Socket completions
  logic cmp_fire;
  logic [ENTRIES-1:0] cmp_onehot;
  logic [ENTRIES-1:0] sent_vec;
  logic [ENTRIES-1:0] held_vec;
  logic [WAITER_W-1:0] waiter_next[WAITERS];

  // Side ports
  logic [ENTRIES-1:0] served_vec;
  logic [ENTRIES-1:0] rc_reserve_vec;
  logic [ENTRIES-1:0] rc_alloc_vec;
  lb_id_t alloc_id;
  logic [ENTRIES-1:0] rc_snoop_vec;
  logic [ENTRIES-1:0] rc_held_vec;
  logic [ENTRIES-1:0] rc_rsp_vec;
  logic rc_rsp_data;
  logic [ENTRIES-1:0] free_vec;
  logic release_fire;
  logic [ENTRIES-1:0] release_onehot;
  logic age_tick;
  logic timeout_found;
  logic [ENTRIES-1:0] timeout_onehot;

  modport entries(
      input res_item,
      input res_created,
      input res_new_idx,
      input res_new,
      input res_link,
      input res_merge,
      input res_fast,
      input res_is_wb,
      input res_is_evict,
      input res_rld_op,
      input res_rld_kind,
      input res_victim_new,
      input res_victim_flag,
      input res_victim_live,
      input token_take_res,
      input tail_vec,
      input wb_match,
      input waiter_pick,
      input look_open,
      input look_find,
      input look_done,
      input look_ok,
      input look_hit,
      input look_installed,
      input res_probe,
      input probe_inv,
      input req_chain,
      input probe_park,
      input probe_lend,
      input probe_idx,
      input probe_parked,
      input promote_vec,
      input promote_held,
      input bubble_onehot,
      input bubble_update,
      input bubble_rld,
      input bubble_ctx,
      input bubble_poll,
      input bubble_free,
      input rr_vec,
      input rr_kind,
      input rr_full,
      input rr_hit,
      input rr_unknown,
      input rr_marked,
      input rr_empty,
      input rsp_vec,
      input rsp_data,
      input send_fire,
      input send_onehot,
      input rsp_fast,
      input fast_idx,
      input cmp_fire,
      input cmp_onehot,
      input sent_vec,
      input held_vec,
      input waiter_next,
      input served_vec,
      input rc_reserve_vec,
      input rc_alloc_vec,
      input alloc_id,
      input rc_snoop_vec,
      input rc_held_vec,
      input rc_rsp_vec,
      input rc_rsp_data,
      input free_vec,
      input release_fire,
      input release_onehot,
      input age_tick,
      input timeout_found,
      input timeout_onehot
  );
endinterface
