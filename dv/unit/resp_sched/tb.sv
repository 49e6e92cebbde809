// Response scheduler testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0001;
  localparam int unsigned RANDOM_CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  logic [      ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [      ID_W-1:0] rid;
  logic [    DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic                  rd_alloc_valid;
  logic [RBUF_IDX_W-1:0] rd_alloc_idx;
  logic [      ID_W-1:0] rd_alloc_id;
  logic                  rd_alloc_err;
  logic [           7:0] rd_alloc_len;
  logic                  rd_free_valid;
  logic [RBUF_IDX_W-1:0] rd_free_idx;
  logic                  wr_alloc_valid;
  logic [ WDB_IDX_W-1:0] wr_alloc_idx;
  logic [      ID_W-1:0] wr_alloc_id;
  logic                  wr_alloc_err;
  logic                  wr_drained;
  logic [ WDB_IDX_W-1:0] wr_drained_idx;
  logic                  wr_free_valid;
  logic [ WDB_IDX_W-1:0] wr_free_idx;
  logic                  rbuf_wr_en;
  logic [RBUF_IDX_W-1:0] rbuf_wr_idx;
  logic [    DATA_W-1:0] rbuf_wr_data;
  logic                  rbuf_wr_err;
  logic                  copy_wr_en;
  logic [RBUF_IDX_W-1:0] copy_wr_idx;
  logic [    DATA_W-1:0] copy_wr_data;
  int                    copy_percent = 0;
  int                    copies = 0;
  logic                  wr_ack_valid;
  logic [ WDB_IDX_W-1:0] wr_ack_idx;
  logic                  wr_ack_err;

  plc_resp_sched dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axi_bid_o     (bid),
      .s_axi_bresp_o   (bresp),
      .s_axi_bvalid_o  (bvalid),
      .s_axi_bready_i  (bready),
      .s_axi_rid_o     (rid),
      .s_axi_rdata_o   (rdata),
      .s_axi_rresp_o   (rresp),
      .s_axi_rlast_o   (rlast),
      .s_axi_rvalid_o  (rvalid),
      .s_axi_rready_i  (rready),
      .rd_alloc_valid_i(rd_alloc_valid),
      .rd_alloc_idx_i  (rd_alloc_idx),
      .rd_alloc_id_i   (rd_alloc_id),
      .rd_alloc_err_i  (rd_alloc_err),
      .rd_alloc_len_i  (rd_alloc_len),
      .rd_free_valid_o (rd_free_valid),
      .rd_free_idx_o   (rd_free_idx),
      .wr_alloc_valid_i(wr_alloc_valid),
      .wr_alloc_idx_i  (wr_alloc_idx),
      .wr_alloc_id_i   (wr_alloc_id),
      .wr_alloc_err_i  (wr_alloc_err),
      .wr_drained_i    (wr_drained),
      .wr_drained_idx_i(wr_drained_idx),
      .wr_free_valid_o (wr_free_valid),
      .wr_free_idx_o   (wr_free_idx),
      .rbuf_wr_en_i    (rbuf_wr_en),
      .rbuf_wr_idx_i   (rbuf_wr_idx),
      .rbuf_wr_data_i  (rbuf_wr_data),
      .rbuf_wr_err_i   (rbuf_wr_err),
      .copy_wr_en_i    (copy_wr_en),
      .copy_wr_idx_i   (copy_wr_idx),
      .copy_wr_data_i  (copy_wr_data),
      .wr_ack_valid_i  (wr_ack_valid),
      .wr_ack_idx_i    (wr_ack_idx),
      .wr_ack_err_i    (wr_ack_err),
      .fail_valid_i    ('0),
      .fail_i          ('0)
  );

  // Scoreboard state
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  typedef enum int {
    FREE,
    WAITING,
    ARRIVED,
    ANSWERED
  } entry_state_e;

  // Read entries by RBUF index
  entry_state_e              rd_state         [RBUF_ENTRIES];
  bit                        rd_illegal       [RBUF_ENTRIES];
  int                        rd_len           [RBUF_ENTRIES];
  int                        rd_beats         [RBUF_ENTRIES];
  bit           [DATA_W-1:0] rd_data          [RBUF_ENTRIES];
  bit                        rd_error         [RBUF_ENTRIES];
  int                        rd_order         [     2**ID_W] [$];

  // Write entries by WDB index
  entry_state_e              wr_state         [ WDB_ENTRIES];
  bit                        wr_error         [ WDB_ENTRIES];
  int                        wr_order         [     2**ID_W] [$];

  int                        reads_done = 0;
  int                        writes_done = 0;
  int                        beats_seen = 0;
  int                        id_span = 4;

  // Stimulus knobs
  int unsigned               rready_pct = 100;
  int unsigned               bready_pct = 100;

  function automatic bit [DATA_W-1:0] random_line();
    bit [DATA_W-1:0] line;
    for (int i = 0; i < DATA_W / 32; i++) line[32*i+:32] = $urandom();
    return line;
  endfunction

  // Check every R beat against the head of its ID
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      beats_seen++;
      if (rd_order[rid].size() == 0) begin
        check(0, $sformatf("R beat for ID %0d with nothing outstanding", rid));
      end else begin
        automatic int idx = rd_order[rid][0];
        automatic bit expect_last;
        expect_last = rd_illegal[idx] ? rd_beats[idx] == rd_len[idx] : 1'b1;
        check(rd_illegal[idx] || rd_state[idx] == ARRIVED, $sformatf(
              "R for entry %0d before its data", idx));
        check(rdata == (rd_illegal[idx] ? '0 : rd_data[idx]), $sformatf(
              "R data of entry %0d ID %0d", idx, rid));
        check(rresp == ((rd_illegal[idx] || rd_error[idx]) ? RESP_SLVERR : RESP_OKAY), $sformatf(
              "R resp of entry %0d", idx));
        check(rlast == expect_last, $sformatf("R last of entry %0d beat %0d", idx, rd_beats[idx]));
        rd_beats[idx]++;
        if (expect_last) begin
          void'(rd_order[rid].pop_front());
          rd_state[idx] = ANSWERED;
          reads_done++;
        end
      end
    end
  end

  // Check every B against the head of its ID
  logic                 b_fired;
  logic [WDB_IDX_W-1:0] b_fired_idx;

  always @(posedge clk) begin
    b_fired <= 1'b0;
    if (rst_n && bvalid && bready) begin
      if (wr_order[bid].size() == 0) begin
        check(0, $sformatf("B for ID %0d with nothing outstanding", bid));
      end else begin
        automatic int idx = wr_order[bid].pop_front();
        check(wr_state[idx] == ARRIVED, $sformatf("B for entry %0d before its ack", idx));
        check(bresp == (wr_error[idx] ? RESP_SLVERR : RESP_OKAY), $sformatf(
              "B resp of entry %0d", idx));
        wr_state[idx] = ANSWERED;
        writes_done++;
        b_fired <= 1'b1;
        b_fired_idx <= WDB_IDX_W'(idx);
      end
    end
  end

  // Check buffer returns
  always @(posedge clk) begin
    if (rst_n && rd_free_valid) begin
      check(rd_state[rd_free_idx] == ANSWERED, $sformatf("RBUF entry %0d freed early", rd_free_idx
            ));
      rd_state[rd_free_idx] = FREE;
    end
    if (rst_n && wr_free_valid) begin
      check(wr_state[wr_free_idx] == ANSWERED && b_fired && b_fired_idx == wr_free_idx, $sformatf(
            "WDB entry %0d freed out of step with its B", wr_free_idx));
      wr_state[wr_free_idx] = FREE;
    end
  end

  // Drive idle inputs
  task automatic idle_inputs();
    rd_alloc_valid = 1'b0;
    rd_alloc_idx = '0;
    rd_alloc_id = '0;
    rd_alloc_err = 1'b0;
    rd_alloc_len = '0;
    wr_alloc_valid = 1'b0;
    wr_alloc_idx = '0;
    wr_alloc_id = '0;
    wr_alloc_err = 1'b0;
    wr_drained = 1'b0;
    wr_drained_idx = '0;
    rbuf_wr_en = 1'b0;
    rbuf_wr_idx = '0;
    rbuf_wr_data = '0;
    rbuf_wr_err = 1'b0;
    copy_wr_en = 1'b0;
    copy_wr_idx = '0;
    copy_wr_data = '0;
    wr_ack_valid = 1'b0;
    wr_ack_idx = '0;
    wr_ack_err = 1'b0;
  endtask

  function automatic int free_rbuf();
    int start = $urandom_range(RBUF_ENTRIES - 1);
    for (int i = 0; i < RBUF_ENTRIES; i++) begin
      automatic int idx = (start + i) % RBUF_ENTRIES;
      if (rd_state[idx] == FREE) return idx;
    end
    return -1;
  endfunction

  function automatic int free_wdb();
    int start = $urandom_range(WDB_ENTRIES - 1);
    for (int i = 0; i < WDB_ENTRIES; i++) begin
      automatic int idx = (start + i) % WDB_ENTRIES;
      if (wr_state[idx] == FREE) return idx;
    end
    return -1;
  endfunction

  // Drive one read allocation in the current cycle
  task automatic alloc_read(input int idx, input int id, input bit illegal, input int len);
    rd_alloc_valid = 1'b1;
    rd_alloc_idx = RBUF_IDX_W'(idx);
    rd_alloc_id = ID_W'(id);
    rd_alloc_err = illegal;
    rd_alloc_len = 8'(len);
    rd_state[idx] = illegal ? ARRIVED : WAITING;
    rd_illegal[idx] = illegal;
    rd_len[idx] = len;
    rd_beats[idx] = 0;
    rd_error[idx] = illegal;
    rd_order[id].push_back(idx);
  endtask

  // Deliver a read through the near port, or a good one sometimes as a copy
  task automatic deliver_read(input int idx, input bit error);
    if (!error && $urandom_range(99) < copy_percent) begin
      copy_wr_en = 1'b1;
      copy_wr_idx = RBUF_IDX_W'(idx);
      copy_wr_data = random_line();
      rd_data[idx] = copy_wr_data;
      copies++;
    end else begin
      rbuf_wr_en = 1'b1;
      rbuf_wr_idx = RBUF_IDX_W'(idx);
      rbuf_wr_data = random_line();
      rbuf_wr_err = error;
      rd_data[idx] = rbuf_wr_data;
    end
    rd_error[idx] = error;
    rd_state[idx] = ARRIVED;
  endtask

  task automatic alloc_write(input int idx, input int id, input bit illegal);
    wr_alloc_valid = 1'b1;
    wr_alloc_idx = WDB_IDX_W'(idx);
    wr_alloc_id = ID_W'(id);
    wr_alloc_err = illegal;
    wr_state[idx] = WAITING;
    wr_error[idx] = illegal;
    wr_order[id].push_back(idx);
  endtask

  // Random ready pattern
  always @(negedge clk) begin
    rready <= $urandom_range(99) < rready_pct;
    bready <= $urandom_range(99) < bready_pct;
  end

  task automatic wait_drained(input int limit);
    int cycles = 0;
    bit empty = 0;
    while (!empty && cycles < limit) begin
      @(negedge clk);
      cycles++;
      empty = 1;
      foreach (rd_state[i]) if (rd_state[i] != FREE) empty = 0;
      foreach (wr_state[i]) if (wr_state[i] != FREE) empty = 0;
    end
    check(empty, "every entry answered and returned");
  endtask

  // Bypass latency on an idle scheduler
  task automatic test_bypass();
    int latency;
    $display("bypass: near beat to R output timing");
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      alloc_read(10 + n, 7, 1'b0, 0);
      @(negedge clk);
      idle_inputs();
      repeat (5) @(negedge clk);
      deliver_read(10 + n, n == 3);
      @(posedge clk);
      @(negedge clk);
      idle_inputs();
      check(rvalid && rdata == rd_data[10+n], $sformatf(
            "bypassed beat %0d presented one cycle after the near beat", n));
      latency = 0;
      while (!(rvalid && rready) && latency < 50) begin
        @(negedge clk);
        latency++;
      end
    end
    wait_drained(100);
  endtask

  // Illegal bursts interleaved with legal reads on one ID
  task automatic test_illegal_burst();
    $display("illegal: multi-beat SLVERR reads in ID order");
    @(negedge clk);
    alloc_read(40, 3, 1'b0, 0);
    @(negedge clk);
    idle_inputs();
    alloc_read(41, 3, 1'b1, 3);
    @(negedge clk);
    idle_inputs();
    alloc_read(42, 3, 1'b1, 0);
    @(negedge clk);
    idle_inputs();
    alloc_read(43, 5, 1'b1, 7);
    @(negedge clk);
    idle_inputs();
    alloc_read(44, 3, 1'b0, 0);
    @(negedge clk);
    idle_inputs();
    repeat (20) @(negedge clk);
    check(rd_state[41] == ARRIVED && rd_beats[41] == 0,
          "illegal read waits behind the older read of its ID");
    check(rd_state[43] == ANSWERED || rd_state[43] == FREE, "other ID answered meanwhile");
    deliver_read(44, 1'b0);
    @(negedge clk);
    idle_inputs();
    repeat (5) @(negedge clk);
    deliver_read(40, 1'b0);
    @(negedge clk);
    idle_inputs();
    wait_drained(200);
  endtask

  // B order on one ID with acks arriving in reverse
  task automatic test_b_order();
    $display("writes: B order under reversed acks and drained illegal writes");
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      idle_inputs();
      alloc_write(i, 9, i == 2);
      if (i == 2) begin
        wr_drained = 1'b1;
        wr_drained_idx = WDB_IDX_W'(i);
        wr_state[i] = ARRIVED;
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (10) @(negedge clk);
    check(!bvalid, "no B before the oldest write is acknowledged");
    for (int i = 3; i >= 0; i--) begin
      if (i == 2) continue;
      wr_ack_valid = 1'b1;
      wr_ack_idx   = WDB_IDX_W'(i);
      wr_ack_err   = i == 1;
      wr_error[i]  = i == 1;
      wr_state[i]  = ARRIVED;
      @(negedge clk);
      idle_inputs();
      repeat (3) @(negedge clk);
    end
    wait_drained(100);
  endtask

  // Random traffic with out-of-order arrivals and backpressure
  task automatic test_random();
    int waiting_reads [$];
    int waiting_writes[$];
    int waiting_drains[$];
    int new_write;
    int new_drain;
    int cycle;
    $display("random: %0d cycles of mixed traffic, some reads answered as copies",
             RANDOM_CYCLES);
    copy_percent = 40;
    for (cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      @(negedge clk);
      idle_inputs();
      new_write = -1;
      new_drain = -1;
      if (cycle % 5000 == 0) begin
        rready_pct = (cycle / 5000) % 2 == 0 ? 60 : 95;
        bready_pct = (cycle / 5000) % 3 == 0 ? 50 : 90;
        id_span = (cycle / 5000) % 2 == 0 ? 4 : 64;
        $display("  cycle %0d: %0d reads and %0d writes answered", cycle, reads_done, writes_done);
      end

      // Collect entries that became ready in the model
      foreach (rd_state[i]) begin
        if (rd_state[i] == WAITING && !(i inside {waiting_reads})) waiting_reads.push_back(i);
      end

      // Accept one request per cycle
      if ($urandom_range(99) < 60) begin
        automatic int id = $urandom_range(id_span - 1);
        if ($urandom_range(99) < 60) begin
          automatic int idx = free_rbuf();
          automatic bit illegal = $urandom_range(99) < 10;
          if (idx >= 0) alloc_read(idx, id, illegal, illegal ? $urandom_range(4) : 0);
        end else begin
          automatic int idx = free_wdb();
          automatic bit illegal = $urandom_range(99) < 15;
          if (idx >= 0) begin
            alloc_write(idx, id, illegal);
            if (!illegal) new_write = idx;
            else if ($urandom_range(1) == 1) begin
              wr_drained = 1'b1;
              wr_drained_idx = WDB_IDX_W'(idx);
              wr_state[idx] = ARRIVED;
            end else begin
              new_drain = idx;
            end
          end
        end
      end

      // Return near read data out of order
      if (waiting_reads.size() > 0 && $urandom_range(99) < 55) begin
        automatic int pick = $urandom_range(waiting_reads.size() - 1);
        automatic int idx = waiting_reads[pick];
        if (rd_state[idx] == WAITING) deliver_read(idx, $urandom_range(99) < 3);
        waiting_reads.delete(pick);
      end

      // Acknowledge writes out of order
      if (waiting_writes.size() > 0 && $urandom_range(99) < 35) begin
        automatic int pick = $urandom_range(waiting_writes.size() - 1);
        automatic int idx = waiting_writes[pick];
        wr_ack_valid = 1'b1;
        wr_ack_idx = WDB_IDX_W'(idx);
        wr_ack_err = $urandom_range(99) < 3;
        wr_error[idx] = wr_ack_err;
        wr_state[idx] = ARRIVED;
        waiting_writes.delete(pick);
      end

      // Finish draining illegal writes
      if (!wr_drained && waiting_drains.size() > 0 && $urandom_range(99) < 30) begin
        automatic int idx = waiting_drains.pop_front();
        wr_drained = 1'b1;
        wr_drained_idx = WDB_IDX_W'(idx);
        wr_state[idx] = ARRIVED;
      end

      // Make this cycle's writes visible to later cycles only
      if (new_write >= 0) waiting_writes.push_back(new_write);
      if (new_drain >= 0) waiting_drains.push_back(new_drain);
    end

    // Deliver whatever is still waiting
    @(negedge clk);
    idle_inputs();
    rready_pct = 100;
    bready_pct = 100;
    foreach (rd_state[i]) begin
      if (rd_state[i] == WAITING) begin
        deliver_read(i, 1'b0);
        @(negedge clk);
        idle_inputs();
      end
    end
    while (waiting_writes.size() > 0) begin
      automatic int idx = waiting_writes.pop_front();
      wr_ack_valid = 1'b1;
      wr_ack_idx = WDB_IDX_W'(idx);
      wr_ack_err = 1'b0;
      wr_error[idx] = 1'b0;
      wr_state[idx] = ARRIVED;
      @(negedge clk);
      idle_inputs();
    end
    while (waiting_drains.size() > 0) begin
      automatic int idx = waiting_drains.pop_front();
      wr_drained = 1'b1;
      wr_drained_idx = WDB_IDX_W'(idx);
      wr_state[idx] = ARRIVED;
      @(negedge clk);
      idle_inputs();
    end
    wait_drained(2000);
    copy_percent = 0;
    check(reads_done > 5000 && writes_done > 3000, $sformatf(
          "enough traffic (%0d reads, %0d writes)", reads_done, writes_done));
    check(copies > 1000, $sformatf("only %0d reads answered as copies", copies));
  endtask

  // Throughput with every beat bypassing on distinct IDs
  task automatic test_throughput();
    int start_beats;
    $display("throughput: one near beat per cycle");
    rready_pct = 100;
    for (int i = 0; i < 64; i++) begin
      @(negedge clk);
      idle_inputs();
      alloc_read(100 + i, 100 + i, 1'b0, 0);
    end
    @(negedge clk);
    idle_inputs();
    start_beats = beats_seen;
    for (int i = 0; i < 64; i++) begin
      deliver_read(100 + i, 1'b0);
      @(negedge clk);
      idle_inputs();
    end
    @(negedge clk);
    check(beats_seen - start_beats >= 63, $sformatf(
          "%0d of 64 beats left within 66 cycles", beats_seen - start_beats));
    wait_drained(200);
  endtask

  initial begin
    void'($urandom(SEED));
    idle_inputs();
    rready = 1'b1;
    bready = 1'b1;
    foreach (rd_state[i]) rd_state[i] = FREE;
    foreach (wr_state[i]) wr_state[i] = FREE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_bypass();
    test_illegal_burst();
    test_b_order();
    test_throughput();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "resp_sched unit test failed");
    $finish;
  end

  initial begin
    #50ms;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
