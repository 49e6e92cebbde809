// Footprint predictor cover points

`include "plc_assert.svh"

module plc_predictor_cover
  import plc_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            result_valid_o,
    input pred_result_t                                    result_o,
    input logic                                            merge_q,
    input logic         [PRED_PTAG_W-1:0]                  merge_ptag,
    input logic         [  PRED_WAYS-1:0]                  row_valid,
    input logic         [  PRED_WAYS-1:0][PRED_PTAG_W-1:0] row_ptag
);

  // Check whether the merged key is already in its row
  logic row_match;

  always_comb begin
    row_match = 1'b0;
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (row_valid[w] && row_ptag[w] == merge_ptag) row_match = 1'b1;
    end
  end

  `PLC_COVER(cp_predictor_table_hit, result_valid_o && result_o.hit)
  `PLC_COVER(cp_predictor_table_miss, result_valid_o && !result_o.hit)
  // A new key in a full row takes the rank-3 way
  `PLC_COVER(cp_predictor_rank3_replaced, merge_q && (&row_valid) && !row_match)

endmodule

bind plc_predictor plc_predictor_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .result_valid_o(result_valid_o),
    .result_o(result_o),
    .merge_q(merge_q),
    .merge_ptag(merge_ptag),
    .row_valid({
      read_row.way[3].valid, read_row.way[2].valid, read_row.way[1].valid, read_row.way[0].valid
    }),
    .row_ptag({
      read_row.way[3].ptag, read_row.way[2].ptag, read_row.way[1].ptag, read_row.way[0].ptag
    })
);
