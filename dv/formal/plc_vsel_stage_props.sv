// Victim selector stage proof harness

module plc_vsel_stage_props
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
#(
    // Stage under proof, with the registers before it cut free:
    // 0 slot-order positions, 1 stage 1 registers, 2 result from stage 1 registers,
    // 3 stage 2 registers from stage 1 registers, 4 result from stage 2 registers
    parameter int STAGE         = 1,
    parameter bit CHECK_OVERLAP = 1'b1,
    parameter bit CHECK_MAX_MIN = 1'b1,
    parameter bit CHECK_LRU     = 1'b1,
    // Fixed policy for stages 2 to 4 (-1 for any)
    parameter int POLICY        = -1,
    // Part of the stage 1 list to check (0 for all): 1 head, 2 entries, 3 order, or of the stage 2
    // registers: 1 gaps, 2 runs, 3 expansion, 4 MAX_MIN
    parameter int PART          = 0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      vsel_valid_i,
    input vsel_req_t vsel_req_i,
    // Free list for the stage 4 cut
    input sorted_t   list_i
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
  always_comb begin
    assume (!vsel_valid_i || layout_ok(vsel_req_i));
  end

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

  // Gather the stage 2 registers
  logic    chosen;
  choice_t choice;

  assign chosen             = dut.u_place.r2_valid_q;
  assign choice.count       = dut.u_place.r2_count_q;
  assign choice.any_free    = dut.u_place.r2_any_free_q;
  assign choice.free_way    = dut.u_place.r2_free_way_q;
  assign choice.policy      = dut.u_place.r2_policy_q;
  assign choice.need        = dut.u_place.r2_need_q;
  assign choice.fit         = dut.u_place.r2_fit_q;
  assign choice.gap         = dut.u_place.r2_gap_q;
  assign choice.gap_place   = dut.u_place.r2_gap_place_q;
  assign choice.cand        = dut.u_place.r2_cand_q;
  assign choice.run_span    = dut.u_place.r2_run_span_q;
  assign choice.run_place   = dut.u_place.r2_run_place_q;
  assign choice.run_len     = dut.u_place.r2_run_len_q;
  assign choice.run_min     = dut.u_place.r2_run_min_q;
  assign choice.run_sum     = dut.u_place.r2_run_sum_q;
  assign choice.run_mask    = dut.u_place.r2_run_mask_q;
  assign choice.left_pos    = dut.u_place.r2_left_pos_q;
  assign choice.left_reach  = dut.u_place.r2_left_reach_q;
  assign choice.right_reach = dut.u_place.r2_right_reach_q;
  assign choice.left_mask   = dut.u_place.r2_left_mask_q;
  assign choice.right_mask  = dut.u_place.r2_right_mask_q;
  assign choice.left_place  = dut.u_place.r2_left_place_q;
  assign choice.left_first  = dut.u_place.r2_left_first_q;

  if (STAGE == 0) begin : g_positions
    // Check the positions the sort network computes
    always_comb begin
      a_positions : assert (!vsel_valid_i || positions_ok(vsel_req_i, dut.u_place.count, dut.u_place.pos));
    end
  end else if (STAGE == 1) begin : g_sort
    // Cut the positions: any legal ones
    always_comb begin
      assume (!vsel_valid_i || positions_ok(vsel_req_i, dut.u_place.count, dut.u_place.pos));
    end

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

    always_comb begin
      a_listed : assert (!rst_ni || listed == pending_q);
    end

    // Check the list is in slot order and matches the request
    always_comb begin
      if (PART == 0 || PART == 1) a_sorted_head : assert (!listed || sorted_head_ok(list));
      if (PART == 0 || PART == 2) begin
        a_sorted_entries : assert (!listed || sorted_entries_ok(list));
        a_sorted_from : assert (!listed || sorted_from(req_q, list));
      end
      if (PART == 0 || PART == 3) a_sorted_order : assert (!listed || sorted_order_ok(list));
    end

    always_comb begin
      c_sorted_free : cover (listed && list.any_free && list.count > 2);
    end
  end else if (STAGE == 3) begin : g_runs
    logic    listed_q;
    sorted_t list_q;

    // Cut stage 1: any legal list
    always_comb begin
      assume (!listed || sorted_ok(list));
    end

    // Carry the list to stage 2
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        listed_q <= 1'b0;
      end else begin
        listed_q <= listed;
      end
    end

    always_ff @(posedge clk_i) begin
      list_q <= list;
    end

    // Check stage 2 against the list
    always_comb begin
      a_chosen : assert (!rst_ni || chosen == listed_q);
      a_choice_copy : assert (!chosen || choice_copy_ok(list_q, choice));
      if (PART == 0 || PART == 1) a_choice_fit : assert (!chosen || choice_fit_ok(list_q, choice));
      if (PART == 0 || PART == 2) a_choice_run : assert (!chosen || choice_run_ok(list_q, choice));
      if (PART == 0 || PART == 3) a_choice_lru : assert (!chosen || choice_lru_ok(list_q, choice));
      if (PART == 0 || PART == 4) begin
        a_choice_max_min : assert (!chosen || choice_max_min_ok(list_q, choice));
      end
    end
  end else if (STAGE == 4) begin : g_result
    logic         chosen_q;
    sorted_t      list_q;
    vsel_req_t    req;
    vsel_result_t res;
    logic         max_min_case;
    logic         lru_case;

    // Cut stage 2: the registers any legal list gives
    always_comb begin
      assume (!chosen || (sorted_ok(list_i) && choice_copy_ok(list_i, choice)));
      assume (!chosen || (choice_fit_ok(list_i, choice) && choice_run_ok(list_i, choice)));
      assume (!chosen || (choice_lru_ok(list_i, choice) && choice_max_min_ok(list_i, choice)));
      if (POLICY >= 0) assume (!chosen || list_i.policy == policy_e'(POLICY));
    end

    // Carry the list to the result
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chosen_q <= 1'b0;
      end else begin
        chosen_q <= chosen;
      end
    end

    always_ff @(posedge clk_i) begin
      list_q <= list_i;
    end

    assign req = sorted_request(list_q);
    assign res = sorted_result(list_q, vsel_result_o);
    assign max_min_case = full_equal(req) && req.policy == POLICY_MAX_MIN;
    assign lru_case = full_equal(req) && req.policy == POLICY_LRU_EXPAND;

    // Check the result against the list
    always_comb begin
      a_result : assert (!rst_ni || vsel_valid_o == chosen_q);
      if (CHECK_OVERLAP) begin
        a_no_overlap : assert (!chosen_q || placed_clear(req, res));
        a_evict_valid : assert (!chosen_q || sorted_evict_ok(list_q, vsel_result_o));
        a_way_free : assert (!chosen_q || way_ok(req, res));
      end
      if (CHECK_MAX_MIN) begin
        a_max_min_kept :
        assert (!(chosen_q && max_min_case) ||
                ranks_kept(req, res, max_min_kept(longest_run(req, way_order()))));
      end
      if (CHECK_LRU) begin
        a_lru_kept : assert (!(chosen_q && lru_case) || ranks_kept(req, res, count_t'(1)));
      end
    end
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

    always_comb begin
      assume (!listed || (sorted_ok(list) && list == list_free));
    end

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

    always_comb begin
      a_latency : assert (!rst_ni || vsel_valid_o == listed_q[1]);
    end

    // Check slot non-overlap
    if (CHECK_OVERLAP) begin : g_overlap
      always_comb begin
        a_no_overlap : assert (!listed_q[1] || placed_clear(req, res));
      end

      always_comb begin
        a_evict_valid : assert (!listed_q[1] || sorted_evict_ok(list_q[1], vsel_result_o));
      end

      always_comb begin
        a_way_free : assert (!listed_q[1] || way_ok(req, res));
      end

      always_comb begin
        c_hole : cover (listed_q[1] && list_q[1].count > 2 && res.evict == '0);
      end
    end

    // Check MAX_MIN keeps the most recent residents
    if (CHECK_MAX_MIN) begin : g_max_min
      always_comb begin
        a_max_min_kept : assert (!(listed_q[1] && max_min_case) || ranks_kept(req, res, max_min_kept(longest_run(req, way_order()))));
      end
    end

    // Check LRU_EXPAND keeps the most recent resident
    if (CHECK_LRU) begin : g_lru
      always_comb begin
        a_lru_kept : assert (!(listed_q[1] && lru_case) || ranks_kept(req, res, count_t'(1)));
      end
    end
  end

endmodule
