// Victim selector stage proof harness

module plc_vsel_stage_props
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
#(
    // Stage logic under proof, with the signals that feed it cut free by the task script:
    // 0 positions, 1 stage 1 inputs, 2 result from the stage 1 registers (over the pipeline),
    // 3 stage 2 inputs, 4 result, 5 register transfer
    parameter int STAGE  = 1,
    // Contract part to check (0 for all). Stage 1: 1 head, 2 entries, 3 order.
    // Stage 3: 1 gaps, 2 runs, 3 expansion, 4 MAX_MIN, 5 expansion steps. Stage 4: 1 holes
    // only, 2 run order, 3 best MAX_MIN run.
    parameter int PART   = 0,
    // List entry, stage 2 gap, run or expansion to check (-1 for all)
    parameter int INDEX  = -1,
    // Fixed policy for stages 2 and 4 (-1 for any)
    parameter int POLICY = -1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      vsel_valid_i,
    input vsel_req_t vsel_req_i,
    // Free list behind the stage 2 registers in stage 4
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

  // Gather stage 1, before and after its registers
  sorted_t list_next;
  sorted_t list;

  assign list_next.count      = dut.u_place.count;
  assign list_next.any_free   = !(&vsel_req_i.valid);
  assign list_next.free_way   = dut.u_place.free_way;
  assign list_next.lru_pos    = dut.u_place.lru_pos;
  assign list_next.policy     = vsel_req_i.policy;
  assign list_next.need       = vsel_req_i.need;
  assign list_next.way        = dut.u_place.sort_way;
  assign list_next.start      = dut.u_place.sort_start;
  assign list_next.stop       = dut.u_place.sort_end;
  assign list_next.first_size = dut.u_place.sort_size[0];
  assign list_next.rank       = dut.u_place.sort_rank;

  assign list.count           = dut.u_place.r1_count_q;
  assign list.any_free        = dut.u_place.r1_any_free_q;
  assign list.free_way        = dut.u_place.r1_free_way_q;
  assign list.lru_pos         = dut.u_place.r1_lru_pos_q;
  assign list.policy          = dut.u_place.r1_policy_q;
  assign list.need            = dut.u_place.r1_need_q;
  assign list.way             = dut.u_place.r1_way_q;
  assign list.start           = dut.u_place.r1_start_q;
  assign list.stop            = dut.u_place.r1_end_q;
  assign list.first_size      = dut.u_place.r1_first_size_q;
  assign list.rank            = dut.u_place.r1_rank_q;

  // Gather stage 2, before and after its registers
  choice_t choice_next;
  choice_t choice;

  assign choice_next.count       = dut.u_place.r1_count_q;
  assign choice_next.any_free    = dut.u_place.r1_any_free_q;
  assign choice_next.free_way    = dut.u_place.r1_free_way_q;
  assign choice_next.policy      = dut.u_place.r1_policy_q;
  assign choice_next.need        = dut.u_place.r1_need_q;
  assign choice_next.fit         = dut.u_place.fit;
  assign choice_next.gap         = dut.u_place.gap;
  assign choice_next.gap_place   = dut.u_place.gap_place;
  assign choice_next.cand        = dut.u_place.cand;
  assign choice_next.run_span    = dut.u_place.run_span;
  assign choice_next.run_place   = dut.u_place.run_place;
  assign choice_next.run_len     = dut.u_place.run_len;
  assign choice_next.run_min     = dut.u_place.run_min;
  assign choice_next.run_sum     = dut.u_place.run_sum;
  assign choice_next.run_mask    = dut.u_place.run_mask;
  assign choice_next.left_pos    = dut.u_place.left_pos;
  assign choice_next.left_reach  = dut.u_place.left_reach;
  assign choice_next.right_reach = dut.u_place.right_reach;
  assign choice_next.left_mask   = dut.u_place.left_mask;
  assign choice_next.right_mask  = dut.u_place.right_mask;
  assign choice_next.left_place  = dut.u_place.left_place;
  assign choice_next.left_first  = dut.u_place.left_first;

  assign choice.count            = dut.u_place.r2_count_q;
  assign choice.any_free         = dut.u_place.r2_any_free_q;
  assign choice.free_way         = dut.u_place.r2_free_way_q;
  assign choice.policy           = dut.u_place.r2_policy_q;
  assign choice.need             = dut.u_place.r2_need_q;
  assign choice.fit              = dut.u_place.r2_fit_q;
  assign choice.gap              = dut.u_place.r2_gap_q;
  assign choice.gap_place        = dut.u_place.r2_gap_place_q;
  assign choice.cand             = dut.u_place.r2_cand_q;
  assign choice.run_span         = dut.u_place.r2_run_span_q;
  assign choice.run_place        = dut.u_place.r2_run_place_q;
  assign choice.run_len          = dut.u_place.r2_run_len_q;
  assign choice.run_min          = dut.u_place.r2_run_min_q;
  assign choice.run_sum          = dut.u_place.r2_run_sum_q;
  assign choice.run_mask         = dut.u_place.r2_run_mask_q;
  assign choice.left_pos         = dut.u_place.r2_left_pos_q;
  assign choice.left_reach       = dut.u_place.r2_left_reach_q;
  assign choice.right_reach      = dut.u_place.r2_right_reach_q;
  assign choice.left_mask        = dut.u_place.r2_left_mask_q;
  assign choice.right_mask       = dut.u_place.r2_right_mask_q;
  assign choice.left_place       = dut.u_place.r2_left_place_q;
  assign choice.left_first       = dut.u_place.r2_left_first_q;

  if (STAGE == 0) begin : g_positions
    // Check the positions the sort network computes
    always_comb begin
      a_positions :
      assert (!vsel_valid_i || positions_ok(vsel_req_i, dut.u_place.count, dut.u_place.pos));
    end
  end

  if (STAGE == 1) begin : g_list
    // Take any legal positions
    always_comb begin
      assume (!vsel_valid_i || positions_ok(vsel_req_i, dut.u_place.count, dut.u_place.pos));
    end

    // Check the list is in slot order and holds the request
    always_comb begin
      if (PART == 0 || PART == 1) begin
        a_list_head : assert (!vsel_valid_i || sorted_head_ok(list_next));
      end
      if (PART == 0 || PART == 2) begin
        a_list_entries : assert (!vsel_valid_i || sorted_entries_ok(list_next));
        a_list_from : assert (!vsel_valid_i || sorted_from(vsel_req_i, list_next));
      end
      if (PART == 0 || PART == 3) begin
        a_list_order : assert (!vsel_valid_i || sorted_order_ok(list_next, INDEX));
      end
      c_list_free : cover (vsel_valid_i && list_next.any_free && list_next.count > 2);
    end
  end

  if (STAGE == 2) begin : g_pipeline
    logic         [1:0] listed_q;
    sorted_t      [1:0] list_q;
    vsel_req_t          req;
    vsel_result_t       res;
    logic               lru_case;

    // Take any legal list in the stage 1 registers
    always_comb begin
      assume (sorted_ok(list));
      if (POLICY >= 0) assume (list.policy == policy_e'(POLICY));
    end

    // Carry the list to the result
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        listed_q <= '0;
      end else begin
        listed_q <= {listed_q[0], dut.u_place.r1_valid_q};
      end
    end

    always_ff @(posedge clk_i) begin
      list_q <= {list_q[0], list};
    end

    assign req = sorted_request(list_q[1]);
    assign res = sorted_result(list_q[1], vsel_result_o);
    assign lru_case = full_equal(req) && req.policy == POLICY_LRU_EXPAND;

    // Check LRU_EXPAND keeps the most recent resident
    always_comb begin
      a_latency : assert (!rst_ni || vsel_valid_o == listed_q[1]);
      a_lru_kept : assert (!(listed_q[1] && lru_case) || ranks_kept(req, res, count_t'(1)));
    end
  end

  if (STAGE == 3) begin : g_choice
    // Take any legal list in the stage 1 registers
    always_comb begin
      assume (sorted_ok(list));
    end

    // Check stage 2 against the list
    always_comb begin
      a_choice_copy : assert (choice_copy_ok(list, choice_next));
      if (PART == 0 || PART == 1) a_choice_fit : assert (choice_fit_ok(list, choice_next, INDEX));
      if (PART == 0 || PART == 2) a_choice_run : assert (choice_run_ok(list, choice_next, INDEX));
      if (PART == 0 || PART == 3) a_choice_lru : assert (choice_lru_ok(list, choice_next, INDEX));
      if (PART == 0 || PART == 5) a_choice_steps : assert (choice_steps_ok(list, choice_next));
      if (PART == 0 || PART == 4) begin
        a_choice_max_min : assert (choice_max_min_ok(list, choice_next));
      end
    end
  end

  if (STAGE == 4) begin : g_result
    logic hole;

    // Take any stage 2 registers with legal counts
    always_comb begin
      assume (choice.count <= NUM_W'(TAGS) && choice.policy <= POLICY_MAX_MIN);
      assume (choice.any_free == (choice.count < NUM_W'(TAGS)));
      assume (choice.need != '0 && choice.need <= (SLOT_W + 1)'(SB_LINES));
      assume (choice.cand == TAGS'((1 << choice.count) - 1));
      for (int i = 0; i < TAGS; i++) begin
        if (NUM_W'(i) < choice.count) begin
          assume (choice.run_mask[i] != '0);
          assume (choice.run_len[i] != '0 && choice.run_len[i] <= choice.count);
        end
      end
      if (POLICY >= 0) assume (choice.policy == policy_e'(POLICY));
    end

    // The expansion needs these parts of its contract, which choice_steps proves. They are
    // taken only when the whole expansion result is checked.
    if (POLICY == 0 && PART != 1) begin : g_expansion
      always_comb begin
        for (int i = 0; i < TAGS; i++) begin
          if (NUM_W'(i) < choice.count) assume (choice.left_mask[i] != '0);
        end
        for (int j = 1; j < TAGS; j++) begin
          if (NUM_W'(j) < choice.count) assume (choice.left_pos[j] + 1'b1 >= NUM_W'(j));
        end
      end
    end

    // Take the comparison between candidate runs as a strict total order, which order_runs
    // and order_match prove. The solver does not find that order in the cross products of
    // MAX_AVG by itself within the time limit.
    if (POLICY == 1 && PART != 2) begin : g_order
      always_comb begin
        for (int a = 0; a < TAGS; a++) begin
          for (int b = 0; b < TAGS; b++) begin
            if (a != b && choice.cand[a] && choice.cand[b]) begin
              assume (dut.u_place.run_beats[a][b] != dut.u_place.run_beats[b][a]);
              for (int c = 0; c < TAGS; c++) begin
                if (c != a && c != b && choice.cand[c] && dut.u_place.run_beats[a][b] &&
                    dut.u_place.run_beats[b][c]) begin
                  assume (dut.u_place.run_beats[a][c]);
                end
              end
            end
          end
        end
      end
    end

    // Check the result is a candidate the policy allows, only a hole with PART 1, or with
    // PART 2 only that the selector compares runs as run_above does
    assign hole = choice.count != '0 && choice.any_free && choice.fit != '0;

    always_comb begin
      if (PART == 2) begin
        a_order_match : assert (runs_compared(choice, dut.u_place.run_beats));
      end else if (PART == 3) begin
        a_best_run : assert (result_best_ok(choice, dut.u_place.result));
      end else if (PART != 1 || hole) begin
        a_result_pick : assert (result_pick_ok(choice, dut.u_place.result));
      end
    end
  end

  if (STAGE == 5) begin : g_transfer
    logic         pending_q;
    logic         listed_q;
    logic         chosen_q;
    sorted_t      list_q;
    choice_t      choice_q;
    vsel_result_t result_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
        listed_q  <= 1'b0;
        chosen_q  <= 1'b0;
      end else begin
        pending_q <= vsel_valid_i;
        listed_q  <= dut.u_place.r1_valid_q;
        chosen_q  <= dut.u_place.r2_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      list_q   <= list_next;
      choice_q <= choice_next;
      result_q <= dut.u_place.result;
    end

    // Check each register stage holds what the stage before it computed
    always_comb begin
      if (rst_ni) begin
        a_listed : assert (dut.u_place.r1_valid_q == pending_q);
        a_chosen : assert (dut.u_place.r2_valid_q == listed_q);
        a_result : assert (vsel_valid_o == chosen_q);
      end
      a_list_held : assert (!dut.u_place.r1_valid_q || list == list_q);
      a_choice_held : assert (!dut.u_place.r2_valid_q || choice == choice_q);
      a_result_held : assert (!vsel_valid_o || vsel_result_o == result_q);
    end
  end

endmodule
