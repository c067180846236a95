// Home tracker entry table view

interface bnc_ht_entry_if
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
);

  logic       [  ENTRIES-1:0] valid;
  ht_phase_e                  phase        [ENTRIES];
  ht_kind_e                   kind         [ENTRIES];
  node_t                      req_node     [ENTRIES];
  txn_t                       req_txn      [ENTRIES];
  sl_tag_t                    snp_tag      [ENTRIES];
  lb_id_t                     buffer       [ENTRIES];
  logic       [  ENTRIES-1:0] buf_held;
  logic       [  ENTRIES-1:0] amap_wait;
  logic       [  ENTRIES-1:0] refused;
  logic       [  ENTRIES-1:0] linked;
  logic       [  ENTRIES-1:0] tail;
  logic       [  ENTRIES-1:0] next_valid;
  logic       [   IndexW-1:0] next         [ENTRIES];
  exd_state_t                 state        [ENTRIES];
  logic       [  ENTRIES-1:0] state_known;
  logic       [  ENTRIES-1:0] has_way;
  logic       [DIR_WAY_W-1:0] way          [ENTRIES];
  logic       [  ENTRIES-1:0] unknown;
  logic       [  ENTRIES-1:0] applied;
  logic       [  ENTRIES-1:0] own_answer;
  logic       [  ENTRIES-1:0] update_sent;
  logic       [  ENTRIES-1:0] update_wait;
  logic       [  ENTRIES-1:0] next_wait;
  logic       [  ENTRIES-1:0] dir_clean;
  logic       [  ENTRIES-1:0] dir_wait;
  logic       [  ENTRIES-1:0] alloc_op;
  logic       [  ENTRIES-1:0] need_reserve;
  logic       [  ENTRIES-1:0] has_reserve;
  logic       [  ENTRIES-1:0] cancel_pend;
  logic       [  ENTRIES-1:0] need_buffer;
  logic       [  ENTRIES-1:0] spare;
  logic       [  ENTRIES-1:0] sock_pend;
  logic       [  ENTRIES-1:0] sock_wait;
  sl_op_e                     sock_op      [ENTRIES];
  logic       [  ENTRIES-1:0] rsp_pend;
  logic       [  ENTRIES-1:0] rsp_early;
  logic       [  ENTRIES-1:0] rsp_data;
  logic       [  ENTRIES-1:0] rsp_stale;
  fab_op_e                    rsp_op       [ENTRIES];
  ack_cnt_t                   ack_cnt      [ENTRIES];
  logic       [  ENTRIES-1:0] fwd_pend;
  fab_op_e                    fwd_op       [ENTRIES];
  node_t                      fwd_dst      [ENTRIES];
  logic       [  ENTRIES-1:0] to_home;
  node_mask_t                 inv_mask     [ENTRIES];
  ack_cnt_t                   acks_wait    [ENTRIES];
  logic       [  ENTRIES-1:0] data_wait;
  logic       [  ENTRIES-1:0] snp_pend;
  mesi_e                      snp_state    [ENTRIES];
  logic       [  ENTRIES-1:0] free_pend;
  logic       [  ENTRIES-1:0] snoop_behind;
  logic       [  ENTRIES-1:0] side;
  logic       [   IndexW-1:0] host         [ENTRIES];
  logic       [  ENTRIES-1:0] pass_data;
  line_addr_t [  ENTRIES-1:0] lines;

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
      output next_wait,
      input snoop_behind
  );

  // Entry fields
  modport fields(
      output kind,
      output req_node,
      output req_txn,
      output snp_tag,
      output buffer,
      output buf_held,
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
      output update_wait,
      output dir_clean,
      output alloc_op,
      output need_reserve,
      output has_reserve,
      output cancel_pend,
      output need_buffer,
      output spare,
      output sock_pend,
      output sock_wait,
      output sock_op,
      output rsp_pend,
      output rsp_early,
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
      output snoop_behind,
      output side,
      output pass_data
  );

  modport intake(
      input valid,
      input phase,
      input kind,
      input req_node,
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
      input update_wait,
      input next_wait,
      input dir_clean,
      input dir_wait,
      input alloc_op,
      input need_reserve,
      input has_reserve,
      input cancel_pend,
      input need_buffer,
      input spare,
      input sock_pend,
      input sock_wait,
      input sock_op,
      input rsp_pend,
      input rsp_early,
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
      input lines
  );

endinterface
