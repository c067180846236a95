// Home tracker events between the intake, the work stage and the entry table

interface bnc_ht_event_if
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
);

  // New lines, directory port and answers
  logic                       victim_push;
  // Queue room and the free eviction entry flag are read only by the
  // tracker checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       victim_in_ready;
  logic                       evict_free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       victim_take;
  logic       [  ENTRIES-1:0] res_block;
  logic       [   IndexW-1:0] op_index;
  logic                       op_take;
  logic                       res_snoop;
  logic                       snp_held;
  logic                       cam_snoop;
  logic                       cam_take;
  logic       [   IndexW-1:0] cam_index;
  logic                       cam_alloc;
  logic                       cam_read;
  ht_kind_e                   cam_kind;
  // The table keeps only the requester fields of the packet
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_t                       req_pkt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       evict_claim;
  logic       [   IndexW-1:0] evict_index;
  logic                       res_valid;
  logic                       res_victim;
  logic       [   IndexW-1:0] res_index;
  logic       [  ENTRIES-1:0] res_tail_vec;
  logic                       res_tail_found;
  logic       [  ENTRIES-1:0] res_head_vec;
  logic                       res_head_found;
  logic       [   IndexW-1:0] res_head;
  logic                       res_chain;
  logic       [  ENTRIES-1:0] res_active_vec;
  logic                       res_insert;
  logic       [  ENTRIES-1:0] res_link_vec;
  logic                       lnk_valid;
  logic                       lnk_victim;
  logic       [   IndexW-1:0] lnk_index;
  logic       [  ENTRIES-1:0] lnk_match;
  logic                       lnk_insert;
  logic                       lnk_tail_found;
  logic                       lnk_chain;
  logic                       lnk_head_found;
  logic       [   IndexW-1:0] lnk_head;
  logic                       check_valid;
  logic       [   IndexW-1:0] check_index;
  logic                       check_bad;
  logic                       rsp_mine;
  logic       [   IndexW-1:0] rsp_index;
  logic                       rsp_gain;
  logic                       rsp_head;
  logic                       rsp_alloc_op;
  logic                       rsp_applied;
  logic                       update_done;
  logic                       rsp_new;
  ht_kind_e                   rsp_kind;
  node_t                      rsp_req_node;
  logic                       decide_block;
  logic                       dir_hit;
  exd_state_t                 dir_state;
  logic                       dir_unknown;
  logic       [DIR_WAY_W-1:0] dir_way;
  sl_tag_t                    snp_tag;
  exd_state_t                 victim_state;

  // Decisions, output picks and responses
  logic                       bypass;
  logic                       decide_valid;
  logic       [   IndexW-1:0] decide_index;
  exd_state_t                 decide_state;
  logic                       decide_unknown;
  ht_plan_t                   plan;
  logic       [  ENTRIES-1:0] work_done;
  logic       [  ENTRIES-1:0] drop_write;
  logic       [  ENTRIES-1:0] evict_self;
  logic                       reserve_valid;
  logic       [   IndexW-1:0] reserve_index;
  logic                       buffer_valid;
  logic       [   IndexW-1:0] buffer_index;
  logic                       free_valid;
  logic       [   IndexW-1:0] free_index;
  logic                       cancel_valid;
  logic       [   IndexW-1:0] cancel_index;
  logic                       sock_valid;
  logic       [   IndexW-1:0] sock_index;
  logic                       snp_valid;
  logic       [   IndexW-1:0] snp_index;
  logic                       rsp_valid;
  logic       [   IndexW-1:0] rsp_pick;
  logic                       fwd_valid;
  logic       [   IndexW-1:0] fwd_pick;
  logic                       fwd_inv;
  node_mask_t                 fwd_mask;
  node_mask_t                 inv_onehot;
  node_t                      inv_next;
  logic                       release_valid;
  logic       [   IndexW-1:0] release_index;
  logic       [   IndexW-1:0] handover_index;
  logic                       handover;
  logic       [   IndexW-1:0] side_host;
  logic       [   IndexW-1:0] side_snoop;
  logic                       side_start;
  logic                       side_apply;
  logic       [   IndexW-1:0] side_target;
  logic                       side_cleared;
  logic       [   IndexW-1:0] home_index;
  logic                       home_ack;
  logic                       home_data;
  logic       [   IndexW-1:0] sock_rsp_index;
  logic                       sock_rsp;
  logic                       reserve_grant;
  logic                       alloc_grant;
  lb_id_t                     alloc_id;
  logic                       sock_ready;
  logic                       snp_ready;
  logic                       rsp_ready;
  logic                       fwd_ready;
  lb_id_t                     home_buffer;
  logic                       evict_release;
  logic                       write_offer;
  logic       [  ENTRIES-1:0] write_kept;

  modport intake(
      output evict_free_valid,
      output victim_push,
      output victim_in_ready,
      output victim_take,
      output res_block,
      output op_index,
      output op_take,
      output res_snoop,
      output snp_held,
      output cam_snoop,
      output cam_take,
      output cam_index,
      output cam_alloc,
      output cam_read,
      output cam_kind,
      output req_pkt,
      output evict_claim,
      output evict_index,
      output res_valid,
      output res_victim,
      output res_index,
      output res_tail_vec,
      output res_tail_found,
      output res_head_vec,
      output res_head_found,
      output res_head,
      output res_chain,
      output res_active_vec,
      output res_insert,
      output res_link_vec,
      output lnk_valid,
      output lnk_victim,
      output lnk_index,
      output lnk_match,
      output lnk_insert,
      output lnk_tail_found,
      output lnk_chain,
      output lnk_head_found,
      output lnk_head,
      output check_valid,
      output check_index,
      output check_bad,
      output rsp_mine,
      output rsp_index,
      output rsp_gain,
      output rsp_head,
      output rsp_alloc_op,
      output rsp_applied,
      output update_done,
      output rsp_new,
      output rsp_kind,
      output rsp_req_node,
      output decide_block,
      output dir_hit,
      output dir_state,
      output dir_unknown,
      output dir_way,
      output snp_tag,
      output victim_state,
      input evict_release,
      input release_valid,
      input release_index
  );

  modport work(
      output write_offer,
      output write_kept,
      output bypass,
      output decide_valid,
      output decide_index,
      output decide_state,
      output decide_unknown,
      output plan,
      output work_done,
      output drop_write,
      output evict_self,
      output reserve_valid,
      output reserve_index,
      output buffer_valid,
      output buffer_index,
      output free_valid,
      output free_index,
      output cancel_valid,
      output cancel_index,
      output sock_valid,
      output sock_index,
      output snp_valid,
      output snp_index,
      output rsp_valid,
      output rsp_pick,
      output fwd_valid,
      output fwd_pick,
      output fwd_inv,
      output fwd_mask,
      output inv_onehot,
      output inv_next,
      output release_valid,
      output release_index,
      output handover_index,
      output handover,
      output side_host,
      output side_snoop,
      output side_start,
      output side_apply,
      output side_target,
      output side_cleared,
      output home_index,
      output home_ack,
      output home_data,
      output sock_rsp_index,
      output sock_rsp,
      output reserve_grant,
      output alloc_grant,
      output alloc_id,
      output sock_ready,
      output snp_ready,
      output rsp_ready,
      output fwd_ready,
      output home_buffer,
      output evict_release,
      input res_block,
      input op_index,
      input op_take,
      input res_snoop,
      input snp_held,
      input res_valid,
      input lnk_valid,
      input rsp_mine,
      input rsp_index,
      input rsp_gain,
      input rsp_head,
      input rsp_alloc_op,
      input rsp_applied,
      input rsp_new,
      input rsp_kind,
      input rsp_req_node,
      input decide_block,
      input dir_hit,
      input dir_state,
      input dir_unknown
  );

  modport store(
      input op_index,
      input op_take,
      input cam_snoop,
      input cam_take,
      input cam_index,
      input cam_alloc,
      input cam_read,
      input cam_kind,
      input req_pkt,
      input evict_claim,
      input evict_index,
      input res_valid,
      input res_victim,
      input res_snoop,
      input res_index,
      input res_tail_found,
      input res_tail_vec,
      input res_head_found,
      input res_head,
      input res_chain,
      input res_active_vec,
      input res_insert,
      input res_link_vec,
      input lnk_valid,
      input lnk_victim,
      input lnk_index,
      input lnk_insert,
      input lnk_tail_found,
      input lnk_chain,
      input lnk_head_found,
      input lnk_head,
      input check_valid,
      input check_index,
      input check_bad,
      input rsp_mine,
      input rsp_index,
      input rsp_gain,
      input rsp_head,
      input rsp_alloc_op,
      input rsp_applied,
      input update_done,
      input dir_hit,
      input dir_state,
      input dir_unknown,
      input dir_way,
      input snp_tag,
      input victim_state,
      input bypass,
      input decide_valid,
      input decide_index,
      input decide_state,
      input decide_unknown,
      input plan,
      input work_done,
      input drop_write,
      input evict_self,
      input reserve_valid,
      input reserve_index,
      input buffer_valid,
      input buffer_index,
      input free_valid,
      input free_index,
      input cancel_valid,
      input cancel_index,
      input sock_valid,
      input sock_index,
      input snp_valid,
      input snp_index,
      input rsp_valid,
      input rsp_pick,
      input fwd_valid,
      input fwd_pick,
      input fwd_inv,
      input fwd_mask,
      input inv_onehot,
      input inv_next,
      input release_valid,
      input release_index,
      input handover_index,
      input handover,
      input side_host,
      input side_snoop,
      input side_start,
      input side_apply,
      input side_target,
      input side_cleared,
      input home_index,
      input home_ack,
      input home_data,
      input sock_rsp_index,
      input sock_rsp,
      input reserve_grant,
      input alloc_grant,
      input alloc_id,
      input sock_ready,
      input snp_ready,
      input rsp_ready,
      input fwd_ready,
      input home_buffer
  );

endinterface
