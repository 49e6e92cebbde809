// Victim selector stage proof harness

module plc_vsel_stage_props
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
#(
    // 1 checks the stage 1 registers against the request, 2 checks the result against the
    // stage 1 registers, which the task script cuts free
    parameter int STAGE         = 1,
    parameter bit CHECK_OVERLAP = 1'b1,
    parameter bit CHECK_MAX_MIN = 1'b1,
    parameter bit CHECK_LRU     = 1'b1,
    // Fixed policy for stage 2 (-1 for any)
    parameter int POLICY        = -1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      vsel_valid_i,
    input vsel_req_t vsel_req_i
);

  logic         vsel_valid_o;
  vsel_result_t vsel_result_o;
  logic         bm_valid_o;
  bm_result_t   bm_result_o;

  plc_victim_sel dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vsel_valid_i (vsel_valid_i),
      .vsel_req_i   (vsel_req_i),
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
  assume property (@(posedge clk_i) !vsel_valid_i || layout_ok(vsel_req_i));

  // Gather the stage 1 registers
  logic    listed;
  sorted_t list;

  assign listed          = dut.u_place.r1_valid_q;
  assign list.count      = dut.u_place.r1_count_q;
  assign list.any_free   = dut.u_place.r1_any_free_q;
  assign list.free_way   = dut.u_place.r1_free_way_q;
  assign list.lru_pos    = dut.u_place.r1_lru_pos_q;
  assign list.policy     = dut.u_place.r1_policy_q;
  assign list.need       = dut.u_place.r1_need_q;
  assign list.way        = dut.u_place.r1_way_q;
  assign list.start      = dut.u_place.r1_start_q;
  assign list.stop       = dut.u_place.r1_end_q;
  assign list.first_size = dut.u_place.r1_first_size_q;
  assign list.rank       = dut.u_place.r1_rank_q;

  if (STAGE == 1) begin : g_sort
    // Hold the request one cycle
    vsel_req_t req_q;
    logic      pending_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
      end else begin
        pending_q <= vsel_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      req_q <= vsel_req_i;
    end

    a_listed :
    assert property (@(posedge clk_i) !rst_ni || listed == pending_q);

    // Check the list is in slot order and matches the request
    a_sorted :
    assert property (@(posedge clk_i) !listed || sorted_ok(list));

    a_sorted_from :
    assert property (@(posedge clk_i) !listed || sorted_from(req_q, list));

    c_sorted_free :
    cover property (@(posedge clk_i) listed && list.any_free && list.count > 2);
  end else begin : g_choice
    sorted_t      list_free;
    logic   [1:0] listed_q;
    sorted_t [1:0] list_q;
    vsel_req_t    req;
    vsel_result_t res;
    logic         max_min_case;
    logic         lru_case;

    // Cut stage 1: any legal list
    always_comb begin
      list_free = list;
      if (POLICY >= 0) list_free.policy = policy_e'(POLICY);
    end

    assume property (@(posedge clk_i) !listed || (sorted_ok(list) && list == list_free));

    // Carry the list to the result
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        listed_q <= '0;
      end else begin
        listed_q <= {listed_q[0], listed};
      end
    end

    always_ff @(posedge clk_i) begin
      list_q <= {list_q[0], list};
    end

    assign req = sorted_request(list_q[1]);
    assign res = sorted_result(list_q[1], vsel_result_o);
    assign max_min_case = full_equal(req) && req.policy == POLICY_MAX_MIN;
    assign lru_case = full_equal(req) && req.policy == POLICY_LRU_EXPAND;

    a_latency :
    assert property (@(posedge clk_i) !rst_ni || vsel_valid_o == listed_q[1]);

    // Check slot non-overlap
    if (CHECK_OVERLAP) begin : g_overlap
      a_no_overlap :
      assert property (@(posedge clk_i) !listed_q[1] || placed_clear(req, res));

      a_evict_valid :
      assert property (@(posedge clk_i) !listed_q[1] || sorted_evict_ok(list_q[1], vsel_result_o));

      a_way_free :
      assert property (@(posedge clk_i) !listed_q[1] || way_ok(req, res));

      c_hole :
      cover property (@(posedge clk_i) listed_q[1] && list_q[1].count > 2 && res.evict == '0);
    end

    // Check MAX_MIN keeps the most recent residents
    if (CHECK_MAX_MIN) begin : g_max_min
      a_max_min_kept :
      assert property (@(posedge clk_i) !(listed_q[1] && max_min_case) ||
                       ranks_kept(req, res, max_min_kept(longest_run(req, way_order()))));
    end

    // Check LRU_EXPAND keeps the most recent resident
    if (CHECK_LRU) begin : g_lru
      a_lru_kept :
      assert property (@(posedge clk_i) !(listed_q[1] && lru_case) ||
                       ranks_kept(req, res, count_t'(1)));
    end
  end

endmodule
