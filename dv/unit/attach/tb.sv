// Attached read testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned DRAIN = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic hold_valid;
  hold_req_t hold_req;
  logic hold_ready;
  logic pass_valid;
  hold_req_t pass_req;
  logic pass_ready;
  logic alloc;
  logic [MSHR_W-1:0] alloc_idx;
  mshr_alloc_t alloc_op;
  logic [MSHRS-1:0] busy;
  logic fill_valid;
  far_fill_t fill;
  logic pin_valid;
  logic [FRB_IDX_W-1:0] pin_idx;
  logic unpin_valid;
  logic [FRB_IDX_W-1:0] unpin_idx;
  logic frb_busy;
  logic [FRB_IDX_W-1:0] frb_busy_idx;
  logic frb_rd_en;
  logic [FRB_IDX_W-1:0] frb_rd_idx;
  logic [DATA_W-1:0] frb_rd_data;
  logic rbuf_busy;
  logic rbuf_wr_en;
  logic [RBUF_IDX_W-1:0] rbuf_wr_idx;
  logic [DATA_W-1:0] rbuf_wr_data;
  logic fail_valid;
  fail_resp_t fail_resp;

  always #5 clk = ~clk;

  plc_attach dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .hold_valid_i  (hold_valid),
      .hold_req_i    (hold_req),
      .hold_ready_o  (hold_ready),
      .pass_valid_o  (pass_valid),
      .pass_req_o    (pass_req),
      .pass_ready_i  (pass_ready),
      .alloc_i       (alloc),
      .alloc_idx_i   (alloc_idx),
      .alloc_op_i    (alloc_op),
      .busy_i        (busy),
      .fill_valid_i  (fill_valid),
      .fill_i        (fill),
      .pin_valid_o   (pin_valid),
      .pin_idx_o     (pin_idx),
      .unpin_valid_o (unpin_valid),
      .unpin_idx_o   (unpin_idx),
      .frb_busy_i    (frb_busy),
      .frb_busy_idx_i(frb_busy_idx),
      .frb_rd_en_o   (frb_rd_en),
      .frb_rd_idx_o  (frb_rd_idx),
      .frb_rd_data_i (frb_rd_data),
      .rbuf_busy_i   (rbuf_busy),
      .rbuf_wr_en_o  (rbuf_wr_en),
      .rbuf_wr_idx_o (rbuf_wr_idx),
      .rbuf_wr_data_o(rbuf_wr_data),
      .fail_valid_o  (fail_valid),
      .fail_o        (fail_resp)
  );

  // Far read buffer contents, read by the unit or by the near fill write
  logic [DATA_W-1:0] frb_data[FRB_ENTRIES];

  function automatic logic [DATA_W-1:0] random_line();
    logic [DATA_W-1:0] line;
    for (int w = 0; w < DATA_W / 32; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  always_ff @(posedge clk) begin
    if (frb_rd_en) frb_rd_data <= frb_data[frb_rd_idx];
    else if (frb_busy) frb_rd_data <= frb_data[frb_busy_idx];
  end

  // Model state
  typedef struct {
    bit error;
    logic [DATA_W-1:0] data;
  } answer_t;

  bit live[MSHRS];
  logic [SB_ADDR_W-1:0] own_sb[MSHRS];
  line_vec_t fetch[MSHRS];
  line_vec_t shadow[MSHRS];
  line_vec_t arrived[MSHRS];
  line_vec_t write_seen[MSHRS];
  int unsigned attached[MSHRS][SB_LINES][$];
  answer_t expect_of[int unsigned];
  bit rbuf_used[RBUF_ENTRIES];
  bit frb_used[FRB_ENTRIES];
  bit frb_pinned[FRB_ENTRIES];
  bit frb_near_due[FRB_ENTRIES];
  bit frb_error[FRB_ENTRIES];
  int unsigned copies_left[FRB_ENTRIES];
  int unsigned frb_of[int unsigned];
  int unsigned scramble[$];

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned n_attached = 0;
  int unsigned n_passed_on = 0;
  int unsigned n_copied = 0;
  int unsigned n_slverr = 0;
  int unsigned n_fresh = 0;
  int unsigned n_long_lists = 0;
  int unsigned n_blocked = 0;
  int unsigned n_snooped = 0;
  int unsigned n_frb_reads = 0;
  int unsigned n_shadowed = 0;
  int unsigned n_shadow_demand = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0t: %s", $time, what);
    end
  endtask

  function automatic int free_rbuf();
    int unsigned start;
    start = $urandom_range(RBUF_ENTRIES - 1);
    for (int unsigned k = 0; k < RBUF_ENTRIES; k++) begin
      if (!rbuf_used[(start+k)%RBUF_ENTRIES]) return int'((start + k) % RBUF_ENTRIES);
    end
    return -1;
  endfunction

  function automatic int free_frb();
    int unsigned start;
    start = $urandom_range(FRB_ENTRIES - 1);
    for (int unsigned k = 0; k < FRB_ENTRIES; k++) begin
      if (!frb_used[(start+k)%FRB_ENTRIES]) return int'((start + k) % FRB_ENTRIES);
    end
    return -1;
  endfunction

  // Independent attach rule: a read of a line that its MSHR fetches, before the data and
  // before any write on that line. Only the demanded request attaches to a line that an older
  // live MSHR of the super-block also fetches.
  function automatic bit expect_attach(input hold_req_t req, input bit fresh, input mshr_alloc_t op,
                                       input bit fill_now, input far_fill_t fill_cur);
    int unsigned m;
    m = 32'(req.mshr);
    if (req.req.write || req.failed) return 1'b0;
    if (fresh) return {op.tag, op.set} == req.sb && op.fetch[req.line];
    if (!live[m] || own_sb[m] != req.sb || !fetch[m][req.line]) return 1'b0;
    if (arrived[m][req.line] || write_seen[m][req.line]) return 1'b0;
    if (fill_now && fill_cur.mshr == req.mshr && fill_cur.line == req.line) return 1'b0;
    if (shadow[m][req.line] && !req.demand) return 1'b0;
    return 1'b1;
  endfunction

  // Lines of a new operation that a live MSHR of its super-block also fetches
  function automatic line_vec_t shadow_of(input mshr_alloc_t op);
    line_vec_t lines;
    lines = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (live[m] && own_sb[m] == {op.tag, op.set}) lines |= fetch[m];
    end
    return lines & op.fetch;
  endfunction

  initial begin
    int unsigned phase_pct;
    bit expected;
    bit fresh;
    bit stop;

    void'($urandom(32'd23));
    hold_valid = 1'b0;
    hold_req = '0;
    pass_ready = 1'b0;
    alloc = 1'b0;
    alloc_idx = '0;
    alloc_op = '0;
    busy = '0;
    fill_valid = 1'b0;
    fill = '0;
    frb_busy = 1'b0;
    frb_busy_idx = '0;
    rbuf_busy = 1'b0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      live[m] = 1'b0;
      arrived[m] = '0;
      write_seen[m] = '0;
      fetch[m] = '0;
      shadow[m] = '0;
      own_sb[m] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    $display("attach: %0d cycles of allocations, fills and held requests", CYCLES);

    for (int unsigned cycle = 0; cycle < CYCLES + DRAIN; cycle++) begin
      @(negedge clk);
      stop = cycle >= CYCLES;

      // Overwrite unpinned entries, so that a late copy from one reads the wrong data
      while (scramble.size() != 0) frb_data[scramble.pop_front()] = random_line();

      // Alternate phases of busy and idle ports
      phase_pct  = ((cycle / 3000) % 2 == 0) ? 20 : 70;
      rbuf_busy  = $urandom_range(99) < phase_pct;
      pass_ready = $urandom_range(99) < 70;

      // Near fill write of a random filled entry, once per entry
      frb_busy   = 1'b0;
      if ($urandom_range(99) < phase_pct) begin
        int unsigned start;
        start = $urandom_range(FRB_ENTRIES - 1);
        for (int unsigned k = 0; k < FRB_ENTRIES; k++) begin
          if (!frb_busy && frb_near_due[(start+k)%FRB_ENTRIES]) begin
            frb_busy = 1'b1;
            frb_busy_idx = FRB_IDX_W'((start + k) % FRB_ENTRIES);
          end
        end
      end

      // Fill one pending fetched line of a live MSHR
      fill_valid = 1'b0;
      if ($urandom_range(99) < 35) begin
        int unsigned m;
        int frb;
        m   = $urandom_range(MSHRS - 1);
        frb = free_frb();
        if (live[m] && (fetch[m] & ~arrived[m]) != '0 && frb >= 0) begin
          int unsigned l;
          do l = $urandom_range(SB_LINES - 1); while (!fetch[m][l] || arrived[m][l]);
          fill_valid = 1'b1;
          fill.mshr = MSHR_W'(m);
          fill.line = LINE_W'(l);
          fill.frb = FRB_IDX_W'(frb);
          fill.error = $urandom_range(99) < 10;
          frb_data[frb] = random_line();
        end
      end

      // Retire an MSHR whose lines have all come back
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (live[m] && (fetch[m] & ~arrived[m]) == '0 && !(fill_valid && fill.mshr == MSHR_W'(m)) &&
            $urandom_range(
                99
            ) < 5) begin
          live[m] = 1'b0;
        end
      end
      for (int unsigned m = 0; m < MSHRS; m++) busy[m] = live[m];

      // Allocate a new operation, sometimes with its demanded request in the same cycle
      alloc = 1'b0;
      fresh = 1'b0;
      if (!stop && $urandom_range(99) < 4) begin
        int free_m;
        free_m = -1;
        for (int m = MSHRS - 1; m >= 0; m--) if (!live[m]) free_m = m;
        if (free_m >= 0) begin
          alloc = 1'b1;
          alloc_idx = MSHR_W'(free_m);
          alloc_op = '0;
          alloc_op.kind = OP_FILL;
          alloc_op.tag = TAG_W'($urandom);
          alloc_op.set = SET_W'($urandom_range(3));
          // Fetch the super-block of a live MSHR again now and then
          begin
            int unsigned k;
            k = $urandom_range(MSHRS - 1);
            if (live[k] && $urandom_range(99) < 30) {alloc_op.tag, alloc_op.set} = own_sb[k];
          end
          alloc_op.line = LINE_W'($urandom);
          alloc_op.fetch = line_vec_t'(64'hFFFF) << (8 * $urandom_range(3));
          alloc_op.fetch[alloc_op.line] = 1'b1;
          fresh = $urandom_range(99) < 60;
        end
      end

      // Offer a held request
      hold_valid = 1'b0;
      if (!stop && (fresh || $urandom_range(99) < 60)) begin
        int rbuf;
        int unsigned m;
        rbuf = free_rbuf();
        hold_req = '0;
        if (fresh) begin
          m = 32'(alloc_idx);
          hold_req.sb = {alloc_op.tag, alloc_op.set};
          hold_req.line = alloc_op.line;
        end else begin
          m = $urandom_range(MSHRS - 1);
          hold_req.sb = $urandom_range(99) < 90 ? own_sb[m] : SB_ADDR_W'($urandom);
          hold_req.line = LINE_W'($urandom_range(SB_LINES - 1));
        end
        hold_req.mshr = MSHR_W'(m);
        hold_req.req.write = $urandom_range(99) < 15;
        hold_req.req.buffer = hold_req.req.write ? NBUF_WDB : NBUF_RBUF;
        hold_req.req.index = hold_req.req.write ? BUF_IDX_W'($urandom_range(WDB_ENTRIES - 1)) :
            BUF_IDX_W'(rbuf);
        // A placement hands its demanded request after its allocation cycle
        hold_req.demand = fresh || $urandom_range(99) < 5;
        hold_req.failed = !hold_req.demand && $urandom_range(99) < 3;
        hold_req.full = hold_req.req.write && $urandom_range(99) < 30;
        // Only the demanded request of a decision names the MSHR allocated with it
        hold_valid = (hold_req.req.write || rbuf >= 0) && (fresh || !alloc || m != 32'(alloc_idx));
        if (fresh) n_fresh += 32'(hold_valid && pass_ready);
      end
      #1;

      // Attach decision and pass-through
      expected = hold_valid && expect_attach(hold_req, fresh, alloc_op, fill_valid, fill);
      check(hold_ready == pass_ready, "hold_ready_o does not follow the hold queue");
      check(pass_valid == (hold_valid && !expected), $sformatf(
            "request for MSHR %0d line %0d %s",
            hold_req.mshr,
            hold_req.line,
            expected ? "passed on instead of attached" : "attached instead of passed on"
            ));
      check(!pass_valid || pass_req == hold_req, "passed request changed");

      // Every detached list pins its entry until its last read is served
      if (fill_valid) begin
        bit listed;
        listed = attached[fill.mshr][fill.line].size() != 0;
        check(pin_valid == listed, $sformatf(
              "pin of FRB entry %0d is %0b for a list of %0d",
              fill.frb,
              pin_valid,
              attached[fill.mshr][fill.line].size()
              ));
        check(!pin_valid || pin_idx == fill.frb, "pin names the wrong FRB entry");
      end else begin
        check(!pin_valid, "pin without a fill");
      end

      // FRB reads only in free cycles, of pinned good lines
      if (frb_rd_en) begin
        int unsigned f;
        f = 32'(frb_rd_idx);
        check(!frb_busy, "FRB read in a cycle the near scheduler owns");
        check(frb_pinned[f] && !frb_error[f], $sformatf("FRB entry %0d read with no copy due", f));
        n_frb_reads++;
      end
      if (unpin_valid) begin
        check(frb_pinned[unpin_idx], $sformatf(
              "unpin of FRB entry %0d that is not pinned", unpin_idx));
      end
      if (dut.serve && dut.snoop) n_snooped++;

      // Answers
      if (rbuf_wr_en) begin
        int unsigned r;
        r = 32'(rbuf_wr_idx);
        check(!rbuf_busy, "response buffer written in a cycle the near scheduler owns");
        check(expect_of.exists(r), $sformatf("copy to entry %0d that expects nothing", r));
        if (expect_of.exists(r)) begin
          check(!expect_of[r].error, $sformatf("copy to entry %0d of a failed line", r));
          check(rbuf_wr_data == expect_of[r].data, $sformatf("wrong data copied to entry %0d", r));
          expect_of.delete(r);
          copies_left[frb_of[r]]--;
          rbuf_used[r] = 1'b0;
          n_copied++;
        end
      end
      if (fail_valid) begin
        int unsigned r;
        r = 32'(fail_resp.index);
        check(!fail_resp.write, "SLVERR answer names a write");
        check(expect_of.exists(r), $sformatf("SLVERR to entry %0d that expects nothing", r));
        if (expect_of.exists(r)) begin
          check(expect_of[r].error, $sformatf("SLVERR to entry %0d of a good line", r));
          expect_of.delete(r);
          copies_left[frb_of[r]]--;
          rbuf_used[r] = 1'b0;
          n_slverr++;
        end
      end
      if (rbuf_busy && (dut.copy_pending_q || dut.copy_held_q)) n_blocked++;

      @(posedge clk);

      // Update the model with this cycle's events
      if (frb_busy) frb_near_due[frb_busy_idx] = 1'b0;
      if (unpin_valid) begin
        frb_pinned[unpin_idx] = 1'b0;
        scramble.push_back(32'(unpin_idx));
      end
      for (int unsigned f = 0; f < FRB_ENTRIES; f++) begin
        if (frb_used[f] && !frb_near_due[f] && !frb_pinned[f]) frb_used[f] = 1'b0;
      end
      if (alloc) begin
        shadow[alloc_idx] = shadow_of(alloc_op);
        live[alloc_idx] = 1'b1;
        own_sb[alloc_idx] = {alloc_op.tag, alloc_op.set};
        fetch[alloc_idx] = alloc_op.fetch;
        arrived[alloc_idx] = '0;
        write_seen[alloc_idx] = '0;
      end
      if (hold_valid && hold_ready && !fresh && !hold_req.req.write && live[hold_req.mshr] &&
          shadow[hold_req.mshr][hold_req.line] && own_sb[hold_req.mshr] == hold_req.sb) begin
        if (hold_req.demand) n_shadow_demand += 32'(expected);
        else n_shadowed++;
      end
      if (hold_valid && hold_ready) begin
        if (expected) begin
          attached[hold_req.mshr][hold_req.line].push_back(32'(hold_req.req.index));
          rbuf_used[hold_req.req.index] = 1'b1;
          n_attached++;
        end else begin
          n_passed_on++;
        end
        if (hold_req.req.write) write_seen[hold_req.mshr][hold_req.line] = 1'b1;
      end
      if (fill_valid) begin
        int unsigned count;
        count = attached[fill.mshr][fill.line].size();
        arrived[fill.mshr][fill.line] = 1'b1;
        foreach (attached[fill.mshr][fill.line][k]) begin
          expect_of[attached[fill.mshr][fill.line][k]] = '{fill.error, frb_data[fill.frb]};
          frb_of[attached[fill.mshr][fill.line][k]] = 32'(fill.frb);
        end
        attached[fill.mshr][fill.line].delete();
        if (count > 1) n_long_lists++;
        copies_left[fill.frb] = count;
        frb_used[fill.frb] = 1'b1;
        frb_near_due[fill.frb] = 1'b1;
        frb_pinned[fill.frb] = count != 0;
        frb_error[fill.frb] = fill.error;
      end

      if (cycle % 20000 == 19999) begin
        $display("attach: cycle %0d, %0d attached, %0d copied, %0d SLVERR, %0d checks failed",
                 cycle + 1, n_attached, n_copied, n_slverr, failed);
      end
    end

    // Every attached read is answered once its line is back
    foreach (expect_of[r]) check(1'b0, $sformatf("entry %0d never answered", r));
    for (int unsigned m = 0; m < MSHRS; m++) begin
      for (int unsigned l = 0; l < SB_LINES; l++) begin
        if (attached[m][l].size() != 0 && arrived[m][l])
          check(1'b0, $sformatf("MSHR %0d line %0d kept %0d reads", m, l, attached[m][l].size()));
      end
    end
    for (int unsigned f = 0; f < FRB_ENTRIES; f++) begin
      check(copies_left[f] == 0, $sformatf("FRB entry %0d still owes %0d copies", f, copies_left[f]
            ));
      check(!frb_pinned[f], $sformatf("FRB entry %0d never unpinned", f));
    end

    // The run must reach every case
    check(n_attached > 1000, $sformatf("only %0d reads attached", n_attached));
    check(n_fresh > 100, $sformatf("only %0d demanded requests", n_fresh));
    check(n_long_lists > 100, $sformatf("only %0d lists of several reads", n_long_lists));
    check(n_slverr > 50, $sformatf("only %0d SLVERR answers", n_slverr));
    check(n_snooped > 500, $sformatf("only %0d copies took the near fill read", n_snooped));
    check(n_frb_reads > 500, $sformatf("only %0d copies read the FRB", n_frb_reads));
    check(n_shadowed > 50, $sformatf(
          "only %0d reads passed on for a line an older MSHR fetches", n_shadowed));
    check(n_shadow_demand > 5, $sformatf(
          "only %0d demanded reads attached to a line an older MSHR fetches", n_shadow_demand));
    check(n_blocked > 100, $sformatf("a copy met a busy response buffer only %0d times", n_blocked
          ));

    $display(
        "attach: %0d attached, %0d passed on, %0d copied (%0d from near fill reads), %0d SLVERR, %0d lists of several reads",
        n_attached, n_passed_on, n_copied, n_snooped, n_slverr, n_long_lists);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "attach failed");
    $finish;
  end

endmodule
