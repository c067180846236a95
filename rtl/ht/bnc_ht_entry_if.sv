// Home tracker entry table view

interface bnc_ht_entry_if
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
);

  logic       [  ENTRIES-1:0] valid;
  ht_phase_e                  phase                [ENTRIES];
  ht_kind_e                   kind                 [ENTRIES];
  node_t                      req_node             [ENTRIES];
  txn_t                       req_txn              [ENTRIES];
  sl_tag_t                    snp_tag              [ENTRIES];
  lb_id_t                     buffer               [ENTRIES];
  logic       [  ENTRIES-1:0] buf_held;
  logic       [  ENTRIES-1:0] amap_wait;
  logic       [  ENTRIES-1:0] refused;
  logic       [  ENTRIES-1:0] linked;
  logic       [  ENTRIES-1:0] tail;
  logic       [  ENTRIES-1:0] next_valid;
  logic       [   IndexW-1:0] next                 [ENTRIES];
  exd_state_t                 state                [ENTRIES];
  logic       [  ENTRIES-1:0] state_known;
  logic       [  ENTRIES-1:0] has_way;
  logic       [DIR_WAY_W-1:0] way                  [ENTRIES];
  logic       [  ENTRIES-1:0] unknown;
  logic       [  ENTRIES-1:0] applied;
  logic       [  ENTRIES-1:0] own_answer;
  logic       [  ENTRIES-1:0] update_sent;
  logic       [  ENTRIES-1:0] dir_clean;
  logic       [  ENTRIES-1:0] dir_wait;
  logic       [  ENTRIES-1:0] alloc_op;
  logic       [  ENTRIES-1:0] need_reserve;
  logic       [  ENTRIES-1:0] has_reserve;
  logic       [  ENTRIES-1:0] cancel_pend;
  logic       [  ENTRIES-1:0] need_buffer;
  logic       [  ENTRIES-1:0] sock_pend;
  logic       [  ENTRIES-1:0] sock_wait;
  sl_op_e                     sock_op              [ENTRIES];
  logic       [  ENTRIES-1:0] rsp_pend;
  logic       [  ENTRIES-1:0] rsp_data;
  logic       [  ENTRIES-1:0] rsp_stale;
  fab_op_e                    rsp_op               [ENTRIES];
  ack_cnt_t                   ack_cnt              [ENTRIES];
  logic       [  ENTRIES-1:0] fwd_pend;
  fab_op_e                    fwd_op               [ENTRIES];
  node_t                      fwd_dst              [ENTRIES];
  logic       [  ENTRIES-1:0] to_home;
  node_mask_t                 inv_mask             [ENTRIES];
  ack_cnt_t                   acks_wait            [ENTRIES];
  logic       [  ENTRIES-1:0] data_wait;
  logic       [  ENTRIES-1:0] snp_pend;
  mesi_e                      snp_state            [ENTRIES];
  // The testbench's entry dump reads free_pend
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  ENTRIES-1:0] free_pend;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [  ENTRIES-1:0] snoop_behind;
  logic       [  ENTRIES-1:0] side;
  logic       [   IndexW-1:0] host                 [ENTRIES];
  logic       [  ENTRIES-1:0] pass_data;
  line_addr_t [  ENTRIES-1:0] lines;

  // Next state, read by the request flops
  logic       [  ENTRIES-1:0] valid_next;
  ht_phase_e                  phase_next           [ENTRIES];
  logic       [  ENTRIES-1:0] dir_wait_next;
  logic       [  ENTRIES-1:0] next_valid_next;
  logic       [  ENTRIES-1:0] need_reserve_next;
  logic       [  ENTRIES-1:0] need_buffer_next;
  logic       [  ENTRIES-1:0] cancel_pend_next;
  logic       [  ENTRIES-1:0] sock_pend_next;
  logic       [  ENTRIES-1:0] sock_pend_kept;
  logic       [  ENTRIES-1:0] sock_wait_next;
  logic       [  ENTRIES-1:0] sock_write_next;
  logic       [  ENTRIES-1:0] sock_read_next;
  logic       [  ENTRIES-1:0] snoop_behind_next;
  logic       [  ENTRIES-1:0] rsp_pend_next;
  logic       [  ENTRIES-1:0] rsp_early_next;
  logic       [  ENTRIES-1:0] rsp_data_next;
  logic       [  ENTRIES-1:0] fwd_pend_next;
  logic       [  ENTRIES-1:0] spare_next;
  logic       [  ENTRIES-1:0] inv_any_next;
  logic       [  ENTRIES-1:0] snp_pend_next;
  logic       [  ENTRIES-1:0] acks_none_next;
  logic       [  ENTRIES-1:0] data_wait_next;
  logic       [  ENTRIES-1:0] buf_held_next;
  logic       [  ENTRIES-1:0] free_pend_next;
  logic       [  ENTRIES-1:0] has_way_next;
  logic       [  ENTRIES-1:0] amap_wait_next;
  logic       [  ENTRIES-1:0] next_wait_next;
  logic       [  ENTRIES-1:0] update_sent_next;
  logic       [  ENTRIES-1:0] update_wait_next;
  logic       [  ENTRIES-1:0] dir_clean_next;
  logic       [  ENTRIES-1:0] side_next;
  logic       [  ENTRIES-1:0] home_next;

  // Requests of every entry for each pick
  logic       [  ENTRIES-1:0] want_reserve;
  logic       [  ENTRIES-1:0] want_buffer;
  logic       [  ENTRIES-1:0] want_cancel;
  logic       [  ENTRIES-1:0] want_sock_read;
  logic       [  ENTRIES-1:0] want_sock_write;
  logic       [  ENTRIES-1:0] want_side;
  logic       [  ENTRIES-1:0] want_rsp;
  logic       [  ENTRIES-1:0] want_fwd;
  logic       [  ENTRIES-1:0] want_snp;
  logic       [  ENTRIES-1:0] want_free;
  logic       [  ENTRIES-1:0] want_release;
  logic       [  ENTRIES-1:0] want_decide;
  logic       [  ENTRIES-1:0] want_evict;

  // Next requests of the launched picks
  logic       [  ENTRIES-1:0] want_sock_next;
  logic       [  ENTRIES-1:0] want_sock_write_next;
  logic       [  ENTRIES-1:0] want_snp_next;

  // Entry chain and phase
  modport chain(
      output valid,
      output phase,
      output linked,
      output tail,
      output next_valid,
      output next,
      output dir_wait,
      output host,
      output valid_next,
      output phase_next,
      output dir_wait_next,
      output next_valid_next,
      output next_wait_next,
      input snoop_behind
  );

  // Entry request and line fields
  modport fields(
      output kind,
      output req_node,
      output req_txn,
      output snp_tag,
      output amap_wait,
      output refused,
      output state,
      output state_known,
      output has_way,
      output way,
      output unknown,
      output applied,
      output own_answer,
      output update_sent,
      output dir_clean,
      output alloc_op,
      output snoop_behind,
      output side,
      output snoop_behind_next,
      output has_way_next,
      output amap_wait_next,
      output update_sent_next,
      output update_wait_next,
      output dir_clean_next,
      output side_next,
      output home_next
  );

  // Entry work fields
  modport pending(
      output buffer,
      output buf_held,
      output need_reserve,
      output has_reserve,
      output cancel_pend,
      output need_buffer,
      output sock_pend,
      output sock_wait,
      output sock_op,
      output rsp_pend,
      output rsp_data,
      output rsp_stale,
      output rsp_op,
      output ack_cnt,
      output fwd_pend,
      output fwd_op,
      output fwd_dst,
      output to_home,
      output inv_mask,
      output acks_wait,
      output data_wait,
      output snp_pend,
      output snp_state,
      output free_pend,
      output pass_data,
      output need_reserve_next,
      output need_buffer_next,
      output cancel_pend_next,
      output sock_pend_next,
      output sock_pend_kept,
      output sock_wait_next,
      output sock_write_next,
      output sock_read_next,
      output rsp_pend_next,
      output rsp_early_next,
      output rsp_data_next,
      output fwd_pend_next,
      output spare_next,
      output inv_any_next,
      output snp_pend_next,
      output acks_none_next,
      output data_wait_next,
      output buf_held_next,
      output free_pend_next,
      input kind
  );

  // Request flops
  modport want(
      input valid_next,
      input phase_next,
      input dir_wait_next,
      input next_valid_next,
      input need_reserve_next,
      input need_buffer_next,
      input cancel_pend_next,
      input sock_pend_next,
      input sock_pend_kept,
      input sock_wait_next,
      input sock_write_next,
      input sock_read_next,
      input snoop_behind_next,
      input rsp_pend_next,
      input rsp_early_next,
      input rsp_data_next,
      input fwd_pend_next,
      input spare_next,
      input inv_any_next,
      input snp_pend_next,
      input acks_none_next,
      input data_wait_next,
      input buf_held_next,
      input free_pend_next,
      input has_way_next,
      input amap_wait_next,
      input next_wait_next,
      input update_sent_next,
      input update_wait_next,
      input dir_clean_next,
      input side_next,
      input home_next,
      output want_reserve,
      output want_buffer,
      output want_cancel,
      output want_sock_read,
      output want_sock_write,
      output want_side,
      output want_rsp,
      output want_fwd,
      output want_snp,
      output want_free,
      output want_release,
      output want_decide,
      output want_evict,
      output want_sock_next,
      output want_sock_write_next,
      output want_snp_next
  );

  modport intake(
      input valid,
      input phase,
      input kind,
      input req_node,
      input buf_held,
      input linked,
      input tail,
      input next_valid,
      input state,
      input has_way,
      input way,
      input dir_clean,
      input dir_wait,
      input alloc_op,
      input update_sent,
      output lines
  );

  modport work(
      input valid,
      input phase,
      input kind,
      input req_node,
      input req_txn,
      input snp_tag,
      input buffer,
      input buf_held,
      input amap_wait,
      input refused,
      input linked,
      input tail,
      input next_valid,
      input next,
      input state,
      input state_known,
      input has_way,
      input way,
      input unknown,
      input applied,
      input own_answer,
      input update_sent,
      input dir_clean,
      input dir_wait,
      input alloc_op,
      input need_reserve,
      input has_reserve,
      input cancel_pend,
      input need_buffer,
      input sock_pend,
      input sock_wait,
      input sock_op,
      input rsp_pend,
      input rsp_data,
      input rsp_stale,
      input rsp_op,
      input ack_cnt,
      input fwd_pend,
      input fwd_op,
      input fwd_dst,
      input to_home,
      input inv_mask,
      input acks_wait,
      input data_wait,
      input snp_pend,
      input snp_state,
      input free_pend,
      input snoop_behind,
      input side,
      input host,
      input pass_data,
      input lines,
      input want_reserve,
      input want_buffer,
      input want_cancel,
      input want_sock_read,
      input want_sock_write,
      input want_side,
      input want_rsp,
      input want_fwd,
      input want_snp,
      input want_free,
      input want_release,
      input want_decide,
      input want_evict,
      input want_sock_next,
      input want_sock_write_next,
      input want_snp_next
  );

endinterface
