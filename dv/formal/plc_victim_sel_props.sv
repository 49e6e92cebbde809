// Victim selector proof harness

module plc_victim_sel_props
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
#(
    parameter bit CHECK_OVERLAP = 1'b1,
    parameter bit CHECK_MAX_MIN = 1'b1,
    parameter bit CHECK_LRU     = 1'b1,
    // Cuts: a fixed policy (-1 for any), every tag valid with one fixed size (-1 for one free
    // size, 0 for any layout), and ways numbered in slot order
    parameter int POLICY        = -1,
    parameter int SIZE          = 0,
    parameter bit SORTED        = 1'b0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      vsel_valid_i,
    input vsel_req_t vsel_req_i
);

  localparam int unsigned LAST = VSEL_LATENCY - 1;

  logic         vsel_valid_o;
  vsel_result_t vsel_result_o;
  logic         bm_valid_o;
  bm_result_t   bm_result_o;

  // Apply the cuts
  vsel_req_t    request;

  always_comb begin
    request = vsel_req_i;
    if (POLICY >= 0) begin
      request.policy = policy_e'(POLICY);
    end
    if (SIZE != 0) begin
      request.valid = '1;
      for (int i = 0; i < TAGS; i++) begin
        request.size[i] = (SIZE > 0) ? (SLOT_W + 1)'(SIZE) : vsel_req_i.size[0];
      end
    end
  end

  plc_victim_sel dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vsel_valid_i (vsel_valid_i),
      .vsel_req_i   (request),
      .vsel_valid_o (vsel_valid_o),
      .vsel_result_o(vsel_result_o),
      .bm_valid_i   (1'b0),
      .bm_req_i     ('0),
      .bm_valid_o   (bm_valid_o),
      .bm_result_o  (bm_result_o)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) rst_ni == started_q);

  // Requests as the tag pipeline sends them
  assume property (@(posedge clk_i) !vsel_valid_i || layout_ok(request));

  if (SORTED) begin : g_sorted
    assume property (@(posedge clk_i) !vsel_valid_i || ways_sorted(request));
  end

  // Classify each request on entry
  logic   max_min_case;
  logic   lru_case;
  count_t kept;

  assign max_min_case = full_equal(request) && request.policy == POLICY_MAX_MIN;
  assign lru_case = full_equal(request) && request.policy == POLICY_LRU_EXPAND;
  assign kept = max_min_case ? max_min_kept(
      longest_run(request, SORTED ? way_order() : slot_order(request))
  ) : count_t'(1);

  // Carry each request alongside the selector pipeline
  logic      [LAST:0] pending_q;
  vsel_req_t [LAST:0] req_q;
  logic      [LAST:0] max_min_q;
  logic      [LAST:0] lru_q;
  count_t    [LAST:0] kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[LAST-1:0], vsel_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    req_q     <= {req_q[LAST-1:0], request};
    max_min_q <= {max_min_q[LAST-1:0], max_min_case};
    lru_q     <= {lru_q[LAST-1:0], lru_case};
    kept_q    <= {kept_q[LAST-1:0], kept};
  end

  // Check the fixed latency
  a_latency :
  assert property (@(posedge clk_i) !rst_ni || vsel_valid_o == pending_q[LAST]);

  // Check slot non-overlap
  if (CHECK_OVERLAP) begin : g_overlap
    a_no_overlap :
    assert property (@(posedge clk_i) !pending_q[LAST] || placed_clear(req_q[LAST], vsel_result_o));

    a_evict_valid :
    assert property (@(posedge clk_i) !pending_q[LAST] ||
                     (vsel_result_o.evict & ~req_q[LAST].valid) == '0);

    a_way_free :
    assert property (@(posedge clk_i) !pending_q[LAST] || way_ok(req_q[LAST], vsel_result_o));

    c_evict :
    cover property (@(posedge clk_i) pending_q[LAST] && vsel_result_o.evict != '0);

    // Reach a placement into a hole, which needs a free tag
    if (SIZE == 0) begin : g_hole
      c_hole :
      cover property (@(posedge clk_i) pending_q[LAST] && vsel_result_o.evict == '0 && $countones(
          req_q[LAST].valid
      ) > 2);
    end
  end

  // Check MAX_MIN keeps the most recent residents
  if (CHECK_MAX_MIN) begin : g_max_min
    a_max_min_kept :
    assert property (@(posedge clk_i) !(pending_q[LAST] && max_min_q[LAST]) || ranks_kept(
        req_q[LAST], vsel_result_o, kept_q[LAST]
    ));

    c_max_min_kept :
    cover property (@(posedge clk_i) pending_q[LAST] && max_min_q[LAST] && kept_q[LAST] > 2);
  end

  // Check LRU_EXPAND keeps the most recent resident
  if (CHECK_LRU) begin : g_lru
    a_lru_kept :
    assert property (@(posedge clk_i) !(pending_q[LAST] && lru_q[LAST]) || ranks_kept(
        req_q[LAST], vsel_result_o, count_t'(1)
    ));

    c_lru_kept :
    cover property (@(posedge clk_i) pending_q[LAST] && lru_q[LAST]);
  end

endmodule
