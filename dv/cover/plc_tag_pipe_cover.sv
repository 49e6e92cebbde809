// Tag pipeline cover points

`include "plc_assert.svh"

module plc_tag_pipe_cover
  import plc_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  pipe_valid_i,
    input pipe_req_t             pipe_req_i,
    input logic                  init_busy_q,
    input logic                  s1_read,
    input logic                  s2_free,
    input logic                  s2_valid_q,
    input logic                  s2_access,
    input logic                  s3_fin,
    input pipe_req_t             s3_req_q,
    input logic                  s3_hit_q,
    input logic                  s3_attach_q,
    input logic                  s3_early,
    input logic      [      1:0] s3_level,
    input logic                  s3_attach_early,
    input logic      [      1:0] attach_level,
    input logic      [     31:0] order_q,
    input logic                  s4_valid_q,
    input logic                  s4_hold_q,
    input logic                  s4_holding,
    input logic                  hold_ready_i,
    input logic                  s4_near,
    input logic                  dec_start,
    input logic                  dec_done,
    input logic                  dec_finish,
    input logic                  repair_done_o,
    input logic      [BANKS-1:0] bank_rd_en,
    input logic      [BANKS-1:0] bank_wr_en,
    input logic      [BANKS-1:0] bank_busy,
    input logic                  upd_push_any,
    input logic                  trace_valid_o,
    input trace_t                trace_o
);

  logic hit_take;
  logic attach_take;
  logic early_hit;
  logic early_attach;
  logic traffic;

  assign hit_take = s3_fin && s3_hit_q;
  assign attach_take = s3_fin && s3_attach_q;
  assign early_hit = hit_take && s3_early;
  assign early_attach = attach_take && s3_attach_early;
  // An upstream access right behind in stage 2, or an older hit still in stage 4
  assign traffic = (s2_valid_q && s2_access) || s4_valid_q;

  // Hits
  `PLC_COVER(cp_decision_read_hit, hit_take && s3_req_q.kind == REQ_READ)
  `PLC_COVER(cp_decision_write_hit, hit_take && s3_req_q.kind == REQ_WRITE)

  // Early updates at each threshold
  `PLC_COVER(cp_predictor_early_update_first_threshold,
             (early_hit && s3_level == 2'd1) || (early_attach && attach_level == 2'd1))
  `PLC_COVER(cp_predictor_early_update_second_threshold,
             (early_hit && s3_level == 2'd2) || (early_attach && attach_level == 2'd2))
  `PLC_COVER(cp_predictor_early_update_third_threshold,
             (early_hit && s3_level == 2'd3) || (early_attach && attach_level == 2'd3))

  // Track the last early update
  // Back to back means the eviction was accepted right after the crossing, so its trace
  // carries the next order.
  logic early_seen_q;
  logic [31:0] early_order_q;
  logic [TAG_W-1:0] early_tag_q;
  logic [SET_W-1:0] early_set_q;
  logic early_evicted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) early_seen_q <= 1'b0;
    else if (upd_push_any) early_seen_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (upd_push_any) begin
      early_order_q <= order_q;
      early_tag_q   <= s3_req_q.tag;
      early_set_q   <= s3_req_q.set;
    end
  end

  // Look for the super-block among the evicted ones
  always_comb begin
    early_evicted = 1'b0;
    for (int i = 0; i < TAGS; i++) begin
      if (trace_o.evict_mask[i] && trace_o.evict_tag[i] == early_tag_q) early_evicted = 1'b1;
    end
  end

  `PLC_COVER(
      cp_predictor_early_update_then_eviction,
      trace_valid_o && early_seen_q && early_evicted && trace_o.set == early_set_q && trace_o.order == early_order_q + 32'd1)

  // Holding in stage 4
  `PLC_COVER(cp_holding_pending_line, s4_holding && hold_ready_i)
  `PLC_COVER(cp_holding_stage4_retired_hit, s4_near && s4_hold_q)

  // Decision hand-off
  `PLC_COVER(cp_handoff_decision_waits_receiver, dec_done && !dec_finish)

  // Tag banks
  `PLC_COVER(cp_tag_bank_write_buffered, (bank_wr_en & bank_rd_en) != '0)
  `PLC_COVER(
      cp_tag_bank_read_refused,
      pipe_valid_i && s1_read && !init_busy_q && s2_free && bank_busy[pipe_req_i.set[BANK_W-1:0]])

  // Maintenance steps and debug reads
  `PLC_COVER(cp_maintenance_step_under_traffic, dec_start && s3_req_q.kind == REQ_MAINT && traffic)
  `PLC_COVER(cp_maintenance_debug_read, s3_fin && s3_req_q.kind == REQ_DEBUG)

  // Configuration markers under traffic
  logic marker_take;

  assign marker_take = s3_fin && s3_req_q.kind == REQ_MARKER && traffic;

  `PLC_COVER(cp_request_policy_marker_traffic, marker_take && s3_req_q.marker == MARK_POLICY)
  `PLC_COVER(cp_request_threshold_marker_traffic, marker_take && s3_req_q.marker == MARK_THRESH)
  `PLC_COVER(cp_request_footprint_low_marker_traffic, marker_take && s3_req_q.marker == MARK_FP_LO)
  `PLC_COVER(cp_request_footprint_high_marker_traffic, marker_take && s3_req_q.marker == MARK_FP_HI)

  // Repair of a failed far read
  `PLC_COVER(cp_error_far_read_repair, repair_done_o)

endmodule

bind plc_tag_pipe plc_tag_pipe_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pipe_valid_i   (pipe_valid_i),
    .pipe_req_i     (pipe_req_i),
    .init_busy_q    (init_busy_q),
    .s1_read        (s1_read),
    .s2_free        (s2_free),
    .s2_valid_q     (s2_valid_q),
    .s2_access      (s2_access),
    .s3_fin         (s3_fin),
    .s3_req_q       (s3_req_q),
    .s3_hit_q       (s3_hit_q),
    .s3_attach_q    (s3_attach_q),
    .s3_early       (s3_early),
    .s3_level       (s3_level),
    .s3_attach_early(s3_attach_early),
    .attach_level   (s3_attach_level),
    .order_q        (order_q),
    .s4_valid_q     (s4_valid_q),
    .s4_hold_q      (s4_hold_q),
    .s4_holding     (s4_holding),
    .hold_ready_i   (hold_ready_i),
    .s4_near        (s4_near),
    .dec_start      (dec_start),
    .dec_done       (dec_done),
    .dec_finish     (dec_finish),
    .repair_done_o  (repair_done_o),
    .bank_rd_en     (bank_rd_en),
    .bank_wr_en     (bank_wr_en),
    .bank_busy      (bank_busy),
    .upd_push_any   (upd_push_any),
    .trace_valid_o  (trace_valid_o),
    .trace_o        (trace_o)
);
