// Socket link agent dispatch cases

// Count the CompAcks the controller owes for home tracker completions
function automatic int compacks_owed();
  int owed;
  owed = 0;
  for (int tag = 0; tag < 64; tag++) owed += int'(ht_wait_ack[tag]);
  return owed;
endfunction

// A request answered by its Cmp alone behind a write whose data waits for
// DAT credit, which the controller holds back while six or more CompAcks are
// owed: an IntMsg behind a UcWr to the same node, or an Evict behind a WbMtoI
task automatic posted_behind_write(input sl_op_e write_op, input sl_op_e other_op);
  int write_tag;
  int message_tag;
  int owed_peak;
  longint began;
  logic [2:0] region;
  region = (write_op == SL_UC_WR) ? RegionUncached : RegionRemote;
  sock_depth[2] = 1;
  start(59);

  // Keep completions coming from the socket ahead of its write data, with one
  // RSP buffer freed up to 20 cycles late
  rsp_hold_max = 20;
  cmp_data_first = 1;
  check_posted_bound = 1;
  tracker_delay_max = 2;
  for (int read = 0; read < 56; read++) ht_request(SL_RD_SHARED, region_addr(RegionLocal, 2000 + read));

  // Send the two requests once six CompAcks are owed
  began = cycle;
  while (compacks_owed() < 6) begin
    @(posedge clk);
    if (cycle - began > 2000) fail("six CompAcks were never owed");
  end
  sock_send_request(write_op, region_addr(region, 2100), write_tag);
  sock_send_request(other_op, region_addr(region, 2101), message_tag);
  $display("  %s tag %0d and %s tag %0d sent at cycle %0d with %0d CompAcks owed", write_op.name(),
           write_tag, other_op.name(), message_tag, cycle, compacks_owed());

  // Watch the CompAcks owed while the write's data waits at the socket
  owed_peak = 0;
  began = cycle;
  while (sock_req[write_tag].active || sock_req[message_tag].active) begin
    @(posedge clk);
    if (!sock_req[write_tag].sent_out && compacks_owed() > owed_peak) owed_peak = compacks_owed();
    if (cycle - began > longint'(Watchdog)) fail("the write or the request behind it never completed");
  end
  if (owed_peak < 6) fail($sformatf("at most %0d CompAcks owed while the write waited", owed_peak));
  $display("  %s completed after %0d cycles with RSP credit, %s %0d after its data, %0d CompAcks owed at most",
           other_op.name(), sock_req[message_tag].wait_cycles, write_op.name(),
           sock_req[write_tag].wait_cycles, owed_peak);
  drain("request behind a write held for DAT credit");
  check_pool();
endtask
