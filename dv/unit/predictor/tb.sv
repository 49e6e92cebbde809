// Predictor unit testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned RANDOM_OPERATIONS = 20000;
  localparam int unsigned INIT_LIMIT = 520;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic init_done;
  logic lookup_valid;
  pred_key_t lookup_key;
  logic lookup_ready;
  logic result_valid;
  pred_result_t result;
  logic update_valid;
  pred_update_t update;
  logic update_ready;

  plc_predictor dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_done_o   (init_done),
      .lookup_valid_i(lookup_valid),
      .lookup_key_i  (lookup_key),
      .lookup_ready_o(lookup_ready),
      .result_valid_o(result_valid),
      .result_o      (result),
      .update_valid_i(update_valid),
      .update_i      (update),
      .update_ready_o(update_ready)
  );

  // Table model: per set, ways with ptag, footprint and recency rank
  typedef struct {
    bit valid;
    logic [PRED_PTAG_W-1:0] ptag;
    line_vec_t footprint;
    int rank;
  } model_way_t;

  model_way_t table_model[PRED_SETS][PRED_WAYS];
  pred_result_t expected[$];
  int passed = 0;
  int failed = 0;
  int lookups = 0;
  int hits = 0;
  bit update_taken = 1'b0;
  bit lookup_taken = 1'b0;

  function automatic void model_reset();
    for (int s = 0; s < PRED_SETS; s++) begin
      for (int w = 0; w < PRED_WAYS; w++) begin
        table_model[s][w].valid = 1'b0;
        table_model[s][w].ptag = '0;
        table_model[s][w].footprint = '0;
        table_model[s][w].rank = w;
      end
    end
  endfunction

  function automatic void model_update(pred_update_t item);
    int set;
    int target;
    set = int'(pred_index(item.key));
    target = -1;
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (target < 0 && table_model[set][w].valid && table_model[set][w].ptag == pred_ptag(
              item.key
          ))
        target = w;
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (target < 0 && !table_model[set][w].valid) target = w;
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (target < 0 && table_model[set][w].rank == PRED_WAYS - 1) target = w;
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (table_model[set][w].rank < table_model[set][target].rank) table_model[set][w].rank++;
    end
    table_model[set][target].rank = 0;
    table_model[set][target].valid = 1'b1;
    table_model[set][target].ptag = pred_ptag(item.key);
    table_model[set][target].footprint = item.used;
  endfunction

  function automatic pred_result_t model_lookup(pred_key_t key);
    pred_result_t answer;
    int set;
    answer = '0;
    set = int'(pred_index(key));
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (table_model[set][w].valid && table_model[set][w].ptag == pred_ptag(key)) begin
        answer.hit = 1'b1;
        answer.footprint = table_model[set][w].footprint;
      end
    end
    return answer;
  endfunction

  // Key that lands in a chosen set with a chosen partial tag
  function automatic pred_key_t key_for(int set, int ptag);
    logic [PRED_PTAG_W-1:0] tag_bits;
    logic [ PRED_IDX_W-1:0] low;
    tag_bits = PRED_PTAG_W'(ptag);
    low = PRED_IDX_W'(set) ^ tag_bits[8:0] ^ {5'b0, tag_bits[12:9]};
    return {tag_bits, low};
  endfunction

  // Apply handshakes to the model in acceptance order; same-cycle updates come first
  always @(posedge clk) begin
    update_taken <= update_valid && update_ready;
    lookup_taken <= lookup_valid && lookup_ready;
    if (rst_n) begin
      if (update_valid && update_ready) model_update(update);
      if (lookup_valid && lookup_ready) expected.push_back(model_lookup(lookup_key));
      if (result_valid) begin
        pred_result_t want;
        if (expected.size() == 0) begin
          failed++;
          $display("FAIL result without a lookup");
        end else begin
          want = expected.pop_front();
          lookups++;
          if (want.hit) hits++;
          if (result.hit == want.hit && (!want.hit || result.footprint == want.footprint)) begin
            passed++;
          end else begin
            failed++;
            $display("FAIL lookup %0d: got hit %0b fp %h, expected hit %0b fp %h", lookups,
                     result.hit, result.footprint, want.hit, want.footprint);
          end
        end
      end
    end
  end

  task automatic send_update(pred_key_t key, line_vec_t used);
    update_valid = 1'b1;
    update.key   = key;
    update.used  = used;
    do @(posedge clk); while (!update_ready);
    #1 update_valid = 1'b0;
  endtask

  task automatic send_lookup(pred_key_t key);
    lookup_valid = 1'b1;
    lookup_key   = key;
    do @(posedge clk); while (!lookup_ready);
    #1 lookup_valid = 1'b0;
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((expected.size() != 0 || dut.count_q != '0) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    #1;
  endtask

  // Check a result count against the expectation
  task automatic check(bit condition, string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    int cycles;
    update_valid = 1'b0;
    lookup_valid = 1'b0;
    update = '0;
    lookup_key = '0;
    void'($urandom(32'h5EED_0002));
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("predictor: reset walk");
    cycles = 0;
    while (!init_done && cycles < 1000) begin
      @(posedge clk);
      cycles++;
    end
    #1;
    check(init_done && cycles <= INIT_LIMIT, $sformatf("reset walk took %0d cycles", cycles));

    $display("predictor: lookups after reset miss");
    send_lookup(key_for(5, 100));
    send_lookup(key_for(0, 0));
    drain();

    $display("predictor: update then lookup, same cycle and back to back");
    update_valid = 1'b1;
    update.key   = key_for(7, 1);
    update.used  = line_vec_t'(64'hA5);
    lookup_valid = 1'b1;
    lookup_key   = key_for(7, 1);
    @(posedge clk);
    #1 update_valid = 1'b0;
    while (!lookup_ready) @(posedge clk);
    #1 lookup_valid = 1'b0;
    send_update(key_for(7, 1), line_vec_t'(64'h5A));
    send_lookup(key_for(7, 1));
    drain();

    $display("predictor: replacement of the least recent way");
    for (int p = 10; p < 14; p++) send_update(key_for(33, p), line_vec_t'(p));
    send_update(key_for(33, 10), line_vec_t'(64'hF0));
    send_update(key_for(33, 14), line_vec_t'(64'h0F));
    for (int p = 10; p < 15; p++) send_lookup(key_for(33, p));
    drain();
    check(model_lookup(key_for(33, 11)).hit == 1'b0, "model keeps the least recent way");

    $display("predictor: %0d random operations", RANDOM_OPERATIONS);
    for (int n = 0; n < RANDOM_OPERATIONS; n++) begin
      int set;
      @(negedge clk);
      if (!update_valid || update_taken) begin
        update_valid = $urandom_range(2) == 0;
        set = $urandom_range(3);
        update.key = key_for(set * 97, $urandom_range(7));
        update.used = {$urandom(), $urandom()};
      end
      if (!lookup_valid || lookup_taken) begin
        lookup_valid = $urandom_range(3) == 0;
        set = $urandom_range(3);
        lookup_key = key_for(set * 97, $urandom_range(7));
      end
      @(posedge clk);
      if (n % 5000 == 4999)
        $display("predictor: %0d operations, %0d passed, %0d failed", n + 1, passed, failed);
    end
    @(negedge clk);
    update_valid = 1'b0;
    lookup_valid = 1'b0;
    drain();
    check(expected.size() == 0, "every lookup answered");
    check(hits > 100 && hits < lookups - 100, $sformatf("%0d hits over %0d lookups", hits, lookups
          ));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "predictor unit test failed");
    $finish;
  end

endmodule
