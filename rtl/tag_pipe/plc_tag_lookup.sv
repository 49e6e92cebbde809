// Footprint lookup

`include "plc_assert.svh"

module plc_tag_lookup
  import plc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  line_vec_t                 default_fp_i,
    // updates older than the lookup
    input  logic                      drained_i,
    input  logic                      queued_i,
    // miss moving from S2 to S3
    input  logic                      s2_fire_i,
    input  logic                      s2_miss_i,
    input  logic         [USER_W-1:0] s2_hint_i,
    input  logic         [LINE_W-1:0] s2_line_i,
    // miss waiting in S3
    input  logic                      s3_miss_i,
    input  logic         [USER_W-1:0] s3_hint_i,
    input  logic         [LINE_W-1:0] s3_line_i,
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

  // Look up in S2 only when every older update has reached the predictor. Otherwise the
  // lookup waits in S3 until the queue has drained.
  assign early = s2_fire_i && s2_miss_i && drained_i && !queued_i;
  assign late = s3_miss_i && state_q == NEED && drained_i;
  assign lookup_valid_o = early || late;
  assign lookup_key_o = late ? pred_key(s3_hint_i, s3_line_i) : pred_key(s2_hint_i, s2_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= NEED;
    end else if (s2_fire_i) begin
      state_q <= (early && lookup_ready_i) ? WAIT : NEED;
    end else if (late && lookup_ready_i) begin
      state_q <= WAIT;
    end else if (state_q == WAIT && result_valid_i) begin
      state_q <= READY;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WAIT && result_valid_i) result_q <= result_i;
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
  `PLC_ASSERT(a_result_expected, result_valid_i |-> state_q == WAIT)
  `PLC_ASSERT(a_updates_ordered, lookup_valid_o |-> drained_i)

endmodule
