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
  logic [ENTRIES-1:0] release_line;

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
      output release_line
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
      input release_line
  );
endinterface
