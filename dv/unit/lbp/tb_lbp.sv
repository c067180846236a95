// Line buffer pool unit test

module tb_lbp;
  import bnc_pkg::*;

  localparam int unsigned ENTRIES = 64;
  localparam int unsigned CLIENTS = 6;
  // Class minimums as the specification gives them: an eighth of the pool
  // each for RRT and HT, plus the write stocks of the link agent (4, in RRT)
  // and of the packet layer (6, in HT and UC_TGT), one buffer per socket REQ
  // credit (8) for UC, an eighth less 4 for ISE, and 3 uncached reads. Two buffers per client stash and the buffers held at the two
  // fabric ports (a thirty-second of the pool each) are kept out of the
  // shared remainder.
  localparam int unsigned MIN_RRT = ENTRIES / 8 + 4;
  localparam int unsigned MIN_HT = ENTRIES / 8 + 6;
  localparam int unsigned MIN_ISE = ENTRIES / 8 - 4;
  localparam int unsigned MIN_UC = 8;
  localparam int unsigned MIN_UC_RD = 3;
  localparam int unsigned MIN_UC_TGT = 6;
  localparam int unsigned HELD = 2 * CLIENTS + 2 * (ENTRIES / 32);
  localparam int unsigned SHARED = ENTRIES - MIN_RRT - MIN_HT - MIN_ISE - MIN_UC - MIN_UC_RD
      - MIN_UC_TGT - HELD;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  bnc_lb_ctl_if ctl[CLIENTS] ();
  bnc_lb_wr_if wr[3] ();
  bnc_lb_rd_if rd[3] ();

  bnc_lbp #(
      .LB_ENTRIES(ENTRIES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_rst_n(rst_n),
      .sla(ctl[0]),
      .rrt(ctl[1]),
      .ht(ctl[2]),
      .ise(ctl[3]),
      .ucm(ctl[4]),
      .fpl(ctl[5]),
      .wr_sla(wr[0]),
      .wr_fab0(wr[1]),
      .wr_fab1(wr[2]),
      .rd_sla(rd[0]),
      .rd_fab0(rd[1]),
      .rd_fab1(rd[2])
  );

  // Flat copies of the interface signals for the test code
  logic [CLIENTS-1:0] reserve_valid;
  lb_class_e reserve_class[CLIENTS];
  logic [CLIENTS-1:0] reserve_grant;
  logic [CLIENTS-1:0] alloc_valid;
  logic [CLIENTS-1:0] alloc_grant;
  lb_id_t alloc_id[CLIENTS];
  logic [CLIENTS-1:0] free_valid;
  lb_id_t free_id[CLIENTS];
  lb_class_e free_class[CLIENTS];
  logic [CLIENTS-1:0] cancel_valid;
  lb_class_e cancel_class[CLIENTS];

  for (genvar i = 0; i < CLIENTS; i++) begin : g_ctl
    assign ctl[i].reserve_valid = reserve_valid[i];
    assign ctl[i].reserve_class = reserve_class[i];
    assign reserve_grant[i] = ctl[i].reserve_grant;
    assign ctl[i].alloc_valid = alloc_valid[i];
    assign ctl[i].alloc_class = reserve_class[i];
    assign alloc_grant[i] = ctl[i].alloc_grant;
    assign alloc_id[i] = ctl[i].alloc_id;
    assign ctl[i].free_valid = free_valid[i];
    assign ctl[i].free_class = free_class[i];
    assign ctl[i].free_id = free_id[i];
    assign ctl[i].cancel_valid = cancel_valid[i];
    assign ctl[i].cancel_class = cancel_class[i];
  end

  logic [2:0] wr_valid;
  logic [2:0] wr_ready;
  lb_id_t wr_id[3];
  logic wr_beat[3];
  beat_t wr_data[3];
  logic [2:0] wr_poison;
  logic [2:0] rd_req_valid;
  logic [2:0] rd_req_ready;
  lb_id_t rd_req_id[3];
  logic rd_req_beat[3];
  logic [2:0] rd_rsp_valid;
  logic [2:0] rd_rsp_ready;
  beat_t rd_rsp_data[3];
  logic [2:0] rd_rsp_poison;

  for (genvar p = 0; p < 3; p++) begin : g_port
    assign wr[p].valid = wr_valid[p];
    assign wr[p].id = wr_id[p];
    assign wr[p].beat = wr_beat[p];
    assign wr[p].data = wr_data[p];
    assign wr[p].poison = wr_poison[p];
    assign wr_ready[p] = wr[p].ready;
    assign rd[p].req_valid = rd_req_valid[p];
    assign rd[p].req_id = rd_req_id[p];
    assign rd[p].req_beat = rd_req_beat[p];
    assign rd[p].rsp_ready = rd_rsp_ready[p];
    assign rd_req_ready[p] = rd[p].req_ready;
    assign rd_rsp_valid[p] = rd[p].rsp_valid;
    assign rd_rsp_data[p] = rd[p].rsp_data;
    assign rd_rsp_poison[p] = rd[p].rsp_poison;
  end

  string test_name = "tb_lbp";
  int unsigned errors = 0;

  initial void'($value$plusargs("test=%s", test_name));
  int unsigned cycles = 0;
  int unsigned last_progress = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles - last_progress > 2000) begin
      $display("FAIL %s: watchdog, no progress since cycle %0d", test_name, last_progress);
      $fatal(1);
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycles);
      $fatal(1);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("  mismatch at cycle %0d: %s", cycles, what);
    end
  endtask

  // Reference state
  bit in_use[ENTRIES];
  int owner[ENTRIES];
  beat_t model_data[ENTRIES][2];
  bit model_poison[ENTRIES][2];
  int reservations[CLIENTS];
  int writer_queue[3][$];
  int reader_queue[3][$];
  int pending_read[3][$];
  int beats_written = 0;
  int beats_read = 0;
  int buffers_freed = 0;
  bit traffic_on = 0;
  int wr_beat_next[3];
  int rd_beat_next[3];

  function automatic beat_t random_beat();
    beat_t value;
    for (int w = 0; w < BEAT_W / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  // Control clients: reserve, allocate, and free what the readers finished
  int free_pending[CLIENTS][$];
  logic [63:0] alloc_list[$];

  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      for (int i = 0; i < CLIENTS; i++) begin
        reserve_valid[i] = (reservations[i] < 12) && ($urandom_range(0, 3) == 0);
        alloc_valid[i] = (reservations[i] > 0) && ($urandom_range(0, 1) == 0);
        free_valid[i] = (free_pending[i].size() > 0);
        if (free_valid[i]) free_id[i] = lb_id_t'(free_pending[i][0]);
        free_class[i] = reserve_class[i];
        cancel_valid[i] = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      for (int i = 0; i < CLIENTS; i++) begin
        if (reserve_grant[i]) reservations[i]++;
        if (alloc_valid[i] && alloc_grant[i]) begin
          int id;
          id = int'(alloc_id[i]);
          check(id < ENTRIES, $sformatf("ID %0d out of range", id));
          check(!in_use[id], $sformatf("ID %0d handed out twice", id));
          in_use[id] = 1;
          owner[id] = i;
          reservations[i]--;
          writer_queue[i % 3].push_back(id);
          last_progress = cycles;
        end
        if (free_valid[i]) begin
          int id;
          id = free_pending[i].pop_front();
          in_use[id] = 0;
          buffers_freed++;
        end
      end
    end
  end

  // Writers put both beats of each buffer
  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      for (int p = 0; p < 3; p++) begin
        wr_valid[p] = (writer_queue[p].size() > 0) && ($urandom_range(0, 7) != 0);
        if (wr_valid[p]) begin
          wr_id[p] = lb_id_t'(writer_queue[p][0]);
          wr_beat[p] = wr_beat_next[p][0];
          wr_data[p] = random_beat();
          wr_poison[p] = ($urandom_range(0, 15) == 0);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      for (int p = 0; p < 3; p++) begin
        if (wr_valid[p] && wr_ready[p]) begin
          int id;
          id = int'(wr_id[p]);
          model_data[id][wr_beat[p]] = wr_data[p];
          model_poison[id][wr_beat[p]] = wr_poison[p];
          beats_written++;
          if (wr_beat_next[p] == 1) begin
            void'(writer_queue[p].pop_front());
            reader_queue[$urandom_range(0, 2)].push_back(id);
            wr_beat_next[p] = 0;
          end else begin
            wr_beat_next[p] = 1;
          end
        end
      end
    end
  end

  // Readers fetch both beats and check them against the model
  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      for (int p = 0; p < 3; p++) begin
        rd_req_valid[p] = (reader_queue[p].size() > 0) && ($urandom_range(0, 7) != 0);
        if (rd_req_valid[p]) begin
          rd_req_id[p] = lb_id_t'(reader_queue[p][0]);
          rd_req_beat[p] = rd_beat_next[p][0];
        end
        rd_rsp_ready[p] = ($urandom_range(0, 5) != 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      for (int p = 0; p < 3; p++) begin
        if (rd_rsp_valid[p] && rd_rsp_ready[p]) begin
          int id;
          int beat;
          check(pending_read[p].size() > 0, $sformatf("read port %0d answered unasked", p));
          id = pending_read[p][0] >> 1;
          beat = pending_read[p][0] & 1;
          void'(pending_read[p].pop_front());
          check(rd_rsp_data[p] == model_data[id][beat],
                $sformatf("port %0d buffer %0d beat %0d data", p, id, beat));
          check(rd_rsp_poison[p] == model_poison[id][beat],
                $sformatf("port %0d buffer %0d beat %0d poison", p, id, beat));
          beats_read++;
          last_progress = cycles;
          if (beat == 1) free_pending[owner[id]].push_back(id);
        end
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          pending_read[p].push_back((int'(rd_req_id[p]) << 1) | int'(rd_req_beat[p]));
          if (rd_beat_next[p] == 1) begin
            void'(reader_queue[p].pop_front());
            rd_beat_next[p] = 0;
          end else begin
            rd_beat_next[p] = 1;
          end
        end
      end
    end
  end

  task automatic idle_all();
    reserve_valid = '0;
    alloc_valid = '0;
    free_valid = '0;
    cancel_valid = '0;
    wr_valid = '0;
    rd_req_valid = '0;
    rd_rsp_ready = '1;
    for (int i = 0; i < CLIENTS; i++) begin
      reserve_class[i] = lb_class_e'(i % LB_CLASSES);
      free_class[i] = lb_class_e'(i % LB_CLASSES);
      cancel_class[i] = lb_class_e'(i % LB_CLASSES);
      free_id[i] = '0;
    end
    for (int p = 0; p < 3; p++) begin
      wr_id[p] = '0;
      wr_beat[p] = 0;
      wr_data[p] = '0;
      rd_req_id[p] = '0;
      rd_req_beat[p] = 0;
    end
    wr_poison = '0;
  endtask

  // Ask every cycle on client i until refused. The grant seen at a falling
  // edge answers the request taken at the rising edge before it.
  task automatic reserve_until_refused(input int i, output int granted);
    granted = 0;
    @(negedge clk);
    reserve_valid[i] = 1;
    forever begin
      @(negedge clk);
      if (!reserve_grant[i]) break;
      granted++;
    end
    reserve_valid[i] = 0;
  endtask

  // Hold the requests of the clients in who for a number of cycles and count
  // the grants of each, checking that a class gets at most one per cycle
  int hold_got[CLIENTS];

  task automatic hold_requests(input logic [CLIENTS-1:0] who, input int count);
    for (int i = 0; i < CLIENTS; i++) hold_got[i] = 0;
    @(negedge clk);
    reserve_valid = who;
    repeat (count) begin
      int per_class[LB_CLASSES];
      @(negedge clk);
      for (int c = 0; c < LB_CLASSES; c++) per_class[c] = 0;
      for (int i = 0; i < CLIENTS; i++) begin
        if (reserve_grant[i]) begin
          check(who[i], $sformatf("client %0d granted without a request", i));
          hold_got[i]++;
          per_class[int'(reserve_class[i])]++;
        end
      end
      for (int c = 0; c < LB_CLASSES; c++) begin
        check(per_class[c] <= 1, $sformatf("class %0d granted %0d in one cycle", c, per_class[c]));
      end
    end
    reserve_valid = '0;
  endtask

  task automatic cancel_many(input int i, input int count);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      cancel_valid[i] = 1;
    end
    @(negedge clk);
    cancel_valid[i] = 0;
  endtask

  initial begin
    int granted0;
    int granted1;
    int start_cycle;
    int start_beats;
    void'($urandom(7));
    idle_all();
    repeat (4) @(posedge clk);
    rst_n = 1;

    $display("tb_lbp: class minimums hold against a greedy class");
    reserve_until_refused(1, granted0);
    check(granted0 == MIN_HT + SHARED, $sformatf("greedy class got %0d", granted0));
    reserve_until_refused(2, granted1);
    check(granted1 == MIN_ISE, $sformatf("second class got %0d", granted1));
    cancel_many(1, granted0);
    cancel_many(2, granted1);
    reserve_until_refused(3, granted1);
    check(granted1 == MIN_UC + SHARED, $sformatf("after cancel got %0d", granted1));

    $display("tb_lbp: uncached reads keep their minimum while uncached writes hold the rest");
    reserve_until_refused(4, granted0);
    check(granted0 == MIN_UC_RD, $sformatf("uncached reads got %0d", granted0));
    cancel_many(4, granted0);

    $display("tb_lbp: received uncached writes keep their minimum while sent writes hold the rest");
    reserve_until_refused(5, granted0);
    check(granted0 == MIN_UC_TGT, $sformatf("received uncached writes got %0d", granted0));
    cancel_many(5, granted0);
    cancel_many(3, granted1);

    $display("tb_lbp: two clients of one class take its grants in turn beside another class");
    // Lend client 5 to the RRT class, since it carries the last class
    reserve_class[5] = LB_CLS_RRT;
    cancel_class[5] = LB_CLS_RRT;
    hold_requests(CLIENTS'(6'b100011), 8);
    check(hold_got[0] == 4 && hold_got[5] == 4,
          $sformatf("RRT class clients got %0d and %0d of 8", hold_got[0], hold_got[5]));
    check(hold_got[1] == 8, $sformatf("HT class beside them got %0d of 8", hold_got[1]));
    granted0 = hold_got[0];
    granted1 = hold_got[5];
    cancel_many(0, granted0);
    cancel_many(5, granted1);
    cancel_many(1, 8);
    reserve_class[5] = lb_class_e'(5 % LB_CLASSES);
    cancel_class[5] = lb_class_e'(5 % LB_CLASSES);

    $display("tb_lbp: two classes ask for the last shared buffer in one cycle");
    begin
      int greedy;
      int second;
      reserve_until_refused(1, greedy);
      check(greedy == MIN_HT + SHARED, $sformatf("greedy class got %0d", greedy));
      reserve_until_refused(2, second);
      check(second == MIN_ISE, $sformatf("second class got %0d", second));
      cancel_many(1, 1);
      repeat (2) @(negedge clk);
      hold_requests(CLIENTS'(6'b000110), 4);
      check(hold_got[1] + hold_got[2] == 1,
            $sformatf("last shared buffer granted %0d times", hold_got[1] + hold_got[2]));
      cancel_many(1, greedy - 1 + hold_got[1]);
      cancel_many(2, second + hold_got[2]);
    end

    $display("tb_lbp: every class full, then every reservation allocated");
    begin
      int held[LB_CLASSES];
      int got;
      int total;
      total = 0;
      for (int c = 0; c < LB_CLASSES; c++) begin
        reserve_until_refused(c, held[c]);
        total += held[c];
      end
      check(total == ENTRIES - HELD, $sformatf("pool reserved %0d", total));
      for (int c = 0; c < LB_CLASSES; c++) begin
        got = 0;
        for (int n = 0; n < held[c]; n++) begin
          int waited;
          waited = 0;
          @(negedge clk);
          alloc_valid[c] = 1;
          @(posedge clk);
          #0;
          while (!alloc_grant[c] && waited < 8) begin
            waited++;
            @(posedge clk);
            #0;
          end
          if (alloc_grant[c]) begin
            got++;
            alloc_list.push_back({c, int'(alloc_id[c])});
          end
          @(negedge clk);
          alloc_valid[c] = 0;
        end
        check(got == held[c], $sformatf("class %0d allocated %0d of %0d", c, got, held[c]));
      end
      // Free everything again
      while (alloc_list.size() > 0) begin
        logic [63:0] entry;
        entry = alloc_list.pop_front();
        @(negedge clk);
        free_valid[entry[63:32]] = 1;
        free_id[entry[63:32]] = lb_id_t'(entry[31:0]);
        @(negedge clk);
        free_valid = '0;
      end
    end

    $display("tb_lbp: random traffic on every port for %0d cycles", RANDOM_CYCLES);
    traffic_on = 1;
    last_progress = cycles;
    start_cycle = cycles;
    start_beats = beats_written;
    repeat (RANDOM_CYCLES) @(posedge clk);
    $display("tb_lbp: %0d beats written, %0d read, %0d buffers freed, %0.2f writes per cycle",
             beats_written, beats_read, buffers_freed,
             real'(beats_written - start_beats) / real'(cycles - start_cycle));
    check(beats_read > 10000, "too little traffic");

    $display("tb_lbp: reset in mid-traffic, then an allocation in the first cycle");
    rst_n = 0;
    traffic_on = 0;
    @(negedge clk);
    idle_all();
    reserve_valid[0] = 1;
    wr_valid = '1;
    rd_req_valid = '1;
    @(posedge clk);
    #0;
    check(reserve_grant == '0 && wr_ready == '0 && rd_req_ready == '0 && alloc_grant == '0,
          "pool accepts a transfer in reset");
    @(negedge clk);
    idle_all();
    @(posedge clk);
    rst_n = 1;
    reserve_valid[0] = 1;
    @(negedge clk);
    @(negedge clk);
    check(reserve_grant[0], "reserve in the first cycle after reset, granted in the next");
    reserve_valid[0] = 0;

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
