// Super-block miss cover points

`include "plc_assert.svh"

module plc_tag_place_cover
  import plc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         start_i,
    input policy_e      policy_i,
    input logic         layout_en,
    input tag_set_t     set_q,
    input vsel_result_t vsel_result_i
);

  // Keep the policy the selector was asked with
  policy_e policy_q;

  always_ff @(posedge clk_i) begin
    if (start_i) policy_q <= policy_i;
  end

  logic [TAGS-1:0] resident;
  logic evicts;

  always_comb begin
    for (int i = 0; i < TAGS; i++) resident[i] = set_q.way[i].valid;
  end

  assign evicts = vsel_result_i.evict != '0;

  `PLC_COVER(cp_decision_miss_empty_set, layout_en && resident == '0)
  `PLC_COVER(cp_decision_miss_free_tag_hole, layout_en && resident != '0 && !(&resident) && !evicts)
  `PLC_COVER(cp_decision_miss_evict_lru_expand,
             layout_en && evicts && policy_q == POLICY_LRU_EXPAND)
  `PLC_COVER(cp_decision_miss_evict_max_avg, layout_en && evicts && policy_q == POLICY_MAX_AVG)
  `PLC_COVER(cp_decision_miss_evict_max_min, layout_en && evicts && policy_q == POLICY_MAX_MIN)

endmodule

bind plc_tag_place plc_tag_place_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start_i),
    .policy_i     (policy_i),
    .layout_en    (layout_en),
    .set_q        (set_q),
    .vsel_result_i(vsel_result_i)
);
