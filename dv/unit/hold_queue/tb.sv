// Hold queue testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic hold_valid;
  hold_req_t hold_req;
  logic hold_ready;
  logic [MSHRS-1:0] op_ready;
  logic insert;
  logic [MSHR_W-1:0] insert_mshr;
  logic release_pulse;
  logic [MSHR_W-1:0] release_mshr;
  logic near_valid;
  near_req_t near_req;
  logic near_ready;
  cam_query_t check_line;
  logic check_failed;
  logic full_release;
  logic fail_valid;
  fail_resp_t fail_resp;

  // Per-request attributes by sequence number
  localparam int unsigned SEQS = 1 << (SET_W + SLOT_W);
  bit failed_of[SEQS];
  bit full_of[SEQS];
  bit late_of[SEQS];
  bit [LINE_W-1:0] line_of[SEQS];

  always #5 clk = ~clk;

  function automatic int unsigned seq_of(near_req_t req);
    return 32'({req.set, req.slot});
  endfunction

  plc_hold_queue dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .hold_valid_i  (hold_valid),
      .hold_req_i    (hold_req),
      .hold_ready_o  (hold_ready),
      .op_ready_i    (op_ready),
      .insert_o      (insert),
      .insert_mshr_o (insert_mshr),
      .release_o     (release_pulse),
      .release_mshr_o(release_mshr),
      .check_o       (check_line),
      .check_failed_i(check_failed),
      .full_release_o(full_release),
      .near_valid_o  (near_valid),
      .near_req_o    (near_req),
      .near_ready_i  (near_ready),
      .fail_valid_o  (fail_valid),
      .fail_o        (fail_resp)
  );

  // A failure that the miss engine reports only at release
  assign check_failed = late_of[seq_of(near_req)];

  // A request is named by a sequence number carried in its set and slot fields
  typedef struct {
    int unsigned seq;
    int unsigned mshr;
  } entry_t;

  entry_t pool[$];
  entry_t snapshot[$];
  int unsigned fifo[MSHRS][$];
  int unsigned outstanding[MSHRS];
  bit [MSHRS-1:0] ready_snapshot;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned next_seq = 0;
  int unsigned released = 0;
  int unsigned inserted = 0;
  int unsigned full_cycles = 0;


  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0t: %s", $time, what);
    end
  endtask

  task automatic new_request();
    int unsigned seq;
    seq = next_seq++;
    hold_req = '0;
    hold_req.mshr = MSHR_W'($urandom_range(MSHRS - 1));
    hold_req.req.write = 1'($urandom_range(1));
    {hold_req.req.set, hold_req.req.slot} = (SET_W + SLOT_W)'(seq);
    hold_req.req.buffer = hold_req.req.write ? NBUF_WDB : NBUF_RBUF;
    hold_req.req.index = BUF_IDX_W'($urandom);
    hold_req.sb = SB_ADDR_W'($urandom);
    hold_req.line = LINE_W'($urandom);
    hold_req.failed = $urandom_range(99) < 10;
    hold_req.full = hold_req.req.write && $urandom_range(99) < 20;
    failed_of[seq] = hold_req.failed;
    full_of[seq] = hold_req.full;
    late_of[seq] = $urandom_range(99) < 10;
    line_of[seq] = hold_req.line;
  endtask

  // A request to a failed line leaves by the SLVERR port, except a full write
  function automatic bit error_of(int unsigned seq);
    return !full_of[seq] && (failed_of[seq] || late_of[seq]);
  endfunction

  initial begin
    bit prev_valid;
    bit prev_accept;
    bit taken;
    int unsigned rise_pct;
    int unsigned send_pct;

    void'($urandom(32'd11));
    hold_valid = 1'b0;
    hold_req = '0;
    op_ready = '0;
    near_ready = 1'b0;
    prev_valid = 1'b0;
    prev_accept = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    $display("hold_queue: %0d cycles with random op_ready and backpressure", CYCLES);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Alternate calm phases with phases that fill the pool
      rise_pct = ((cycle / 2000) % 2 == 0) ? 8 : 1;
      send_pct = ((cycle / 2000) % 2 == 0) ? 50 : 90;

      // A new output must be the oldest entry that was eligible when it was picked
      if ((near_valid || fail_valid) && (!prev_valid || prev_accept)) begin
        int found;
        int oldest;
        found  = -1;
        oldest = -1;
        foreach (snapshot[i]) begin
          if (snapshot[i].seq == seq_of(near_req)) found = i;
          if (oldest < 0 && ready_snapshot[snapshot[i].mshr]) oldest = i;
        end
        check(found >= 0, $sformatf("output %0d was not in the pool", seq_of(near_req)));
        check(found >= 0 && found == oldest, $sformatf(
              "output %0d is not the oldest eligible", seq_of(near_req)));
        foreach (pool[i]) begin
          if (pool[i].seq == seq_of(near_req)) begin
            pool.delete(i);
            break;
          end
        end
      end

      // Retire MSHRs with nothing held, and raise op_ready at random
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (op_ready[m] && outstanding[m] == 0 && $urandom_range(99) < 10) op_ready[m] = 1'b0;
        else if (!op_ready[m] && $urandom_range(99) < rise_pct) op_ready[m] = 1'b1;
      end

      // Drive a request (held stable until taken) and the near ready
      if (!hold_valid && $urandom_range(99) < send_pct) begin
        new_request();
        hold_valid = 1'b1;
      end
      near_ready = $urandom_range(99) < 60;
      #1;

      // Snapshot what the next pick may see
      snapshot = pool;
      ready_snapshot = op_ready;

      // Insert bookkeeping
      check(insert == (hold_valid && hold_ready), "insert_o does not match the handshake");
      if (!hold_ready) full_cycles++;
      if (hold_valid && hold_ready) begin
        entry_t entry;
        check(insert_mshr == hold_req.mshr, "insert_mshr_o is wrong");
        entry.seq  = seq_of(hold_req.req);
        entry.mshr = 32'(hold_req.mshr);
        pool.push_back(entry);
        fifo[entry.mshr].push_back(entry.seq);
        outstanding[entry.mshr]++;
        inserted++;
      end

      // Route failed lines to the SLVERR port
      if (near_valid || fail_valid) begin
        int unsigned seq;
        seq = seq_of(near_req);
        check(near_valid != fail_valid, "request offered on both ports");
        check(fail_valid == error_of(seq), $sformatf(
              "request %0d on the %s port", seq, fail_valid ? "SLVERR" : "near"));
        check(
            !fail_valid || (fail_resp.write == near_req.write && fail_resp.index == near_req.index),
            $sformatf("SLVERR answer of request %0d names the wrong buffer entry", seq));
        check(check_line.line == line_of[seq], $sformatf(
              "request %0d checked on the wrong line", seq));
      end
      check(full_release == (release_pulse && full_of[seq_of(near_req)]),
            "full_release_o does not match the released full write");

      // Release bookkeeping and per-MSHR order
      check(release_pulse == (fail_valid || (near_valid && near_ready)),
            "release_o does not match the handshake");
      if (fail_valid || (near_valid && near_ready)) begin
        int unsigned m;
        m = 32'(release_mshr);
        check(fifo[m].size() != 0, $sformatf("release on MSHR %0d with nothing held", m));
        if (fifo[m].size() != 0) begin
          check(fifo[m][0] == seq_of(near_req), $sformatf(
                "MSHR %0d released %0d before %0d", m, seq_of(near_req), fifo[m][0]));
          void'(fifo[m].pop_front());
          outstanding[m]--;
        end
        check(op_ready[m], $sformatf("release on MSHR %0d without op_ready", m));
        released++;
      end
      prev_valid = near_valid || fail_valid;
      prev_accept = fail_valid || (near_valid && near_ready);

      taken = hold_valid && hold_ready;
      @(posedge clk);
      #1;
      if (taken) hold_valid = 1'b0;

      if (cycle % 10000 == 9999) begin
        $display("hold_queue: cycle %0d, %0d released, %0d cycles full, %0d checks failed",
                 cycle + 1, released, full_cycles, failed);
      end
    end

    // Drain everything with op_ready up
    @(negedge clk);
    hold_valid = 1'b0;
    op_ready   = '1;
    near_ready = 1'b1;
    repeat (200) begin
      #1;
      if (fail_valid || (near_valid && near_ready)) begin
        int unsigned m;
        m = 32'(release_mshr);
        if (fifo[m].size() != 0) begin
          check(fifo[m][0] == seq_of(near_req), "drain order");
          void'(fifo[m].pop_front());
        end
        released++;
      end
      @(negedge clk);
    end
    for (int unsigned m = 0; m < MSHRS; m++) begin
      check(fifo[m].size() == 0, $sformatf("MSHR %0d still holds %0d", m, fifo[m].size()));
    end
    check(full_cycles > 100, "the pool never filled");
    check(released == inserted, $sformatf("released %0d of %0d", released, inserted));

    $display("hold_queue: %0d requests released, pool full for %0d cycles", released, full_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "hold_queue failed");
    $finish;
  end

endmodule
