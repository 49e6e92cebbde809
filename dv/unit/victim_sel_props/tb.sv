// Victim selector property test

module tb;
  import plc_pkg::*;

  localparam int unsigned SEED = 11;
  localparam int unsigned REQUESTS = 40000;
  localparam int unsigned REPORT_EVERY = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic vsel_valid_in;
  vsel_req_t vsel_req;
  logic vsel_valid_out;
  vsel_result_t vsel_result;
  logic bm_valid_out;
  bm_result_t bm_result;

  plc_victim_sel dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .vsel_valid_i (vsel_valid_in),
      .vsel_req_i   (vsel_req),
      .vsel_valid_o (vsel_valid_out),
      .vsel_result_o(vsel_result),
      .bm_valid_i   (1'b0),
      .bm_req_i     ('0),
      .bm_valid_o   (bm_valid_out),
      .bm_result_o  (bm_result)
  );

  bind plc_victim_sel plc_vsel_props_sva u_props (.*);
  bind plc_vsel_place plc_vsel_stage_sva u_stage (.*);

  // Shuffle a list of small numbers
  function automatic void shuffle(ref int unsigned list[TAGS], input int unsigned length);
    int unsigned pick;
    int unsigned held;

    for (int i = int'(length) - 1; i > 0; i--) begin
      pick = $urandom_range(i, 0);
      held = list[i];
      list[i] = list[pick];
      list[pick] = held;
    end
  endfunction

  // Draw a legal layout of count residents, equal-sized when size is nonzero
  function automatic vsel_req_t draw_layout(int unsigned count, int unsigned size);
    vsel_req_t req;
    int unsigned ways[TAGS];
    int unsigned ranks[TAGS];
    int unsigned sizes[TAGS];
    int unsigned gaps[TAGS];
    int unsigned left;
    int unsigned free_slots;
    int unsigned slot;
    int unsigned mode;

    req = '0;
    for (int i = 0; i < TAGS; i++) begin
      ways[i] = i;
      ranks[i] = i;
      gaps[i] = 0;
      req.start[i] = SLOT_W'($urandom);
      req.size[i] = (SLOT_W + 1)'($urandom);
      req.rank[i] = RANK_W'($urandom);
    end
    shuffle(ways, TAGS);
    shuffle(ranks, count);

    // Size the residents
    left = ROW_SLOTS;
    for (int k = 0; k < int'(count); k++) begin
      if (size != 0) begin
        sizes[k] = size;
      end else begin
        sizes[k] = $urandom_range((left - (count - k - 1)) < SB_LINES ? (left - (count - k - 1)) :
                                  SB_LINES, 1);
      end
      left -= sizes[k];
    end

    // Spread the free slots: packed, even or random
    free_slots = left;
    mode = $urandom_range(2, 0);
    for (int k = 0; k < int'(count); k++) begin
      if (mode == 0) begin
        gaps[k] = (k == int'(count) - 1) ? free_slots : 0;
      end else if (mode == 1) begin
        gaps[k] = free_slots / count + ((k < int'(free_slots % count)) ? 1 : 0);
      end else begin
        gaps[k] = (k == int'(count) - 1) ? left : $urandom_range(left, 0);
      end
      left -= (mode == 2) ? gaps[k] : 0;
    end
    if (count != 0) begin
      shuffle(gaps, count);
    end

    // Place them around the row
    slot = $urandom_range(ROW_SLOTS - 1, 0);
    req.valid = '0;
    for (int k = 0; k < int'(count); k++) begin
      req.valid[ways[k]] = 1'b1;
      req.start[ways[k]] = SLOT_W'(slot);
      req.size[ways[k]]  = (SLOT_W + 1)'(sizes[k]);
      req.rank[ways[k]]  = RANK_W'(ranks[k]);
      slot += sizes[k] + gaps[k];
    end

    req.policy = policy_e'($urandom_range(2, 0));
    req.need   = (SLOT_W + 1)'($urandom_range(SB_LINES, 1));
    return req;
  endfunction

  // Draw one request: general, full of equal residents, or fully packed
  function automatic vsel_req_t draw_request();
    int unsigned kind;

    kind = $urandom_range(3, 0);
    if (kind == 0) begin
      return draw_layout($urandom_range(TAGS, 0), 0);
    end else if (kind == 1) begin
      return draw_layout(TAGS, 0);
    end else if (kind == 2) begin
      return draw_layout(TAGS, $urandom_range(ROW_SLOTS / TAGS, 1));
    end
    return draw_layout(TAGS, ROW_SLOTS / TAGS);
  endfunction

  int unsigned checks;
  int unsigned failures;
  logic [223:0] noise;

  initial begin
    void'($urandom(SEED));
    vsel_valid_in = 1'b0;
    vsel_req = '0;

    // Reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Stream random requests, with idle cycles
    for (int n = 1; n <= int'(REQUESTS); n++) begin
      vsel_valid_in <= 1'b1;
      vsel_req <= draw_request();
      @(posedge clk);
      if ($urandom_range(3, 0) == 0) begin
        vsel_valid_in <= 1'b0;
        noise = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        vsel_req <= noise[$bits(vsel_req_t)-1:0];
        @(posedge clk);
      end
      if (n % REPORT_EVERY == 0) begin
        $display("%0d requests, %0d failures so far", n,
                 dut.u_props.failures + dut.u_place.u_stage.failures);
      end
    end

    // Drain the pipeline
    vsel_valid_in <= 1'b0;
    repeat (VSEL_LATENCY + 2) @(posedge clk);

    $display("non-overlap checks: %0d", dut.u_props.overlap_checks);
    $display("MAX_MIN checks: %0d", dut.u_props.max_min_checks);
    $display("LRU_EXPAND checks: %0d", dut.u_props.lru_checks);
    $display("position checks: %0d", dut.u_place.u_stage.position_checks);
    $display("stage 1 list checks: %0d", dut.u_place.u_stage.sort_checks);
    $display("stage 2 checks: %0d", dut.u_place.u_stage.choice_checks);
    $display("pick checks: %0d", dut.u_place.u_stage.pick_checks);
    $display("result checks: %0d", dut.u_place.u_stage.result_checks);
    checks = dut.u_props.overlap_checks + dut.u_props.max_min_checks + dut.u_props.lru_checks +
        dut.u_place.u_stage.position_checks + dut.u_place.u_stage.sort_checks +
        dut.u_place.u_stage.choice_checks + dut.u_place.u_stage.pick_checks +
        dut.u_place.u_stage.result_checks;
    failures = dut.u_props.failures + dut.u_place.u_stage.failures;
    $display("%0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
