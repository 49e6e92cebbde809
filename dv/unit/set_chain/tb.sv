// Set chain testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned ITEMS = MSHRS + GROUPS;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned TEST_SETS = 4;
  localparam int unsigned GO_LIMIT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mshr_alloc;
  logic [MSHR_W-1:0] mshr_idx;
  logic grp_alloc;
  logic [GROUP_W-1:0] grp_idx;
  logic [SET_W-1:0] set;
  logic [MSHRS-1:0] mshr_done;
  logic [GROUPS-1:0] grp_done;
  logic [MSHRS-1:0] mshr_go;
  logic [GROUPS-1:0] grp_go;

  always #5 clk = ~clk;

  plc_set_chain dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .mshr_alloc_i(mshr_alloc),
      .mshr_idx_i  (mshr_idx),
      .grp_alloc_i (grp_alloc),
      .grp_idx_i   (grp_idx),
      .set_i       (set),
      .mshr_done_i (mshr_done),
      .grp_done_i  (grp_done),
      .mshr_go_o   (mshr_go),
      .grp_go_o    (grp_go)
  );

  // Queue model: every item has a set and an allocation number
  bit live[ITEMS];
  int unsigned item_set[ITEMS];
  longint unsigned seq[ITEMS];
  int unsigned head_wait[ITEMS];
  longint unsigned next_seq = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned allocated = 0;
  longint unsigned finished = 0;

  function automatic bit is_head(int unsigned i);
    for (int unsigned j = 0; j < ITEMS; j++) begin
      if (live[j] && item_set[j] == item_set[i] && seq[j] < seq[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit go_of(int unsigned i);
    return (i < MSHRS) ? mshr_go[i] : grp_go[i-MSHRS];
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0t: %s", $time, what);
    end
  endtask

  // Pick a free index of one kind, or -1
  function automatic int pick_free(int unsigned base, int unsigned count, bit [ITEMS-1:0] busy);
    int unsigned start;
    start = $urandom_range(count - 1);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned i;
      i = base + (start + k) % count;
      if (!busy[i]) return int'(i);
    end
    return -1;
  endfunction

  initial begin
    bit [ITEMS-1:0] busy;
    bit [ITEMS-1:0] done_now;
    int m;
    int g;

    void'($urandom(32'd7));
    mshr_alloc = 1'b0;
    grp_alloc = 1'b0;
    mshr_idx = '0;
    grp_idx = '0;
    set = '0;
    mshr_done = '0;
    grp_done = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    $display("set_chain: %0d cycles of random allocation and completion", CYCLES);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check go against the queue model
      for (int unsigned i = 0; i < ITEMS; i++) begin
        if (go_of(i)) begin
          check(live[i], $sformatf("go of item %0d that is not live", i));
          check(!live[i] || is_head(i), $sformatf("go of item %0d behind an older item", i));
        end
        if (live[i] && is_head(i) && !go_of(i)) begin
          head_wait[i]++;
          check(head_wait[i] <= GO_LIMIT, $sformatf("item %0d at the head has no go", i));
        end else begin
          head_wait[i] = 0;
        end
      end

      // Finish some items that have go
      done_now = '0;
      for (int unsigned i = 0; i < ITEMS; i++) begin
        if (go_of(i) && live[i] && $urandom_range(99) < 30) done_now[i] = 1'b1;
      end
      mshr_done = done_now[MSHRS-1:0];
      grp_done = done_now[ITEMS-1:MSHRS];

      // Allocate a group, an MSHR or both for one set
      busy = '0;
      for (int unsigned i = 0; i < ITEMS; i++) busy[i] = live[i];
      m = ($urandom_range(99) < 45) ? pick_free(0, MSHRS, busy) : -1;
      g = ($urandom_range(99) < 30) ? pick_free(MSHRS, GROUPS, busy) : -1;
      mshr_alloc = m >= 0;
      grp_alloc = g >= 0;
      mshr_idx = (m >= 0) ? MSHR_W'(m) : '0;
      grp_idx = (g >= 0) ? GROUP_W'(g - MSHRS) : '0;
      set = SET_W'($urandom_range(TEST_SETS - 1));

      @(posedge clk);

      // Update the model: the group of a decision is older than its MSHR
      for (int unsigned i = 0; i < ITEMS; i++) begin
        if (done_now[i]) begin
          live[i] = 1'b0;
          finished++;
        end
      end
      if (g >= 0) begin
        live[g] = 1'b1;
        item_set[g] = int'(set);
        seq[g] = next_seq++;
        allocated++;
      end
      if (m >= 0) begin
        live[m] = 1'b1;
        item_set[m] = int'(set);
        seq[m] = next_seq++;
        allocated++;
      end

      if (cycle % 5000 == 4999) begin
        $display("set_chain: cycle %0d, %0d allocated, %0d done, %0d checks failed", cycle + 1,
                 allocated, finished, failed);
      end
    end

    // Drain: every item must finish
    @(negedge clk);
    mshr_alloc = 1'b0;
    grp_alloc  = 1'b0;
    mshr_done  = '0;
    grp_done   = '0;
    for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
      bit [ITEMS-1:0] done_now;
      done_now = '0;
      for (int unsigned i = 0; i < ITEMS; i++) begin
        if (go_of(i)) begin
          check(live[i] && is_head(i), $sformatf("drain: bad go of item %0d", i));
          done_now[i] = 1'b1;
        end
      end
      mshr_done = done_now[MSHRS-1:0];
      grp_done  = done_now[ITEMS-1:MSHRS];
      @(posedge clk);
      for (int unsigned i = 0; i < ITEMS; i++) begin
        if (done_now[i]) begin
          live[i] = 1'b0;
          finished++;
        end
      end
      @(negedge clk);
      mshr_done = '0;
      grp_done  = '0;
    end
    check(finished == allocated, $sformatf("drain: %0d of %0d items finished", finished, allocated
          ));
    check(allocated > 1000, "too few allocations");

    $display("set_chain: %0d allocated, %0d done", allocated, finished);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "set_chain failed");
    $finish;
  end

endmodule
