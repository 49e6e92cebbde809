// One-step decision cover points

`include "plc_assert.svh"

module plc_tag_decide_cover
  import plc_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               layout_en,
    input logic       [     1:0]              kind_q,
    input pipe_req_t                          req_q,
    input bm_result_t                         bm_result_i,
    input logic       [TAGS-1:0]              evict,
    input logic       [TAGS-1:0][COUNT_W-1:0] size_q
);

  logic block_miss;
  logic maint;
  logic [SLOT_W+1:0] reloc_end;
  int unsigned evicted;

  assign block_miss = layout_en && kind_q == 2'd1;
  assign maint = layout_en && kind_q == 2'd2;
  assign reloc_end = (SLOT_W + 2)'(bm_result_i.new_start) +
      (SLOT_W + 2)'(size_q[bm_result_i.neighbor]);
  assign evicted = $countones(evict);

  // Block-miss cases
  `PLC_COVER(cp_decision_block_miss_grow, block_miss && bm_result_i.bm_case == BM_GROW)
  `PLC_COVER(cp_decision_block_miss_relocate, block_miss && bm_result_i.bm_case == BM_RELOCATE)
  `PLC_COVER(cp_decision_block_miss_evict, block_miss && bm_result_i.bm_case == BM_EVICT)

  // Relocation across the row end
  `PLC_COVER(
      cp_placement_relocation_wraps,
      block_miss && bm_result_i.bm_case == BM_RELOCATE && reloc_end > (SLOT_W + 2)'(ROW_SLOTS))

  // Maintenance steps by residents evicted
  `PLC_COVER(cp_maintenance_flush_none, maint && req_q.maint_flush && evicted == 0)
  `PLC_COVER(cp_maintenance_flush_one, maint && req_q.maint_flush && evicted == 1)
  `PLC_COVER(cp_maintenance_flush_several, maint && req_q.maint_flush && evicted > 1)
  `PLC_COVER(cp_maintenance_invalidate_none, maint && !req_q.maint_flush && evicted == 0)
  `PLC_COVER(cp_maintenance_invalidate_one, maint && !req_q.maint_flush && evicted == 1)
  `PLC_COVER(cp_maintenance_invalidate_several, maint && !req_q.maint_flush && evicted > 1)

endmodule

bind plc_tag_decide plc_tag_decide_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .layout_en  (layout_en),
    .kind_q     (kind_q),
    .req_q      (req_q),
    .bm_result_i(bm_result_i),
    .evict      (evict),
    .size_q     (size_q)
);
