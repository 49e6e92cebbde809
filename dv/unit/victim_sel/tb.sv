// Victim selector unit testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned RANDOM_PLACEMENTS = 20000;
  localparam int unsigned RANDOM_BLOCK_MISSES = 20000;
  localparam int unsigned MODEL_WAYS = 16;

  typedef int way_array_t[MODEL_WAYS];

  import "DPI-C" function void plc_ref_place(
    input int tags,
    input int valid[MODEL_WAYS],
    input int start[MODEL_WAYS],
    input int size[MODEL_WAYS],
    input int rank[MODEL_WAYS],
    input int policy,
    input int need,
    output int place,
    output int evict_mask
  );

  import "DPI-C" function void plc_ref_bm_case(
    input int tags,
    input int valid[MODEL_WAYS],
    input int start[MODEL_WAYS],
    input int size[MODEL_WAYS],
    input int way,
    output int bm_case,
    output int neighbor,
    output int new_start
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic vsel_valid_in;
  vsel_req_t vsel_req;
  logic vsel_valid_out;
  vsel_result_t vsel_result;
  logic bm_valid_in;
  bm_req_t bm_req;
  logic bm_valid_out;
  bm_result_t bm_result;

  plc_victim_sel dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .vsel_valid_i (vsel_valid_in),
      .vsel_req_i   (vsel_req),
      .vsel_valid_o (vsel_valid_out),
      .vsel_result_o(vsel_result),
      .bm_valid_i   (bm_valid_in),
      .bm_req_i     (bm_req),
      .bm_valid_o   (bm_valid_out),
      .bm_result_o  (bm_result)
  );

  // Expected results in issue order
  typedef struct {
    int place;
    int evict;
    int way;
    string name;
  } place_expect_t;

  typedef struct {
    int bm_case;
    int neighbor;
    int new_start;
    int way;
  } bm_expect_t;

  place_expect_t place_queue[$];
  bm_expect_t bm_queue[$];
  int passed = 0;
  int failed = 0;
  int issued_cycles = 0;

  // Random layout of count residents over the row
  task automatic random_layout(input int count, input int max_size, input bit equal_size,
                               output way_array_t valid, output way_array_t start,
                               output way_array_t size, output way_array_t rank);
    int sizes[$];
    int gaps[$];
    int ways[$];
    int order[$];
    int total;
    int free_slots;
    int slot;
    for (int i = 0; i < MODEL_WAYS; i++) begin
      valid[i] = 0;
      start[i] = 0;
      size[i]  = 0;
      rank[i]  = 0;
    end
    if (count == 0) return;

    // Draw sizes that fit the row
    total = 0;
    for (int i = 0; i < count; i++) begin
      int limit;
      int value;
      limit = max_size;
      if (limit > 256 - total - (count - 1 - i)) limit = 256 - total - (count - 1 - i);
      value = equal_size && i > 0 ? sizes[0] : 1 + $urandom_range(limit - 1);
      if (value > limit) value = limit;
      sizes.push_back(value);
      total += value;
    end

    // Spread the free slots into gaps
    free_slots = 256 - total;
    for (int i = 0; i < count; i++) gaps.push_back(0);
    if ($urandom_range(3) == 0) begin
      gaps[$urandom_range(count-1)] = free_slots;
    end else begin
      for (int s = 0; s < free_slots; s++) gaps[$urandom_range(count-1)]++;
    end

    // Assign ways and ranks at random
    for (int i = 0; i < TAGS; i++) ways.push_back(i);
    ways.shuffle();
    for (int i = 0; i < count; i++) order.push_back(i);
    order.shuffle();
    slot = $urandom_range(255);
    for (int i = 0; i < count; i++) begin
      int way;
      way = ways[i];
      valid[way] = 1;
      start[way] = slot % 256;
      size[way] = sizes[i];
      rank[way] = order[i];
      slot += sizes[i] + gaps[i];
    end
  endtask

  // Every tag valid with equal sizes and equal gaps
  task automatic regular_layout(output way_array_t valid, output way_array_t start,
                                output way_array_t size, output way_array_t rank);
    int pitch;
    int length;
    int offset;
    int order  [$];
    pitch  = 256 / TAGS;
    length = 1 + $urandom_range(pitch - 1);
    offset = $urandom_range(255);
    for (int i = 0; i < TAGS; i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < MODEL_WAYS; i++) begin
      valid[i] = int'(i < TAGS);
      start[i] = i < TAGS ? (offset + pitch * i) % 256 : 0;
      size[i]  = i < TAGS ? length : 0;
      rank[i]  = i < TAGS ? order[i] : 0;
    end
  endtask

  // Drive one placement and record the model's answer
  task automatic issue_place(input way_array_t valid, input way_array_t start,
                             input way_array_t size, input way_array_t rank, input int policy,
                             input int need, input string name);
    place_expect_t expect_item;
    int place;
    int evict;
    plc_ref_place(TAGS, valid, start, size, rank, policy, need, place, evict);
    expect_item.place = place;
    expect_item.evict = evict;
    expect_item.way   = -1;
    for (int i = TAGS - 1; i >= 0; i--) begin
      if (evict == 0 && valid[i] == 0) expect_item.way = i;
      if (evict[i]) expect_item.way = i;
    end
    expect_item.name = name;
    place_queue.push_back(expect_item);
    vsel_valid_in = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      vsel_req.valid[i] = valid[i][0];
      vsel_req.start[i] = SLOT_W'(start[i]);
      vsel_req.size[i]  = (SLOT_W + 1)'(size[i]);
      vsel_req.rank[i]  = RANK_W'(rank[i]);
    end
    vsel_req.policy = policy_e'(policy);
    vsel_req.need   = (SLOT_W + 1)'(need);
  endtask

  task automatic issue_bm(input way_array_t valid, input way_array_t start, input way_array_t size,
                          input int way);
    bm_expect_t expect_item;
    int bm_case;
    int neighbor;
    int new_start;
    plc_ref_bm_case(TAGS, valid, start, size, way, bm_case, neighbor, new_start);
    expect_item.bm_case = bm_case;
    expect_item.neighbor = neighbor;
    expect_item.new_start = new_start;
    expect_item.way = way;
    bm_queue.push_back(expect_item);
    bm_valid_in = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      bm_req.valid[i] = valid[i][0];
      bm_req.start[i] = SLOT_W'(start[i]);
      bm_req.size[i]  = (SLOT_W + 1)'(size[i]);
    end
    bm_req.way = WAY_W'(way);
  endtask

  // Compare results as they leave the selector
  always @(posedge clk) begin
    if (rst_n && vsel_valid_out) begin
      place_expect_t expect_item;
      expect_item = place_queue.pop_front();
      if (int'(vsel_result.place) == expect_item.place && int'(vsel_result.evict) == expect_item.evict &&
          int'(vsel_result.way) == expect_item.way) begin
        passed++;
      end else begin
        failed++;
        $display(
            "FAIL placement %s: got place %0d evict %h way %0d, expected place %0d evict %h way %0d",
            expect_item.name, vsel_result.place, vsel_result.evict, vsel_result.way,
            expect_item.place, expect_item.evict, expect_item.way);
      end
    end
    if (rst_n && bm_valid_out) begin
      bm_expect_t expect_item;
      int neighbor;
      expect_item = bm_queue.pop_front();
      neighbor = int'(bm_result.neighbor);
      if (int'(bm_result.bm_case) == expect_item.bm_case &&
          (expect_item.bm_case == 0 || neighbor == expect_item.neighbor) &&
          (expect_item.bm_case != 1 || int'(bm_result.new_start) == expect_item.new_start)) begin
        passed++;
      end else begin
        failed++;
        $display(
            "FAIL block miss on way %0d: got case %0d neighbour %0d start %0d, expected case %0d neighbour %0d start %0d",
            expect_item.way, bm_result.bm_case, neighbor, bm_result.new_start, expect_item.bm_case,
            expect_item.neighbor, expect_item.new_start);
      end
    end
  end

  // Figure 2.2 of the reference: A..H of 32 slots each, a miss twice their size
  task automatic figure_example();
    way_array_t valid;
    way_array_t start;
    way_array_t size;
    way_array_t rank;
    int ranks[8] = '{4, 6, 1, 7, 2, 3, 5, 0};
    string names[3] = '{"figure 2.2 LRU+", "figure 2.2 MaxAvg", "figure 2.2 MaxMin"};
    int expect_evict[3] = '{32'h18, 32'h03, 32'h03};
    int expect_place[3] = '{96, 0, 0};
    for (int i = 0; i < MODEL_WAYS; i++) begin
      valid[i] = int'(i < 8);
      start[i] = i < 8 ? 32 * i : 0;
      size[i]  = i < 8 ? 32 : 0;
      rank[i]  = i < 8 ? ranks[i] : 0;
    end
    for (int policy = 0; policy < 3; policy++) begin
      int place;
      int evict;
      plc_ref_place(8, valid, start, size, rank, policy, 64, place, evict);
      if (evict == expect_evict[policy] && place == expect_place[policy]) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL %s: model gives place %0d evict %h", names[policy], place, evict);
      end
      if (TAGS == 8) begin
        @(negedge clk);
        issue_place(valid, start, size, rank, policy, 64, names[policy]);
        @(negedge clk);
        vsel_valid_in = 1'b0;
      end
    end
  endtask

  initial begin
    way_array_t valid;
    way_array_t start;
    way_array_t size;
    way_array_t rank;
    vsel_valid_in = 1'b0;
    bm_valid_in = 1'b0;
    vsel_req = '0;
    bm_req = '0;
    void'($urandom(32'h5EED_0001));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("victim_sel: worked example of figure 2.2");
    figure_example();
    repeat (VSEL_LATENCY + 1) @(negedge clk);
    $display("victim_sel: %0d passed, %0d failed after the worked example", passed, failed);

    $display("victim_sel: %0d random placements and %0d random block misses", RANDOM_PLACEMENTS,
             RANDOM_BLOCK_MISSES);
    for (int n = 0; n < RANDOM_PLACEMENTS || n < RANDOM_BLOCK_MISSES; n++) begin
      int count;
      int mode;
      @(negedge clk);
      vsel_valid_in = 1'b0;
      bm_valid_in = 1'b0;
      mode = $urandom_range(3);
      count = (mode == 0) ? TAGS : $urandom_range(TAGS);
      if (n < RANDOM_PLACEMENTS && mode == 3) begin
        regular_layout(valid, start, size, rank);
        issue_place(valid, start, size, rank, $urandom_range(2), 1 + $urandom_range(SB_LINES - 1),
                    $sformatf("regular %0d", n));
      end else if (n < RANDOM_PLACEMENTS) begin
        random_layout(count, mode == 1 ? 16 : 64, mode == 2, valid, start, size, rank);
        issue_place(valid, start, size, rank, $urandom_range(2), 1 + $urandom_range(SB_LINES - 1),
                    $sformatf("random %0d", n));
      end
      if (n < RANDOM_BLOCK_MISSES) begin
        int way;
        count = (count == 0) ? 1 : count;
        random_layout(count, $urandom_range(1) != 0 ? 24 : 64, 1'b0, valid, start, size, rank);
        do way = $urandom_range(TAGS - 1); while (valid[way] == 0);
        issue_bm(valid, start, size, way);
      end
      issued_cycles++;
      if (n % 5000 == 4999)
        $display("victim_sel: %0d issued, %0d passed, %0d failed", n + 1, passed, failed);
    end
    @(negedge clk);
    vsel_valid_in = 1'b0;
    bm_valid_in   = 1'b0;
    repeat (VSEL_LATENCY + 2) @(negedge clk);

    if (place_queue.size() != 0 || bm_queue.size() != 0) begin
      failed++;
      $display("FAIL %0d placements and %0d block misses never answered", place_queue.size(),
               bm_queue.size());
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "victim_sel unit test failed");
    $finish;
  end

endmodule
