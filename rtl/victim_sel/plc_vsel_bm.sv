// Block-miss case selection

`include "plc_assert.svh"

module plc_vsel_bm
  import plc_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  bm_req_t    req_i,
    output logic       valid_o,
    output bm_result_t result_o
);

  localparam int unsigned NUM_W = $clog2(TAGS + 1);
  localparam int unsigned EXT = 2 * TAGS;
  localparam int unsigned SPAN_W = SLOT_W + 1;

  // Stage 1: slot order
  logic [NUM_W-1:0] count;
  logic [TAGS-1:0][NUM_W-1:0] pos;
  logic [EXT-1:0][WAY_W-1:0] sort_way;
  logic [EXT-1:0][SLOT_W-1:0] sort_start;
  logic [EXT-1:0][SLOT_W-1:0] sort_end;
  logic [EXT-1:0][SLOT_W:0] sort_size;
  // Ranks play no part in the block-miss case.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EXT-1:0][RANK_W-1:0] sort_rank;
  /* verilator lint_on UNUSEDSIGNAL */

  plc_vsel_sort u_sort (
      .valid_i(req_i.valid),
      .start_i(req_i.start),
      .size_i (req_i.size),
      .rank_i ('0),
      .count_o(count),
      .pos_o  (pos),
      .way_o  (sort_way),
      .start_o(sort_start),
      .end_o  (sort_end),
      .size_o (sort_size),
      .rank_o (sort_rank)
  );

  logic r1_valid_q;
  logic [NUM_W-1:0] r1_count_q;
  logic [NUM_W-1:0] r1_own_q;
  logic [EXT-1:0][WAY_W-1:0] r1_way_q;
  logic [EXT-1:0][SLOT_W-1:0] r1_start_q;
  logic [EXT-1:0][SLOT_W-1:0] r1_end_q;
  logic [EXT-1:0][SLOT_W:0] r1_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r1_valid_q <= 1'b0;
    else r1_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      r1_count_q <= count;
      r1_own_q   <= pos[req_i.way];
      r1_way_q   <= sort_way;
      r1_start_q <= sort_start;
      r1_end_q   <= sort_end;
      r1_size_q  <= sort_size;
    end
  end

  // Stage 2: gaps against the neighbour size
  logic [TAGS-1:0][SPAN_W-1:0] gap;
  logic [TAGS-1:0] fit;
  logic [SPAN_W-1:0] own_gap;
  logic [WAY_W-1:0] neighbor;

  always_comb begin
    for (int k = 0; k < TAGS; k++) begin
      if (r1_count_q == NUM_W'(1)) gap[k] = SPAN_W'(ROW_SLOTS) - r1_size_q[0];
      else gap[k] = {1'b0, r1_start_q[k+1] - r1_end_q[k]};
      fit[k] = NUM_W'(k) < r1_count_q && gap[k] >= r1_size_q[r1_own_q+1'b1];
    end
    own_gap  = gap[r1_own_q];
    neighbor = r1_way_q[r1_own_q+1'b1];
  end

  logic r2_valid_q;
  logic r2_grow_q;
  logic [WAY_W-1:0] r2_neighbor_q;
  logic [TAGS-1:0] r2_fit_q;
  logic [TAGS-1:0][SPAN_W-1:0] r2_gap_q;
  logic [TAGS-1:0][SLOT_W-1:0] r2_place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r2_valid_q <= 1'b0;
    else r2_valid_q <= r1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (r1_valid_q) begin
      r2_grow_q     <= own_gap != '0;
      r2_neighbor_q <= neighbor;
      r2_fit_q      <= fit;
      r2_gap_q      <= gap;
      r2_place_q    <= r1_end_q[TAGS-1:0];
    end
  end

  // Stage 3: smallest gap that takes the neighbour
  logic [TAGS-1:0] win;
  bm_result_t result;

  always_comb begin
    for (int k = 0; k < TAGS; k++) begin
      win[k] = r2_fit_q[k];
      for (int j = 0; j < TAGS; j++) begin
        if (j != k && r2_fit_q[j] && (r2_gap_q[j] < r2_gap_q[k] ||
            (r2_gap_q[j] == r2_gap_q[k] && r2_place_q[j] < r2_place_q[k]))) begin
          win[k] = 1'b0;
        end
      end
    end
    result = '0;
    result.neighbor = r2_neighbor_q;
    if (r2_grow_q) begin
      result.bm_case = BM_GROW;
    end else if (r2_fit_q != '0) begin
      result.bm_case = BM_RELOCATE;
      for (int k = 0; k < TAGS; k++) begin
        if (win[k]) result.new_start = r2_place_q[k];
      end
    end else begin
      result.bm_case = BM_EVICT;
    end
  end

  logic r3_valid_q;
  bm_result_t r3_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r3_valid_q <= 1'b0;
    else r3_valid_q <= r2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (r2_valid_q) r3_result_q <= result;
  end

  assign valid_o  = r3_valid_q;
  assign result_o = r3_result_q;

  `PLC_ASSERT(a_own_resident, valid_i |-> req_i.valid[req_i.way])
  `PLC_ASSERT(a_one_gap, r2_valid_q && !r2_grow_q && r2_fit_q != '0 |-> $onehot(win))

endmodule
