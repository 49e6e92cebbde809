// Super-block miss placement

`include "plc_assert.svh"

module plc_tag_place
  import plc_pkg::*;
#(
    parameter int unsigned REC_W = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // allocation in S3
    input  logic                            start_i,
    input  pipe_req_t                       req_i,
    input  tag_set_t                        set_i,
    input  line_vec_t                       footprint_i,
    input  logic                            pred_hit_i,
    input  policy_e                         policy_i,
    input  logic          [       2:0][7:0] thresh_i,
    input  logic                            link_i,
    input  logic          [MSHR_W-1:0]      mshr_i,
    input  logic          [ REC_W-1:0]      record_i,
    input  logic          [      31:0]      order_i,
    output logic                            busy_o,
    output logic          [ SET_W-1:0]      set_idx_o,
    // victim selector
    output logic                            vsel_valid_o,
    output vsel_req_t                       vsel_req_o,
    input  logic                            vsel_valid_i,
    input  vsel_result_t                    vsel_result_i,
    // finished layout
    output logic                            ready_o,
    input  logic                            finish_i,
    output tag_set_t                        set_o,
    output logic          [ WAY_W-1:0]      owner_o,
    output logic          [MSHR_W-1:0]      mshr_o,
    output logic          [SLOT_W-1:0]      place_o,
    output logic                            start_known_o,
    output logic          [SLOT_W-1:0]      start_slot_o,
    output logic                            group_needed_o,
    output victim_group_t                   group_o,
    output hold_req_t                       hold_o,
    output trace_t                          trace_o,
    output pipe_events_t                    events_o,
    output logic                            fill_o,
    output logic          [ REC_W-1:0]      record_o,
    output logic          [    TAGS:0]      batch_valid_o,
    output pred_update_t  [    TAGS:0]      batch_o
);

  typedef enum logic [1:0] {
    IDLE,
    SELECT,
    DONE
  } state_e;

  typedef logic [TAGS-1:0][COUNT_W-1:0] size_vec_t;

  state_e state_q, state_d;

  // Captured allocation
  // Marker, maintenance and debug payload fields are never used here.
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_req_t req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0][7:0] thresh_q;
  tag_set_t set_q;
  line_vec_t footprint_q;
  logic pred_hit_q;
  logic [MSHR_W-1:0] mshr_q;
  logic [REC_W-1:0] record_q;
  logic [31:0] order_q;
  size_vec_t size_now;
  size_vec_t size_q;
  logic [TAGS-1:0][TAGS-1:0] before_q;

  always_comb begin
    for (int i = 0; i < TAGS; i++) size_now[i] = count_of(present_of(set_i.way[i].state));
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      IDLE: if (start_i) state_d = SELECT;
      SELECT: if (vsel_valid_i) state_d = DONE;
      DONE: if (finish_i) state_d = IDLE;
      default: state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= IDLE;
    else state_q <= state_d;
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      req_q       <= req_i;
      set_q       <= set_i;
      footprint_q <= footprint_i;
      pred_hit_q  <= pred_hit_i;
      thresh_q    <= thresh_i;
      record_q    <= record_i;
      order_q     <= order_i;
      size_q      <= size_now;
      for (int i = 0; i < TAGS; i++) begin
        for (int j = 0; j < TAGS; j++) begin
          before_q[i][j] <= set_i.way[j].start < set_i.way[i].start;
        end
      end
    end
    if (link_i) mshr_q <= mshr_i;
  end

  assign busy_o    = state_q != IDLE;
  assign set_idx_o = req_q.set;

  // Ask the victim selector in the allocation cycle, with the policy of that cycle
  always_comb begin
    vsel_valid_o = start_i;
    vsel_req_o.policy = policy_i;
    vsel_req_o.need = (SLOT_W + 1)'(count_of(footprint_i));
    for (int i = 0; i < TAGS; i++) begin
      vsel_req_o.valid[i] = set_i.way[i].valid;
      vsel_req_o.start[i] = set_i.way[i].start;
      vsel_req_o.size[i]  = (SLOT_W + 1)'(size_now[i]);
      vsel_req_o.rank[i]  = set_i.rank[i];
    end
  end

  // New layout
  logic layout_en;
  tag_set_t set_new;
  logic [TAGS-1:0] evict;
  logic [TAGS-1:0] victim_dirty;
  logic [TAGS-1:0] resident;
  logic [WAY_W-1:0] owner;
  logic [SLOT_W-1:0] place;
  line_vec_t fetch;
  line_vec_t below_line;
  logic [COUNT_W-1:0] owner_used;
  logic [1:0] owner_level;
  logic [TAGS-1:0] listed;
  logic [TAGS-1:0][TAG_W-1:0] listed_tag;
  logic [TAGS-1:0][SLOT_W-1:0] listed_start;
  pred_update_t [TAGS-1:0] listed_update;
  logic [10:0] used_sum;
  logic [10:0] unused_sum;
  logic [SLOT_W+1:0] freed_sum;
  victim_t [TAGS-1:0] victims;
  victim_group_t group_new;
  hold_req_t hold_new;
  trace_t trace_new;
  pipe_events_t events_new;
  logic [TAGS:0] batch_valid_new;
  pred_update_t [TAGS:0] batch_new;

  assign layout_en = state_q == SELECT && vsel_valid_i;

  // List victims by start
  plc_victim_list u_victim_list (
      .set_i          (set_q),
      .evict_i        (vsel_result_i.evict),
      .before_i       (before_q),
      .size_i         (size_q),
      .repair_mask_i  ('0),
      .listed_o       (listed),
      .listed_tag_o   (listed_tag),
      .listed_start_o (listed_start),
      .listed_update_o(listed_update),
      .used_sum_o     (used_sum),
      .unused_sum_o   (unused_sum),
      .freed_sum_o    (freed_sum),
      .victim_o       (victims)
  );

  always_comb begin
    set_new = set_q;
    evict = vsel_result_i.evict;
    owner = vsel_result_i.way;
    place = vsel_result_i.place;
    below_line = line_vec_t'((SB_LINES'(1) << req_q.line) - SB_LINES'(1));

    // Compact ranks around the victims
    for (int i = 0; i < TAGS; i++) begin
      logic [RANK_W:0] rank;
      resident[i] = set_q.way[i].valid;
      rank = {1'b0, set_q.rank[i]};
      for (int j = 0; j < TAGS; j++) begin
        if (evict[j] && set_q.rank[j] < set_q.rank[i]) rank = rank - 1'b1;
      end
      set_new.rank[i] = RANK_W'(rank + 1'b1);
      victim_dirty[i] = |victims[i].dirty;
      if (evict[i]) begin
        set_new.way[i]  = '0;
        set_new.rank[i] = '0;
      end
    end

    // Place the new super-block
    set_new.way[owner].valid = 1'b1;
    set_new.way[owner].tag   = req_q.tag;
    set_new.way[owner].start = place;
    set_new.way[owner].key   = pred_key(req_q.hint, req_q.line);
    for (int j = 0; j < SB_LINES; j++) begin
      set_new.way[owner].state[j] = footprint_q[j] ? LS_FETCHED : LS_ABSENT;
    end
    set_new.way[owner].state[req_q.line] = (req_q.kind == REQ_WRITE) ? LS_DIRTY : LS_CLEAN;
    set_new.rank[owner] = '0;

    // Check the early update
    owner_used = count_of(used_of(set_new.way[owner].state));
    owner_level = level_for(owner_used, thresh_q);
    set_new.way[owner].level = owner_level;

    // Victim group and held request
    fetch = footprint_q;
    if (req_q.kind == REQ_WRITE && req_q.full) fetch[req_q.line] = 1'b0;

    group_new = '0;
    group_new.set = req_q.set;
    group_new.mask = evict & victim_dirty;
    group_new.victim = victims;

    hold_new = '0;
    hold_new.req.write = req_q.kind == REQ_WRITE;
    hold_new.req.set = req_q.set;
    hold_new.req.slot = place + SLOT_W'(count_of(footprint_q & below_line));
    hold_new.req.buffer = (req_q.kind == REQ_WRITE) ? NBUF_WDB : NBUF_RBUF;
    hold_new.req.index = (req_q.kind == REQ_WRITE) ? BUF_IDX_W'(req_q.wdb) : BUF_IDX_W'(req_q.rbuf);
    hold_new.sb = {req_q.tag, req_q.set};
    hold_new.line = req_q.line;
    hold_new.full = req_q.kind == REQ_WRITE && req_q.full;

    // Trace and counters
    trace_new = '0;
    trace_new.order = order_q;
    trace_new.kind = TRACE_SB_MISS;
    trace_new.set = req_q.set;
    trace_new.tag = req_q.tag;
    trace_new.start = place;
    trace_new.evict_mask = listed;
    trace_new.evict_tag = listed_tag;
    trace_new.evict_start = listed_start;

    events_new = '0;
    events_new.sb_miss = 1'b1;
    events_new.pred_hit = pred_hit_q;
    events_new.pred_miss = !pred_hit_q;
    events_new.lines_fetched = count_of(fetch);
    events_new.lines_used = used_sum;
    events_new.lines_unused = unused_sum;
    events_new.hole_delta = (SLOT_W + 6)'(freed_sum) - (SLOT_W + 6)'(count_of(footprint_q));

    // Predictor updates, victims first
    batch_valid_new = {owner_level != '0, listed};
    batch_new = {
      pred_update_t'({set_new.way[owner].key, used_of(set_new.way[owner].state)}), listed_update
    };
  end

  // Hold the layout until S3 hands it out
  tag_set_t set_out_q;
  logic [WAY_W-1:0] owner_q;
  logic [SLOT_W-1:0] place_q;
  logic group_needed_q;
  victim_group_t group_q;
  hold_req_t hold_q;
  trace_t trace_q;
  pipe_events_t events_q;
  logic [TAGS:0] batch_valid_q;
  pred_update_t [TAGS:0] batch_q;

  always_ff @(posedge clk_i) begin
    if (layout_en) begin
      set_out_q      <= set_new;
      owner_q        <= owner;
      place_q        <= place;
      group_needed_q <= |group_new.mask;
      group_q        <= group_new;
      hold_q         <= hold_new;
      trace_q        <= trace_new;
      events_q       <= events_new;
      batch_valid_q  <= batch_valid_new;
      batch_q        <= batch_new;
    end
  end

  // Fill the update record as soon as the layout is built. An attached request in S3 may
  // wait for room in the update queue, and the placement waits for that request.
  logic fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fill_q <= 1'b0;
    else fill_q <= layout_en;
  end

  assign fill_o         = fill_q;
  assign ready_o        = state_q == DONE;
  assign set_o          = set_out_q;
  assign owner_o        = owner_q;
  assign mshr_o         = mshr_q;
  assign place_o        = place_q;
  // Give the start slot in the cycle the selector answers, ahead of the layout. It stays
  // known after the hand-off until the next allocation.
  assign start_known_o  = layout_en || state_q != SELECT;
  assign start_slot_o   = layout_en ? vsel_result_i.place : place_q;
  assign group_needed_o = group_needed_q;
  assign group_o        = group_q;
  assign hold_o         = hold_q;
  assign trace_o        = trace_q;
  assign events_o       = events_q;
  assign record_o       = record_q;
  assign batch_valid_o  = batch_valid_q;
  assign batch_o        = batch_q;

  `PLC_ASSERT(a_start_idle, start_i |-> state_q == IDLE)
  `PLC_ASSERT(a_link_busy, link_i |-> start_i || state_q != IDLE)
  `PLC_ASSERT(a_finish_ready, finish_i |-> state_q == DONE)
  `PLC_ASSERT(a_no_stray_vsel, vsel_valid_i |-> state_q == SELECT)
  `PLC_ASSERT(a_evict_valid, layout_en |-> (evict & ~resident) == '0)
  `PLC_ASSERT(a_new_way_free, layout_en |-> !set_q.way[owner].valid || evict[owner])
  `PLC_ASSERT(a_line_in_footprint, start_i |-> footprint_i[req_i.line])

endmodule
