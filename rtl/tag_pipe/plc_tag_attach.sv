// Attach to a placement

`include "plc_assert.svh"

module plc_tag_attach
  import plc_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic         [         2:0][7:0] thresh_i,
    // allocation in S3
    // Only the address, kind and hint of a request are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             alloc_i,
    input  pipe_req_t                        alloc_req_i,
    input  line_vec_t                        alloc_footprint_i,
    input  logic                             open_i,
    input  logic                             linked_i,
    input  logic                             room_i,
    input  logic                             s2_fire_i,
    // candidate in S2
    input  logic                             s2_access_i,
    input  pipe_req_t                        s2_req_i,
    output logic                             s2_attach_o,
    // attached request in S3
    input  pipe_req_t                        s3_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             s3_here_i,
    input  logic                             s3_take_i,
    output logic                             s3_early_o,
    output logic         [         1:0]      s3_level_o,
    output pred_update_t                     s3_update_o,
    output logic         [  SLOT_W-1:0]      s3_offset_o,
    // new entry with the attached request in S3 merged
    output logic         [HOLD_IDX_W:0]      count_o,
    output state_vec_t                       state_o,
    output logic         [         1:0]      level_o
);

  logic valid_q;
  logic [HOLD_IDX_W:0] count_q;
  logic [HOLD_IDX_W:0] count;
  logic [TAG_W-1:0] tag_q;
  logic [SET_W-1:0] set_q;
  logic [LINE_W-1:0] line_q;
  line_vec_t footprint_q;
  pred_key_t key_q;
  state_vec_t state_q;
  logic [1:0] level_q;

  // Entry of the new super-block as the miss decides it
  state_vec_t alloc_state;
  logic [1:0] alloc_level;

  always_comb begin
    for (int j = 0; j < SB_LINES; j++) begin
      alloc_state[j] = alloc_footprint_i[j] ? LS_FETCHED : LS_ABSENT;
    end
    alloc_state[alloc_req_i.line] = (alloc_req_i.kind == REQ_WRITE) ? LS_DIRTY : LS_CLEAN;
    alloc_level = level_for(count_of(used_of(alloc_state)), thresh_i);
  end

  // Match footprint lines other than the demanded one
  logic [TAG_W-1:0] tag;
  logic [SET_W-1:0] set;
  logic [LINE_W-1:0] line;
  line_vec_t footprint;

  always_comb begin
    tag = alloc_i ? alloc_req_i.tag : tag_q;
    set = alloc_i ? alloc_req_i.set : set_q;
    line = alloc_i ? alloc_req_i.line : line_q;
    footprint = alloc_i ? alloc_footprint_i : footprint_q;
    count = alloc_i ? '0 : count_q;
    s2_attach_o = (alloc_i || open_i) && linked_i && room_i && s2_access_i && s2_req_i.set == set &&
        s2_req_i.tag == tag && footprint[s2_req_i.line] && s2_req_i.line != line;
  end

  // Apply an attached hit to the entry
  state_vec_t state_new;
  logic [1:0] level_new;
  line_vec_t below_line;

  always_comb begin
    state_new = state_q;
    if (s3_req_i.kind == REQ_WRITE) state_new[s3_req_i.line] = LS_DIRTY;
    else if (state_q[s3_req_i.line] == LS_FETCHED) state_new[s3_req_i.line] = LS_CLEAN;
    level_new = level_for(count_of(used_of(state_new)), thresh_i);
    s3_early_o = level_new > level_q;
    s3_level_o = level_new;
    s3_update_o.key = key_q;
    s3_update_o.used = used_of(state_new);
    below_line = line_vec_t'((SB_LINES'(1) << s3_req_i.line) - SB_LINES'(1));
    s3_offset_o = SLOT_W'(count_of(footprint_q & below_line));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (alloc_i) valid_q <= 1'b1;
      count_q <= count + (HOLD_IDX_W + 1)'(s2_fire_i && s2_attach_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      tag_q       <= alloc_req_i.tag;
      set_q       <= alloc_req_i.set;
      line_q      <= alloc_req_i.line;
      footprint_q <= alloc_footprint_i;
      key_q       <= pred_key(alloc_req_i.hint, alloc_req_i.line);
      state_q     <= alloc_state;
      level_q     <= alloc_level;
    end else if (s3_take_i) begin
      state_q <= state_new;
      if (s3_early_o) level_q <= level_new;
    end
  end

  // Merge the attached request in S3 whether or not it leaves S3 now, so the hand-off
  // never waits for it. Its own take later repeats the same change.
  assign count_o = count_q;
  assign state_o = s3_here_i ? state_new : state_q;
  assign level_o = (s3_here_i && s3_early_o) ? level_new : level_q;

  `PLC_ASSERT(a_take_after_alloc, s3_take_i |-> valid_q && !alloc_i)
  `PLC_ASSERT(a_take_here, s3_take_i |-> s3_here_i)
  `PLC_ASSERT(a_open_after_alloc, open_i |-> valid_q)
  `PLC_ASSERT(
      a_take_own_line,
      s3_take_i |-> s3_req_i.set == set_q && s3_req_i.tag == tag_q && footprint_q[s3_req_i.line] && s3_req_i.line != line_q)

endmodule
