// Incoming snoop engine types

package bnc_ise_pkg;

  localparam int unsigned ISE_ENTRIES = 16;
  localparam int unsigned ISE_IDX_W = $clog2(ISE_ENTRIES);

  typedef logic [ISE_IDX_W-1:0] ise_idx_t;

  // Idle entries that hold a pool reservation ahead of a forward. Kept under
  // the class minimum of the smallest pool (8 of 64 buffers), so that idle
  // entries never hold the shared part of the pool.
  localparam int unsigned ISE_IDLE_RESERVE = 4;

  typedef enum logic [1:0] {
    JOB_FWD_SHARED = 2'd0,
    JOB_FWD_OWN    = 2'd1,
    JOB_INV        = 2'd2,
    JOB_RECALL     = 2'd3
  } job_e;

  typedef enum logic [4:0] {
    JS_FREE       = 5'd0,
    JS_MARK       = 5'd1,
    JS_MARK_WAIT  = 5'd2,
    JS_PROBE      = 5'd3,
    JS_PROBE_WAIT = 5'd4,
    JS_RETRY      = 5'd5,
    JS_CAT        = 5'd6,
    JS_CAT_WAIT   = 5'd7,
    JS_ALLOC      = 5'd8,
    JS_SNOOP      = 5'd9,
    JS_SNOOP_WAIT = 5'd10,
    JS_SEND_FIRST = 5'd11,
    JS_SEND_HOME  = 5'd12,
    JS_SERVED     = 5'd13,
    JS_UPDATE     = 5'd14,
    JS_UNMARK     = 5'd15,
    JS_DRAIN      = 5'd16,
    JS_FREE_BUF   = 5'd17,
    JS_RECALL_RSP = 5'd18,
    JS_DIR_WAIT   = 5'd19
  } job_state_e;

endpackage
