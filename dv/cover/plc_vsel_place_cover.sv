// Victim selector placement cover points

`include "plc_assert.svh"

module plc_vsel_place_cover
  import plc_pkg::*;
#(
    localparam int unsigned NUM_W  = $clog2(TAGS + 1),
    localparam int unsigned SUM_W  = $clog2(TAGS * TAGS + 1),
    localparam int unsigned SPAN_W = SLOT_W + 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              valid_i,
    input vsel_req_t                         req_i,
    input logic                              r2_valid_q,
    input logic      [NUM_W-1:0]             r2_count_q,
    input logic                              r2_any_free_q,
    input policy_e                           r2_policy_q,
    input logic      [ TAGS-1:0]             r2_fit_q,
    input logic      [ TAGS-1:0]             r2_cand_q,
    input logic      [ TAGS-1:0][ NUM_W-1:0] r2_run_len_q,
    input logic      [ TAGS-1:0][RANK_W-1:0] r2_run_min_q,
    input logic      [ TAGS-1:0][ SUM_W-1:0] r2_run_sum_q
);

  // Find a resident past the row end
  logic wraps;

  always_comb begin
    wraps = 1'b0;
    for (int i = 0; i < TAGS; i++) begin
      if (req_i.valid[i] && (SPAN_W + 1)'(req_i.start[i]) + (SPAN_W + 1)'(req_i.size[i]) >
          (SPAN_W + 1)'(ROW_SLOTS)) begin
        wraps = 1'b1;
      end
    end
  end

  `PLC_COVER(cp_placement_resident_wraps, valid_i && wraps)

  // Score the candidate runs as the selector does
  logic runs_used;
  logic whole_row;
  logic avg_tie;
  logic min_tie;

  assign runs_used = r2_valid_q && r2_count_q != '0 && !(r2_any_free_q && r2_fit_q != '0) &&
      (r2_policy_q == POLICY_MAX_AVG || r2_policy_q == POLICY_MAX_MIN);

  always_comb begin
    whole_row = 1'b0;
    avg_tie   = 1'b0;
    min_tie   = 1'b0;
    for (int a = 0; a < TAGS; a++) begin
      if (r2_cand_q[a] && r2_run_len_q[a] == r2_count_q) whole_row = 1'b1;
      for (int b = a + 1; b < TAGS; b++) begin
        if (r2_cand_q[a] && r2_cand_q[b]) begin
          if ((SUM_W + NUM_W)'(r2_run_sum_q[a]) * (SUM_W + NUM_W)'(r2_run_len_q[b]) ==
              (SUM_W + NUM_W)'(r2_run_sum_q[b]) * (SUM_W + NUM_W)'(r2_run_len_q[a])) begin
            avg_tie = 1'b1;
          end
          if (r2_run_min_q[a] == r2_run_min_q[b]) min_tie = 1'b1;
        end
      end
    end
  end

  `PLC_COVER(cp_placement_run_every_resident, runs_used && whole_row)
  `PLC_COVER(cp_placement_max_avg_tie, runs_used && r2_policy_q == POLICY_MAX_AVG && avg_tie)
  `PLC_COVER(cp_placement_max_min_tie, runs_used && r2_policy_q == POLICY_MAX_MIN && min_tie)

endmodule

bind plc_vsel_place plc_vsel_place_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (valid_i),
    .req_i        (req_i),
    .r2_valid_q   (r2_valid_q),
    .r2_count_q   (r2_count_q),
    .r2_any_free_q(r2_any_free_q),
    .r2_policy_q  (r2_policy_q),
    .r2_fit_q     (r2_fit_q),
    .r2_cand_q    (r2_cand_q),
    .r2_run_len_q (r2_run_len_q),
    .r2_run_min_q (r2_run_min_q),
    .r2_run_sum_q (r2_run_sum_q)
);
