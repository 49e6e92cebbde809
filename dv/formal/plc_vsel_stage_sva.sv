// Victim selector stage contract checker

module plc_vsel_stage_sva
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 valid_i,
    input vsel_req_t                            req_i,
    input logic         [NUM_W-1:0]             count,
    input logic         [ TAGS-1:0][ NUM_W-1:0] pos,
    input logic                                 r1_valid_q,
    input logic         [NUM_W-1:0]             r1_count_q,
    input logic                                 r1_any_free_q,
    input logic         [WAY_W-1:0]             r1_free_way_q,
    input logic         [NUM_W-1:0]             r1_lru_pos_q,
    input policy_e                              r1_policy_q,
    input logic         [ SLOT_W:0]             r1_need_q,
    input logic         [  EXT-1:0][ WAY_W-1:0] r1_way_q,
    input logic         [  EXT-1:0][SLOT_W-1:0] r1_start_q,
    input logic         [  EXT-1:0][SLOT_W-1:0] r1_end_q,
    input logic         [ SLOT_W:0]             r1_first_size_q,
    input logic         [  EXT-1:0][RANK_W-1:0] r1_rank_q,
    input logic                                 r2_valid_q,
    input logic         [NUM_W-1:0]             r2_count_q,
    input logic                                 r2_any_free_q,
    input logic         [WAY_W-1:0]             r2_free_way_q,
    input policy_e                              r2_policy_q,
    input logic         [ SLOT_W:0]             r2_need_q,
    input logic         [ TAGS-1:0]             r2_fit_q,
    input logic         [ TAGS-1:0][  SLOT_W:0] r2_gap_q,
    input logic         [ TAGS-1:0][SLOT_W-1:0] r2_gap_place_q,
    input logic         [ TAGS-1:0]             r2_cand_q,
    input logic         [ TAGS-1:0][  SLOT_W:0] r2_run_span_q,
    input logic         [ TAGS-1:0][SLOT_W-1:0] r2_run_place_q,
    input logic         [ TAGS-1:0][ NUM_W-1:0] r2_run_len_q,
    input logic         [ TAGS-1:0][RANK_W-1:0] r2_run_min_q,
    input logic         [ TAGS-1:0][ SUM_W-1:0] r2_run_sum_q,
    input logic         [ TAGS-1:0][  TAGS-1:0] r2_run_mask_q,
    input logic         [ TAGS-1:0][ NUM_W-1:0] r2_left_pos_q,
    input logic         [ TAGS-1:0][  SLOT_W:0] r2_left_reach_q,
    input logic         [ TAGS-1:0][  SLOT_W:0] r2_right_reach_q,
    input logic         [ TAGS-1:0][  TAGS-1:0] r2_left_mask_q,
    input logic         [ TAGS-1:0][  TAGS-1:0] r2_right_mask_q,
    input logic         [ TAGS-1:0][SLOT_W-1:0] r2_left_place_q,
    input logic         [ TAGS-1:0][SLOT_W-1:0] r2_left_first_q,
    input logic                                 valid_o,
    input vsel_result_t                         result_o
);

  int unsigned  position_checks;
  int unsigned  sort_checks;
  int unsigned  choice_checks;
  int unsigned  pick_checks;
  int unsigned  result_checks;
  int unsigned  failures = 0;

  sorted_t      list;
  choice_t      choice;
  sorted_t      list_q          [2];
  vsel_req_t    list_req;
  vsel_result_t list_res;
  logic         max_min_case;
  logic         lru_case;

  assign list = '{
          count: r1_count_q,
          any_free: r1_any_free_q,
          free_way: r1_free_way_q,
          lru_pos: r1_lru_pos_q,
          policy: r1_policy_q,
          need: r1_need_q,
          way: r1_way_q,
          start: r1_start_q,
          stop: r1_end_q,
          first_size: r1_first_size_q,
          rank: r1_rank_q
      };

  assign choice = '{
          count: r2_count_q,
          any_free: r2_any_free_q,
          free_way: r2_free_way_q,
          policy: r2_policy_q,
          need: r2_need_q,
          fit: r2_fit_q,
          gap: r2_gap_q,
          gap_place: r2_gap_place_q,
          cand: r2_cand_q,
          run_span: r2_run_span_q,
          run_place: r2_run_place_q,
          run_len: r2_run_len_q,
          run_min: r2_run_min_q,
          run_sum: r2_run_sum_q,
          run_mask: r2_run_mask_q,
          left_pos: r2_left_pos_q,
          left_reach: r2_left_reach_q,
          right_reach: r2_right_reach_q,
          left_mask: r2_left_mask_q,
          right_mask: r2_right_mask_q,
          left_place: r2_left_place_q,
          left_first: r2_left_first_q
      };

  // Carry the list to the result
  always @(posedge clk_i) begin
    list_q[0] <= list;
    list_q[1] <= list_q[0];
  end

  assign list_req = sorted_request(list_q[1]);
  assign list_res = sorted_result(list_q[1], result_o);
  assign max_min_case = full_equal(list_req) && list_req.policy == POLICY_MAX_MIN;
  assign lru_case = full_equal(list_req) && list_req.policy == POLICY_LRU_EXPAND;

  // Count checked requests and lists
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_checks <= 0;
      sort_checks <= 0;
      choice_checks <= 0;
      pick_checks <= 0;
      result_checks <= 0;
    end else begin
      if (valid_i) begin
        position_checks <= position_checks + 1;
        sort_checks <= sort_checks + 1;
      end
      if (r1_valid_q) begin
        choice_checks <= choice_checks + 1;
        result_checks <= result_checks + 1;
      end
      if (r2_valid_q) begin
        pick_checks <= pick_checks + 1;
      end
    end
  end

  // Check the slot-order positions
  a_positions :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> positions_ok(
      req_i, count, pos
  ))
  else begin
    failures++;
    $display("ERROR: positions do not match: request %p count %0d positions %p", req_i, count, pos);
  end

  // Check stage 1 holds the request in slot order
  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> r1_valid_q && sorted_ok(
      list
  ) && sorted_from(
      $past(req_i), list
  ))
  else begin
    failures++;
    $display("ERROR: stage 1 list does not match: request %p list %p", $past(req_i), list);
  end

  // Check stage 2 against the stage 1 list
  a_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r1_valid_q |=> r2_valid_q && choice_copy_ok(
      list_q[0], choice
  ) && choice_fit_ok(
      list_q[0], choice
  ) && choice_run_ok(
      list_q[0], choice
  ) && choice_steps_ok(
      list_q[0], choice
  ) && choice_lru_ok(
      list_q[0], choice
  ) && choice_max_min_ok(
      list_q[0], choice
  ))
  else begin
    failures++;
    $display("ERROR: stage 2 does not match the list: list %p stage 2 %p", list_q[0], choice);
  end

  // Check the result is a stage 2 candidate, and under MAX_MIN one with the largest minimum
  a_result_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r2_valid_q |=> valid_o && result_pick_ok(
      $past(choice), result_o
  ) && ($past(choice.policy) != POLICY_MAX_MIN || result_best_ok(
      $past(choice), result_o
  )))
  else begin
    failures++;
    $display("ERROR: result is no candidate: stage 2 %p result %p", $past(choice), result_o);
  end

  // Check the result against the stage 1 list
  a_list_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r1_valid_q |-> ##2 valid_o && placed_clear(
      list_req, list_res
  ) && sorted_evict_ok(
      list_q[1], result_o
  ) && way_ok(
      list_req, list_res
  ))
  else begin
    failures++;
    $display("ERROR: placement overlaps the list: list %p result %p", list_q[1], result_o);
  end

  a_list_max_min_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r1_valid_q |-> ##2 !max_min_case ||
                   ranks_kept(
      list_req, list_res, max_min_kept(longest_run(list_req, way_order()))
  ))
  else begin
    failures++;
    $display("ERROR: MAX_MIN evicts a protected resident: list %p result %p", list_q[1], result_o);
  end

  a_list_lru_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r1_valid_q |-> ##2 !lru_case || ranks_kept(
      list_req, list_res, count_t'(1)
  ))
  else begin
    failures++;
    $display("ERROR: LRU_EXPAND evicts rank 0: list %p result %p", list_q[1], result_o);
  end

endmodule
