// Socket link agent tests of the tracker completion inputs

// Count the completion jobs of a stand-in tracker that carry data
function automatic int data_jobs(input int unit);
  int count;
  count = 0;
  if (unit == 0) begin
    foreach (rrt_jobs[index])
      if (rrt_jobs[index].opcode inside {SL_RD_SHARED, SL_RD_OWN}) count++;
  end else begin
    foreach (ucm_jobs[index]) if (ucm_jobs[index].opcode == SL_UC_RD) count++;
  end
  return count;
endfunction

// Run a case of this file, and return 0 for a name it does not know
task automatic run_cmp_case(input string name, output bit known);
  int others[4];
  sl_op_e kinds[4] = '{SL_WB_MTOI, SL_EVICT, SL_UC_WR, SL_INT_MSG};
  int tag;
  known = 1;
  case (name)
    "sla_cmp_data_room": begin
      start(59);

      // Fill both data input queues, and the data path behind them, while
      // the socket returns no DAT credit. The stand-in trackers then keep
      // their completions with data.
      hold_dat_credit = 1;
      for (int read = 0; read < 64 && (data_jobs(0) == 0 || rrt_cmp.data_room); read++) begin
        sock_send_request(SL_RD_SHARED, region_addr(RegionRemote, 2000 + read), tag);
        wait_cycles(10);
      end
      for (int read = 0; read < 16 && (data_jobs(1) == 0 || ucm_cmp.data_room); read++) begin
        sock_send_request(SL_UC_RD, region_addr(RegionUncached, 40 + read), tag);
        wait_cycles(10);
      end
      wait_cycles(40);
      $display("  data room %0d and %0d, %0d and %0d completions with data kept",
               rrt_cmp.data_room, ucm_cmp.data_room, data_jobs(0), data_jobs(1));
      if (rrt_cmp.data_room || ucm_cmp.data_room) fail("data room reported with full data queues");
      if (data_jobs(0) == 0 || data_jobs(1) == 0)
        fail("no completion with data waits at a stand-in tracker");

      // Requests completed by their Cmp alone still complete
      foreach (kinds[other]) begin
        sock_send_request(kinds[other], region_addr(
                          (other < 2) ? RegionRemote : RegionUncached, 2010 + other), others[other]);
      end
      wait_cycles(120);
      foreach (others[other]) begin
        if (sock_req[others[other]].active)
          fail($sformatf("%s not completed while the data queues are full", kinds[other].name()));
      end
      $display("  WbMtoI, Evict, UcWr and IntMsg completed with the data queues full");

      // Room comes back with DAT credit
      hold_dat_credit = 0;
      drain("completions with data after DAT credit returns");
      check_pool();
    end

    default: known = 0;
  endcase
endtask
