// Victim selector stage composition

module plc_vsel_glue_props
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
#(
    parameter bit CHECK_OVERLAP = 1'b1,
    parameter bit CHECK_KEPT    = 1'b1
) (
    input vsel_req_t    req_i,
    input sorted_t      list_i,
    input vsel_result_t result_i
);

  vsel_req_t    list_req;
  vsel_result_t list_res;
  count_t       kept;
  count_t       list_kept;

  assign list_req = sorted_request(list_i);
  assign list_res = sorted_result(list_i, result_i);
  assign kept = max_min_kept(longest_run(req_i, slot_order(req_i)));
  assign list_kept = max_min_kept(longest_run(list_req, way_order()));

  // Join the stage contracts: the stage 1 proof gives the list, the stage 2 proofs the result
  always_comb begin
    assume (layout_ok(req_i));
    assume (sorted_ok(list_i));
    assume (sorted_from(req_i, list_i));
    assume (placed_clear(list_req, list_res));
    assume (sorted_evict_ok(list_i, result_i));
    assume (way_ok(list_req, list_res));
    assume (!(full_equal(list_req) && list_req.policy == POLICY_MAX_MIN) ||
            ranks_kept(list_req, list_res, list_kept));
    assume (!(full_equal(list_req) && list_req.policy == POLICY_LRU_EXPAND) ||
            ranks_kept(list_req, list_res, count_t'(1)));
  end

  // Check the request-level properties follow
  if (CHECK_OVERLAP) begin : g_overlap
    always_comb begin
      a_no_overlap : assert (placed_clear(req_i, result_i));
      a_evict_valid : assert ((result_i.evict & ~req_i.valid) == '0);
      a_way_free : assert (way_ok(req_i, result_i));
    end
  end

  if (CHECK_KEPT) begin : g_kept
    always_comb begin
      a_max_min_kept :
      assert (!(full_equal(req_i) && req_i.policy == POLICY_MAX_MIN) ||
              ranks_kept(req_i, result_i, kept));
      a_lru_kept :
      assert (!(full_equal(req_i) && req_i.policy == POLICY_LRU_EXPAND) ||
              ranks_kept(req_i, result_i, count_t'(1)));
    end
  end

endmodule
