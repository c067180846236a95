// Tracker entry state seen by its stages

interface bnc_rrt_view_if #(
    parameter int unsigned ENTRIES = 144,
    parameter int unsigned IDX_W   = 8
);
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;

  logic [ENTRIES-1:0] valid_q;
  entry_state_e state_q[ENTRIES];
  entry_kind_e kind_q[ENTRIES];
  req_op_e op_q[ENTRIES];
  line_addr_t line_q[ENTRIES];
  node_t home_q[ENTRIES];
  logic [IDX_W-1:0] next_q[ENTRIES];
  logic [ENTRIES-1:0] has_prev_q;
  logic [ENTRIES-1:0] has_next_q;
  logic [ENTRIES-1:0] token_q;
  logic [ENTRIES-1:0] rld_todo_q;
  logic [ENTRIES-1:0] rld_pending_q;
  logic [ENTRIES-1:0] full_retry_q;
  logic [ENTRIES-1:0] way_ok_q;
  logic [ENTRIES-1:0] rld_hit_q;
  logic [ENTRIES-1:0] inv_q;
  logic [ENTRIES-1:0] grant_m_q;
  logic [ENTRIES-1:0] buf_held_q;
  lb_id_t buffer_q[ENTRIES];
  logic [ENTRIES-1:0] park_q;
  logic [ENTRIES-1:0] updated_q;
  logic [ENTRIES-1:0] is_req;
  logic [ENTRIES-1:0] is_wb_range;
  logic [ENTRIES-1:0] mergeable;
  logic [ENTRIES-1:0] final_invalid;
  logic [ENTRIES-1:0] installed_q;
  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0] release_line;
  sl_tag_t tag_q[ENTRIES];
  logic [ENTRIES-1:0] error_q;
  logic [ENTRIES-1:0] own_done_q;
  logic [ENTRIES-1:0] wl_any_q;
  logic [WAITER_W-1:0] wl_head_q[ENTRIES];
  logic [WAITER_W-1:0] wl_tail_q[ENTRIES];
  logic [ENTRIES-1:0] cmp_last;
  logic [CMP_OUT_W-1:0] cmp_out_q[ENTRIES];
  logic [ENTRIES-1:0] wb_cmp_q;
  parked_t parked_q[ENTRIES];
  logic [ENTRIES-1:0] lent_q;
  logic [ENTRIES-1:0] served_q;
  logic [ENTRIES-1:0] rc_data_q;
  logic [ENTRIES-1:0] rc_dropped_q;
  logic [AGE_W-1:0] age_q[ENTRIES];
  logic [ENTRIES-1:0] timed_out_q;

  modport tracker(
      output valid_q,
      output state_q,
      output kind_q,
      output op_q,
      output line_q,
      output home_q,
      output next_q,
      output has_prev_q,
      output has_next_q,
      output token_q,
      output rld_todo_q,
      output rld_pending_q,
      output full_retry_q,
      output way_ok_q,
      output rld_hit_q,
      output inv_q,
      output grant_m_q,
      output buf_held_q,
      output buffer_q,
      output park_q,
      output updated_q,
      output is_req,
      output is_wb_range,
      output mergeable,
      output final_invalid,
      output installed_q,
      output held_q,
      output release_line,
      output tag_q,
      output error_q,
      output own_done_q,
      output wl_any_q,
      output wl_head_q,
      output wl_tail_q,
      output cmp_last,
      output cmp_out_q,
      output wb_cmp_q,
      output parked_q,
      output lent_q,
      output served_q,
      output rc_data_q,
      output rc_dropped_q,
      output age_q,
      output timed_out_q
  );

  modport reader(
      input valid_q,
      input state_q,
      input kind_q,
      input op_q,
      input line_q,
      input home_q,
      input next_q,
      input has_prev_q,
      input has_next_q,
      input token_q,
      input rld_todo_q,
      input rld_pending_q,
      input full_retry_q,
      input way_ok_q,
      input rld_hit_q,
      input inv_q,
      input grant_m_q,
      input buf_held_q,
      input buffer_q,
      input park_q,
      input updated_q,
      input is_req,
      input is_wb_range,
      input mergeable,
      input final_invalid,
      input installed_q,
      input held_q,
      input release_line,
      input tag_q,
      input error_q,
      input own_done_q,
      input wl_any_q,
      input wl_head_q,
      input wl_tail_q,
      input cmp_last,
      input cmp_out_q,
      input wb_cmp_q,
      input parked_q,
      input lent_q,
      input served_q,
      input rc_data_q,
      input rc_dropped_q,
      input age_q,
      input timed_out_q
  );
endinterface
