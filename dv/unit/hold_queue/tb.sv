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
  logic place_valid = 1'b0;
  logic [MSHR_W-1:0] place_mshr = '0;
  logic [SLOT_W-1:0] place_start = '0;
  logic insert;
  logic [MSHR_W-1:0] insert_mshr;
  logic look_valid;
  logic [MSHR_W-1:0] look_mshr;
  cam_query_t look;
  logic look_nb;
  logic in_place;
  logic moved_valid;
  logic [MSHR_W-1:0] moved_mshr;
  logic moved_nb;
  logic [LINE_W-1:0] moved_line;
  logic release_pulse;
  logic [MSHR_W-1:0] release_mshr;
  logic near_valid;
  near_req_t near_req;
  logic near_ready;
  cam_query_t check_line;
  logic check_demand;
  logic check_failed;
  logic full_release;
  logic fail_valid;
  fail_resp_t fail_resp;

  // Per-request attributes by sequence number
  localparam int unsigned SEQS = 1 << (SET_W + SLOT_W);
  bit failed_of[SEQS];
  bit full_of[SEQS];
  bit demand_of[SEQS];
  bit late_of[SEQS];
  bit [LINE_W-1:0] line_of[SEQS];
  bit nb_of[SEQS];

  // Lines each operation has put in place, own and neighbour, as the miss engine reports them
  localparam int unsigned LINE_POOL = 4;
  bit [1:0][SB_LINES-1:0] placed[MSHRS];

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
      .place_valid_i (place_valid),
      .place_mshr_i  (place_mshr),
      .place_start_i (place_start),
      .insert_o      (insert),
      .insert_mshr_o (insert_mshr),
      .look_valid_o  (look_valid),
      .look_mshr_o   (look_mshr),
      .look_o        (look),
      .look_nb_i     (look_nb),
      .in_place_i    (in_place),
      .moved_valid_i (moved_valid),
      .moved_mshr_i  (moved_mshr),
      .moved_nb_i    (moved_nb),
      .moved_line_i  (moved_line),
      .release_o     (release_pulse),
      .release_mshr_o(release_mshr),
      .check_o       (check_line),
      .check_demand_o(check_demand),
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

  // Answer the look-up of a new entry from the placed lines, with this cycle's report
  // included. Bit 0 of the super-block tells a neighbour line.
  assign look_nb = look.sb[0];
  assign in_place = placed[look_mshr][look_nb][look.line];

  // A request is named by a sequence number carried in its set and slot fields
  typedef struct {
    int unsigned seq;
    int unsigned mshr;
    bit nb;
    int unsigned line;
    bit placed;
    bit look;
  } entry_t;

  entry_t pool[$];
  entry_t snapshot[$];
  entry_t staged;
  bit staged_valid = 1'b0;
  int unsigned fifo[MSHRS][2][SB_LINES][$];
  int unsigned outstanding[MSHRS];
  bit [MSHRS-1:0] ready_snapshot;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned next_seq = 0;
  int unsigned released = 0;
  int unsigned inserted = 0;
  int unsigned full_cycles = 0;
  int unsigned placed_releases = 0;
  int unsigned early_releases = 0;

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
    hold_req.line = LINE_W'($urandom_range(LINE_POOL - 1));
    hold_req.demand = $urandom_range(99) < 20;
    hold_req.failed = !hold_req.demand && $urandom_range(99) < 10;
    hold_req.full = hold_req.req.write && $urandom_range(99) < 20;
    failed_of[seq] = hold_req.failed;
    full_of[seq] = hold_req.full;
    demand_of[seq] = hold_req.demand;
    late_of[seq] = $urandom_range(99) < 10;
    line_of[seq] = hold_req.line;
    nb_of[seq] = $urandom_range(99) < 30;
    hold_req.sb[0] = nb_of[seq];
  endtask

  // Report a line in place, mostly one that a waiting request needs
  task automatic new_place();
    if (pool.size() != 0 && $urandom_range(99) < 70) begin
      entry_t entry;
      entry = pool[$urandom_range(pool.size()-1)];
      moved_mshr = MSHR_W'(entry.mshr);
      moved_nb = entry.nb;
      moved_line = LINE_W'(entry.line);
    end else begin
      moved_mshr = MSHR_W'($urandom_range(MSHRS - 1));
      moved_nb   = 1'($urandom_range(1));
      moved_line = LINE_W'($urandom_range(LINE_POOL - 1));
    end
  endtask

  // Mark a report in the vectors and in the entries that were already waiting
  task automatic apply_place();
    placed[moved_mshr][moved_nb][moved_line] = 1'b1;
    foreach (pool[i]) begin
      if (pool[i].mshr == 32'(moved_mshr) && pool[i].nb == moved_nb &&
          pool[i].line == 32'(moved_line)) begin
        pool[i].placed = 1'b1;
      end
    end
  endtask

  // Release one request and check the per-line order
  task automatic take_release(input bit drain);
    int unsigned m;
    int unsigned seq;
    m   = 32'(release_mshr);
    seq = seq_of(near_req);
    check(fifo[m][nb_of[seq]][line_of[seq]].size() != 0, $sformatf(
          "release of %0d on MSHR %0d with nothing held on its line", seq, m));
    if (fifo[m][nb_of[seq]][line_of[seq]].size() != 0) begin
      check(fifo[m][nb_of[seq]][line_of[seq]][0] == seq, $sformatf(
            "MSHR %0d line %0d released %0d before %0d",
            m,
            line_of[seq],
            seq,
            fifo[m][nb_of[seq]][line_of[seq]][0]
            ));
      void'(fifo[m][nb_of[seq]][line_of[seq]].pop_front());
      outstanding[m]--;
    end
    if (!drain && !op_ready[m]) early_releases++;
    released++;
  endtask

  // Insert the request that the input register took last cycle
  task automatic track_insert();
    check(insert == staged_valid, $sformatf("insert_o %0d, expected %0d", insert, staged_valid));
    if (staged_valid) begin
      check(insert_mshr == MSHR_W'(staged.mshr), "insert_mshr_o is wrong");
      pool.push_back(staged);
      fifo[staged.mshr][staged.nb][staged.line].push_back(staged.seq);
      outstanding[staged.mshr]++;
      inserted++;
      staged_valid = 1'b0;
    end
  endtask

  // A request to a failed line leaves by the SLVERR port, except a full write
  function automatic bit error_of(int unsigned seq);
    return !full_of[seq] && (failed_of[seq] || late_of[seq]);
  endfunction

  // Hold one request and report whether it is inserted
  task automatic hold_one(input int unsigned seq, input int unsigned mshr, input bit nb,
                          input int unsigned line);
    @(negedge clk);
    hold_req = '0;
    hold_req.mshr = MSHR_W'(mshr);
    {hold_req.req.set, hold_req.req.slot} = (SET_W + SLOT_W)'(seq);
    hold_req.req.buffer = NBUF_RBUF;
    hold_req.line = LINE_W'(line);
    failed_of[seq] = 1'b0;
    full_of[seq] = 1'b0;
    demand_of[seq] = 1'b0;
    late_of[seq] = 1'b0;
    line_of[seq] = LINE_W'(line);
    nb_of[seq] = nb;
    hold_req.sb[0] = nb;
    hold_valid = 1'b1;
    #1;
    check(hold_ready, $sformatf("directed request %0d not taken", seq));
    @(negedge clk);
    hold_valid = 1'b0;
  endtask

  // Report one line in place for one cycle
  task automatic place_one(input int unsigned mshr, input bit nb, input int unsigned line);
    @(negedge clk);
    moved_mshr  = MSHR_W'(mshr);
    moved_nb    = nb;
    moved_line  = LINE_W'(line);
    moved_valid = 1'b1;
    placed[mshr][nb][line] = 1'b1;
    @(negedge clk);
    moved_valid = 1'b0;
  endtask

  // Collect what leaves over a number of cycles
  task automatic collect(input int unsigned cycles, ref int unsigned out[$]);
    repeat (cycles) begin
      #1;
      if (near_valid && near_ready) out.push_back(seq_of(near_req));
      @(negedge clk);
    end
  endtask

  // Two operations move one line, and a relocation moves a neighbour line of the same index
  task automatic directed();
    int unsigned out[$];
    localparam int unsigned BASE = 1 << (SET_W + SLOT_W - 1);

    $display("hold_queue: directed release of one line moved by two operations");
    @(negedge clk);
    op_ready   = '0;
    near_ready = 1'b1;
    for (int unsigned m = 0; m < MSHRS; m++) placed[m] = '0;
    hold_one(BASE + 0, 2, 1'b0, 5);
    hold_one(BASE + 1, 3, 1'b0, 5);
    hold_one(BASE + 2, 2, 1'b0, 5);
    hold_one(BASE + 3, 2, 1'b0, 6);
    hold_one(BASE + 4, 4, 1'b1, 7);
    hold_one(BASE + 5, 4, 1'b0, 7);
    hold_one(BASE + 6, 4, 1'b1, 7);
    collect(10, out);
    check(out.size() == 0, $sformatf("%0d requests left before any line was placed", out.size()));

    // Place line 5 of MSHR 2 and expect both of its requests, in order, and nothing else
    place_one(2, 1'b0, 5);
    collect(10, out);
    check(out.size() == 2 && out[0] == BASE + 0 && out[1] == BASE + 2, $sformatf(
          "placing line 5 of MSHR 2 released %p", out));
    out.delete();

    // A request inserted after its line was placed leaves at once
    hold_one(BASE + 7, 2, 1'b0, 5);
    collect(10, out);
    check(out.size() == 1 && out[0] == BASE + 7, $sformatf(
          "a request held after its line was placed released %p", out));
    out.delete();

    // The relocated neighbour line leaves, the own line of the same index stays
    place_one(4, 1'b1, 7);
    collect(10, out);
    check(out.size() == 2 && out[0] == BASE + 4 && out[1] == BASE + 6, $sformatf(
          "placing neighbour line 7 of MSHR 4 released %p", out));
    out.delete();

    // The younger operation releases its own request only on its own report
    place_one(3, 1'b0, 6);
    collect(10, out);
    check(out.size() == 0, $sformatf("a report for another line released %p", out));
    place_one(3, 1'b0, 5);
    collect(10, out);
    check(out.size() == 1 && out[0] == BASE + 1, $sformatf(
          "placing line 5 of MSHR 3 released %p", out));
    out.delete();

    // op_ready releases the rest
    @(negedge clk);
    op_ready = '1;
    collect(10, out);
    check(out.size() == 2 && out[0] == BASE + 3 && out[1] == BASE + 5, $sformatf(
          "op_ready released %p", out));
    $display("hold_queue: directed release done, %0d checks failed", failed);
  endtask

  // A line placed in the cycle a request is taken, while it waits in the input register, in
  // the cycle of its look-up and after it, releases the request. A report on another line
  // of the same MSHR does not.
  task automatic directed_staged();
    int unsigned out[$];
    localparam int unsigned BASE = (1 << (SET_W + SLOT_W - 1)) + 16;

    $display("hold_queue: directed line reports around the input register");
    @(negedge clk);
    op_ready   = '0;
    near_ready = 1'b1;
    foreach (placed[m]) placed[m] = '0;
    for (int unsigned at = 0; at < 5; at++) begin
      int unsigned seq;
      int unsigned mshr;
      seq  = BASE + at;
      mshr = 8 + at;
      failed_of[seq] = 1'b0;
      full_of[seq] = 1'b0;
      demand_of[seq] = 1'b0;
      late_of[seq] = 1'b0;
      line_of[seq] = LINE_W'(2);
      nb_of[seq] = 1'b0;
      for (int unsigned cycle = 0; cycle < 5; cycle++) begin
        @(negedge clk);
        hold_valid = cycle == 0;
        if (cycle == 0) begin
          hold_req = '0;
          hold_req.mshr = MSHR_W'(mshr);
          {hold_req.req.set, hold_req.req.slot} = (SET_W + SLOT_W)'(seq);
          hold_req.req.buffer = NBUF_RBUF;
          hold_req.line = LINE_W'(2);
        end
        moved_valid = cycle == at;
        moved_mshr  = MSHR_W'(mshr);
        moved_nb    = 1'b0;
        moved_line  = LINE_W'(at == 4 ? 3 : 2);
        if (moved_valid) placed[mshr][0][moved_line] = 1'b1;
        #1;
        if (cycle == 0) check(hold_ready, $sformatf("request %0d not taken", seq));
        if (near_valid && near_ready) out.push_back(seq_of(near_req));
      end
      @(negedge clk);
      moved_valid = 1'b0;
      collect(10, out);
      if (at < 4) begin
        check(out.size() == 1 && out[0] == seq, $sformatf(
              "line placed %0d cycles after the take released %p", at, out));
      end else begin
        check(out.size() == 0, $sformatf("a report on another line released %p", out));
      end
      out.delete();
    end

    // op_ready releases the request left
    @(negedge clk);
    op_ready = '1;
    collect(10, out);
    check(out.size() == 1 && out[0] == BASE + 4, $sformatf("op_ready released %p", out));
    $display("hold_queue: directed line reports done, %0d checks failed", failed);
  endtask

  // An attached request holds its offset from the start slot, which arrives afterwards
  task automatic directed_offset();
    near_req_t out[$];
    localparam int unsigned SET = 3;

    $display("hold_queue: directed offsets added at release");
    @(negedge clk);
    op_ready   = '0;
    near_ready = 1'b1;

    // Hold two offsets and one absolute slot on MSHR 6, and one offset on MSHR 7
    // Clear the late failures that the random phase left on the sequence numbers of the set.
    foreach (placed[m]) placed[m] = '0;
    for (int unsigned slot = 0; slot < (1 << SLOT_W); slot++) late_of[(SET<<SLOT_W)|slot] = 1'b0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      hold_req = '0;
      hold_req.mshr = MSHR_W'(i == 3 ? 7 : 6);
      hold_req.req.set = SET_W'(SET);
      hold_req.req.slot = SLOT_W'(i == 2 ? 200 : 4 + i);
      hold_req.req.buffer = NBUF_RBUF;
      hold_req.line = LINE_W'(i);
      hold_req.rel = i != 2;
      hold_valid = 1'b1;
      #1;
      check(hold_ready, $sformatf("offset request %0d not taken", i));
      @(negedge clk);
      hold_valid = 1'b0;
    end

    // Place MSHR 7 at 250, so that its offset wraps the row end, and MSHR 6 at 40
    @(negedge clk);
    place_valid = 1'b1;
    place_mshr  = MSHR_W'(7);
    place_start = SLOT_W'(250);
    @(negedge clk);
    place_mshr  = MSHR_W'(6);
    place_start = SLOT_W'(40);
    @(negedge clk);
    place_valid = 1'b0;
    op_ready[6] = 1'b1;
    op_ready[7] = 1'b1;
    repeat (10) begin
      #1;
      if (near_valid && near_ready) out.push_back(near_req);
      @(negedge clk);
    end
    op_ready = '0;

    check(out.size() == 4, $sformatf("%0d of 4 offset requests released", out.size()));
    if (out.size() == 4) begin
      check(out[0].slot == SLOT_W'(44), $sformatf("offset 4 on start 40 gave slot %0d", out[0].slot
            ));
      check(out[1].slot == SLOT_W'(45), $sformatf("offset 5 on start 40 gave slot %0d", out[1].slot
            ));
      check(out[2].slot == SLOT_W'(200), $sformatf("absolute slot 200 gave %0d", out[2].slot));
      check(out[3].slot == SLOT_W'(1), $sformatf("offset 7 on start 250 gave slot %0d", out[3].slot
            ));
    end
    $display("hold_queue: directed offsets done, %0d checks failed", failed);
  endtask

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
    moved_valid = 1'b0;
    moved_mshr = '0;
    moved_nb = 1'b0;
    moved_line = '0;
    for (int unsigned m = 0; m < MSHRS; m++) placed[m] = '0;
    near_ready  = 1'b0;
    prev_valid  = 1'b0;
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
          if (oldest < 0 && (ready_snapshot[snapshot[i].mshr] || snapshot[i].placed)) oldest = i;
        end
        check(found >= 0, $sformatf("output %0d was not in the pool", seq_of(near_req)));
        check(found >= 0 && found == oldest, $sformatf(
              "output %0d is not the oldest eligible", seq_of(near_req)));
        if (found >= 0 && snapshot[found].placed) placed_releases++;
        foreach (pool[i]) begin
          if (pool[i].seq == seq_of(near_req)) begin
            pool.delete(i);
            break;
          end
        end
      end

      // Retire MSHRs with nothing held, which starts a new operation with nothing placed, and
      // raise op_ready at random
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (op_ready[m] && outstanding[m] == 0 && !(hold_valid && hold_req.mshr == MSHR_W'(m)) &&
            !(staged_valid && staged.mshr == m) &&
            $urandom_range(
                99
            ) < 10) begin
          op_ready[m] = 1'b0;
          placed[m]   = '0;
        end else if (!op_ready[m] && $urandom_range(99) < rise_pct) begin
          op_ready[m] = 1'b1;
        end
      end

      // Report a line in place now and then
      moved_valid = $urandom_range(99) < rise_pct * 2;
      if (moved_valid) new_place();

      // Drive a request (held stable until taken) and the near ready
      if (!hold_valid && $urandom_range(99) < send_pct) begin
        new_request();
        hold_valid = 1'b1;
      end
      near_ready = $urandom_range(99) < 60;
      #1;

      // Snapshot what the next pick may see, before this cycle's report lands
      snapshot = pool;
      ready_snapshot = op_ready;
      if (moved_valid) apply_place();

      // The entry inserted last cycle takes its line state now
      begin
        int at;
        at = -1;
        foreach (pool[i]) if (pool[i].look) at = i;
        check(look_valid == (at >= 0), $sformatf(
              "look-up valid %0d, expected %0d", look_valid, at >= 0));
        if (at >= 0) begin
          check(
              32'(look_mshr) == pool[at].mshr && 32'(look.line) == pool[at].line &&
                  look_nb == pool[at].nb,
              $sformatf("look-up names the wrong line for %0d", pool[at].seq));
          pool[at].placed = pool[at].placed || in_place;
          pool[at].look   = 1'b0;
        end
      end

      // Take a request only while the pool has room for it beyond the one taken last cycle
      check(hold_ready == (HOLD_ENTRIES - pool.size() > 32'(staged_valid)), $sformatf(
            "hold_ready_o %0d with %0d entries and %0d taken", hold_ready, pool.size(),
            staged_valid));
      if (!hold_ready) full_cycles++;
      track_insert();
      if (hold_valid && hold_ready) begin
        staged.seq = seq_of(hold_req.req);
        staged.mshr = 32'(hold_req.mshr);
        staged.nb = nb_of[staged.seq];
        staged.line = 32'(hold_req.line);
        staged.placed = 1'b0;
        staged.look = 1'b1;
        staged_valid = 1'b1;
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
        check(check_demand == demand_of[seq], $sformatf(
              "request %0d checked with demand flag %0d", seq, check_demand));
      end
      check(full_release == (release_pulse && full_of[seq_of(near_req)]),
            "full_release_o does not match the released full write");

      // Release bookkeeping and per-line order
      check(release_pulse == (fail_valid || (near_valid && near_ready)),
            "release_o does not match the handshake");
      if (fail_valid || (near_valid && near_ready)) take_release(1'b0);
      prev_valid = near_valid || fail_valid;
      prev_accept = fail_valid || (near_valid && near_ready);

      taken = hold_valid && hold_ready;
      @(posedge clk);
      #1;
      if (taken) hold_valid = 1'b0;

      if (cycle % 10000 == 9999) begin
        $display(
            "hold_queue: cycle %0d, %0d released, %0d by their line, %0d cycles full, %0d checks failed",
            cycle + 1, released, placed_releases, full_cycles, failed);
      end
    end

    // Drain everything with op_ready up
    @(negedge clk);
    hold_valid  = 1'b0;
    moved_valid = 1'b0;
    op_ready    = '1;
    near_ready  = 1'b1;
    repeat (200) begin
      #1;
      track_insert();
      if (fail_valid || (near_valid && near_ready)) take_release(1'b1);
      @(negedge clk);
    end
    for (int unsigned m = 0; m < MSHRS; m++) begin
      check(outstanding[m] == 0, $sformatf("MSHR %0d still holds %0d", m, outstanding[m]));
    end
    check(full_cycles > 100, "the pool never filled");
    check(
        placed_releases > 1000 && early_releases > 500, $sformatf(
        "too few releases by line: %0d placed, %0d before op_ready", placed_releases, early_releases
        ));
    check(released == inserted, $sformatf("released %0d of %0d", released, inserted));
    $display("hold_queue: %0d requests released, %0d by their line (%0d before op_ready)",
             released, placed_releases, early_releases);
    $display("hold_queue: pool full for %0d cycles", full_cycles);

    directed();
    directed_staged();
    directed_offset();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "hold_queue failed");
    $finish;
  end

endmodule
