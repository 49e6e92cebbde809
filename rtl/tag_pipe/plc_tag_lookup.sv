// Footprint lookup

`include "plc_assert.svh"

module plc_tag_lookup
  import plc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  line_vec_t                 default_fp_i,
    // miss moving from S2 to S3
    input  logic                      s2_fire_i,
    input  logic                      s2_miss_i,
    input  pred_key_t                 s2_key_i,
    input  logic                      s2_clash_i,
    input  logic                      s2_forward_i,
    input  line_vec_t                 s2_forward_fp_i,
    // miss waiting in S3
    input  logic                      s3_miss_i,
    input  pred_key_t                 s3_key_i,
    input  logic         [LINE_W-1:0] s3_line_i,
    input  logic                      s3_clash_i,
    input  logic                      s3_forward_i,
    input  line_vec_t                 s3_forward_fp_i,
    output logic                      ready_o,
    output logic                      hit_o,
    output line_vec_t                 footprint_o,
    // predictor
    output logic                      lookup_valid_o,
    output pred_key_t                 lookup_key_o,
    input  logic                      lookup_ready_i,
    input  logic                      result_valid_i,
    input  pred_result_t              result_i
);

  typedef enum logic [1:0] {
    NEED,
    WAIT,
    READY
  } state_e;

  state_e state_q;
  pred_result_t result_q;
  pred_result_t result;
  logic early;
  logic late;
  logic early_forward;
  logic late_forward;

  // Ask the table only when no older update outside the predictor shares the history set.
  // When the youngest such update has the key itself, it gives the answer.
  assign early = s2_fire_i && s2_miss_i && !s2_clash_i;
  assign early_forward = s2_fire_i && s2_miss_i && s2_clash_i && s2_forward_i;
  assign late = s3_miss_i && state_q == NEED && !s3_clash_i;
  assign late_forward = s3_miss_i && state_q == NEED && s3_clash_i && s3_forward_i;
  assign lookup_valid_o = early || late;
  assign lookup_key_o = late ? s3_key_i : s2_key_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= NEED;
    end else if (s2_fire_i) begin
      if (early && lookup_ready_i) state_q <= WAIT;
      else if (early_forward) state_q <= READY;
      else state_q <= NEED;
    end else if (late && lookup_ready_i) begin
      state_q <= WAIT;
    end else if (late_forward) begin
      state_q <= READY;
    end else if (state_q == WAIT && result_valid_i) begin
      state_q <= READY;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WAIT && result_valid_i) result_q <= result_i;
    if (early_forward) result_q <= '{hit: 1'b1, footprint: s2_forward_fp_i};
    if (late_forward) result_q <= '{hit: 1'b1, footprint: s3_forward_fp_i};
  end

  // Use the result in its arrival cycle
  always_comb begin
    ready_o = state_q == READY || (state_q == WAIT && result_valid_i);
    result = (state_q == READY) ? result_q : result_i;
    hit_o = result.hit;
    footprint_o = result.hit ? result.footprint : default_fp_i;
    footprint_o[s3_line_i] = 1'b1;
  end

  `PLC_ASSERT(a_one_lookup, !(early && late))
  `PLC_ASSERT(a_one_forward, !(early_forward && late_forward))
  `PLC_ASSERT(a_result_expected, result_valid_i |-> state_q == WAIT)
  `PLC_ASSERT(a_forward_hits, state_q == READY |-> !result_q.hit || result_q.footprint != '0)

endmodule
