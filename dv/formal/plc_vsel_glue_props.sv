// Victim selector stage composition

module plc_vsel_glue_props
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
#(
    // 0 joins the list to the request, 1 joins the stage 2 contract and the pick to the list,
    // 2 orders the candidate runs
    parameter int STEP          = 0,
    parameter bit CHECK_OVERLAP = 1'b1,
    parameter bit CHECK_KEPT    = 1'b1,
    // Fixed policy for step 1 (-1 for any)
    parameter int POLICY        = -1,
    // Stage 2 gap and run joined by step 1, or the way whose clearance step 0 checks (-1 for
    // every way)
    parameter int INDEX         = -1
) (
    input vsel_req_t    req_i,
    input sorted_t      list_i,
    input choice_t      choice_i,
    input vsel_result_t result_i,
    // Three runs for step 2
    input policy_e      policy_i,
    input run_t   [2:0] runs_i
);

  vsel_req_t    list_req;
  vsel_result_t list_res;

  assign list_req = sorted_request(list_i);
  assign list_res = sorted_result(list_i, result_i);

  if (STEP == 0) begin : g_request
    // Take a list that matches the request and meets the list-level properties
    always_comb begin
      assume (layout_ok(req_i));
      assume (sorted_ok(list_i));
      assume (sorted_from(req_i, list_i));
      assume (placed_clear(list_req, list_res));
      assume (sorted_evict_ok(list_i, result_i));
      assume (way_ok(list_req, list_res));
      assume (!(full_equal(
          list_req
      ) && list_req.policy == POLICY_LRU_EXPAND) || ranks_kept(
          list_req, list_res, count_t'(1)
      ));
    end

    // Check the request-level properties follow
    always_comb begin
      if (CHECK_OVERLAP) begin
        a_no_overlap : assert (placed_clear(req_i, result_i, INDEX));
        if (INDEX <= 0) begin
          a_evict_valid : assert ((result_i.evict & ~req_i.valid) == '0);
          a_way_free : assert (way_ok(req_i, result_i));
        end
      end
      if (CHECK_KEPT) begin
        a_lru_kept :
        assert (!(full_equal(
            req_i
        ) && req_i.policy == POLICY_LRU_EXPAND) || ranks_kept(
            req_i, result_i, count_t'(1)
        ));
      end
    end
  end else if (STEP == 2) begin : g_order
    // Take any three runs of nonzero length with distinct indices
    always_comb begin
      assume (runs_i[0].index != runs_i[1].index && runs_i[1].index != runs_i[2].index &&
              runs_i[0].index != runs_i[2].index);
      assume (runs_i[0].len != '0 && runs_i[1].len != '0 && runs_i[2].len != '0);
    end

    // Check the order between them is strict, total and transitive
    always_comb begin
      a_runs_total :
      assert (run_above(
          policy_i, runs_i[0], runs_i[1]
      ) != run_above(
          policy_i, runs_i[1], runs_i[0]
      ));
      a_runs_transitive :
      assert (!(run_above(
          policy_i, runs_i[0], runs_i[1]
      ) && run_above(
          policy_i, runs_i[1], runs_i[2]
      )) || run_above(
          policy_i, runs_i[0], runs_i[2]
      ));
    end
  end else begin : g_list
    logic fit_picked;
    logic run_picked;

    // Take the stage 2 contract for one gap and one run of the list
    always_comb begin
      assume (sorted_ok(list_i) && choice_copy_ok(list_i, choice_i));
      assume (choice_fit_ok(list_i, choice_i, INDEX));
      if (POLICY != 0) assume (choice_run_ok(list_i, choice_i, INDEX));
      if (POLICY >= 0) assume (list_i.policy == policy_e'(POLICY));
    end

    // Pick that gap or run, as the result check allows
    assign fit_picked = choice_i.fit[INDEX] && result_i.place == choice_i.gap_place[INDEX] &&
        result_i.evict == '0 && result_i.way == choice_i.free_way && choice_i.any_free;
    assign run_picked = POLICY != 0 && choice_i.cand[INDEX] &&
        result_i.place == choice_i.run_place[INDEX] && result_i.evict == choice_i.run_mask[INDEX] &&
        result_i.evict[result_i.way];

    // Check the list-level placement properties follow. Under LRU_EXPAND only a placement
    // into a hole is joined, because the expansion contract is not proved.
    always_comb begin
      if (fit_picked || run_picked) begin
        a_list_clear : assert (placed_clear(list_req, list_res));
        a_list_evict : assert (sorted_evict_ok(list_i, result_i));
        a_list_way : assert (way_ok(list_req, list_res));
      end
    end
  end

endmodule
