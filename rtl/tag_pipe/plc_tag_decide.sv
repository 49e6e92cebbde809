// Structural decisions

`include "plc_assert.svh"

module plc_tag_decide
  import plc_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic          [SLICE_W-1:0]      slice_id_i,
    input  logic          [ ADDR_W-1:0]      maint_lo_i,
    input  logic          [ ADDR_W-1:0]      maint_hi_i,
    input  logic          [        2:0][7:0] thresh_i,
    input  logic          [             31:0] order_i,
    // request handed by S3
    input  logic                             start_i,
    input  pipe_req_t                        req_i,
    input  tag_set_t                         set_i,
    input  logic                             resident_i,
    input  logic          [  WAY_W-1:0]      way_i,
    input  line_vec_t                        repair_drop_i,
    // block-miss selector
    output logic                             bm_valid_o,
    output bm_req_t                          bm_req_o,
    input  logic                             bm_valid_i,
    input  bm_result_t                       bm_result_i,
    // decision in flight
    output logic                             busy_o,
    output pipe_req_t                        req_o,
    // finished layout
    output logic                             done_o,
    input  logic                             finish_i,
    output tag_set_t                         set_o,
    output logic                             mshr_needed_o,
    output mshr_alloc_t                      mshr_o,
    output logic                             group_needed_o,
    output victim_group_t                    group_o,
    output logic                             hold_needed_o,
    output hold_req_t                        hold_o,
    output trace_t                           trace_o,
    output pipe_events_t                     events_o,
    output logic          [     TAGS:0]      batch_valid_o,
    output pred_update_t  [     TAGS:0]      batch_o
);

  typedef enum logic [1:0] {
    IDLE,
    SELECT,
    BUILD,
    DONE
  } state_e;

  typedef logic [TAGS-1:0][COUNT_W-1:0] size_vec_t;

  state_e state_q, state_d;
  logic accept;

  // Captured request and set
  pipe_req_t req_q;
  logic [2:0][7:0] thresh_q;
  logic [31:0] order_q;
  tag_set_t set_q;
  logic [WAY_W-1:0] way_q;
  logic [1:0] kind_q;  // 1 block miss, 2 maintenance, 3 repair
  logic resident_q;
  size_vec_t size_q;
  logic [TAGS-1:0][TAGS-1:0] before_q;
  logic [TAGS-1:0] in_range_q;

  // Decided layout
  tag_set_t set_out_q;
  logic mshr_needed_q;
  mshr_alloc_t mshr_q;
  logic group_needed_q;
  victim_group_t group_q;
  logic hold_needed_q;
  hold_req_t hold_q;
  trace_t trace_q;
  pipe_events_t events_q;
  logic [TAGS:0] batch_valid_q;
  pred_update_t [TAGS:0] batch_q;

  // Preparation from the S3 set
  size_vec_t size_now;
  logic [TAGS-1:0][TAGS-1:0] before_now;
  logic [TAGS-1:0] in_range_now;
  logic [1:0] kind_now;

  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      logic [ADDR_W-1:0] base;
      size_now[i] = count_of(present_of(set_i.way[i].state));
      for (int j = 0; j < TAGS; j++) begin
        before_now[i][j] = set_i.way[j].start < set_i.way[i].start;
      end
      base = {set_i.way[i].tag, req_i.set, slice_id_i, LINE_W'(0), OFFSET_W'(0)};
      in_range_now[i] = set_i.way[i].valid && base >= maint_lo_i && base <= maint_hi_i;
    end
    if (req_i.kind == REQ_MAINT) kind_now = 2'd2;
    else if (req_i.kind == REQ_REPAIR) kind_now = 2'd3;
    else kind_now = 2'd1;
  end

  // Take the next request in the cycle the previous layout is handed
  assign accept = start_i && (state_q == IDLE || (state_q == DONE && finish_i));

  // Request to the block-miss selector
  always_comb begin
    bm_valid_o   = accept && kind_now == 2'd1;
    bm_req_o.way = way_i;
    for (int i = 0; i < TAGS; i++) begin
      bm_req_o.valid[i] = set_i.way[i].valid;
      bm_req_o.start[i] = set_i.way[i].start;
      bm_req_o.size[i]  = (SLOT_W + 1)'(size_now[i]);
    end
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      IDLE: begin
        if (start_i) state_d = kind_now[1] ? BUILD : SELECT;
      end
      SELECT: if (bm_valid_i) state_d = DONE;
      BUILD: state_d = DONE;
      DONE: begin
        if (finish_i) state_d = !start_i ? IDLE : kind_now[1] ? BUILD : SELECT;
      end
      default: state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= IDLE;
    else state_q <= state_d;
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q      <= req_i;
      thresh_q   <= thresh_i;
      order_q    <= order_i;
      set_q      <= set_i;
      way_q      <= way_i;
      kind_q     <= kind_now;
      resident_q <= resident_i;
      size_q     <= size_now;
      before_q   <= before_now;
      in_range_q <= in_range_now;
    end
  end

  // Ways valid in the captured set
  logic [TAGS-1:0] held_valid;

  always_comb begin
    for (int i = 0; i < TAGS; i++) held_valid[i] = set_q.way[i].valid;
  end

  // Failed lines of a repair that no full write replaced are never written back
  line_vec_t [TAGS-1:0] repair_mask;

  always_comb begin
    repair_mask = '0;
    if (kind_q == 2'd3) repair_mask[way_q] = repair_drop_i;
  end

  // New layout
  logic layout_en;
  tag_set_t set_new;
  logic [TAGS-1:0] evict;
  logic [TAGS-1:0] victim_dirty;
  logic [WAY_W-1:0] owner;
  logic [SLOT_W-1:0] owner_start;
  line_vec_t owner_present_old;
  line_vec_t owner_present_new;
  line_vec_t fetch;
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
  line_state_e demand_state;
  line_vec_t below_line;
  mshr_alloc_t mshr_new;
  victim_group_t group_new;
  hold_req_t hold_new;
  trace_t trace_new;
  pipe_events_t events_new;
  logic [TAGS:0] batch_valid_new;
  pred_update_t [TAGS:0] batch_new;
  logic group_needed_new;

  assign layout_en = (state_q == SELECT && bm_valid_i) || state_q == BUILD;

  // Pick victims
  // This block stays apart from the layout block, because the victim listing reads the
  // evict mask and feeds the layout block. Verilator treats one shared block as a loop.
  always_comb begin
    evict = '0;
    owner = way_q;
    unique case (kind_q)
      2'd1: begin
        if (bm_result_i.bm_case == BM_EVICT) evict[bm_result_i.neighbor] = 1'b1;
      end
      2'd2: evict = in_range_q;
      default: evict[way_q] = resident_q;
    endcase
  end

  // List victims by start
  plc_victim_list u_victim_list (
      .set_i          (set_q),
      .evict_i        (evict),
      .before_i       (before_q),
      .size_i         (size_q),
      .repair_mask_i  (repair_mask),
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
    demand_state = (req_q.kind == REQ_WRITE) ? LS_DIRTY : LS_CLEAN;
    below_line = line_vec_t'((SB_LINES'(1) << req_q.line) - SB_LINES'(1));

    // Compact ranks around the victims
    for (int i = 0; i < TAGS; i++) begin
      logic [RANK_W:0] rank;
      rank = {1'b0, set_q.rank[i]};
      for (int j = 0; j < TAGS; j++) begin
        if (evict[j] && set_q.rank[j] < set_q.rank[i]) rank = rank - 1'b1;
      end
      if (kind_q == 2'd1 && set_q.rank[i] < set_q.rank[way_q]) rank = rank + 1'b1;
      set_new.rank[i] = RANK_W'(rank);
      victim_dirty[i] = |victims[i].dirty;
      if (evict[i]) begin
        set_new.way[i]  = '0;
        set_new.rank[i] = '0;
      end
    end

    // Place the demanded line
    owner_present_old = present_of(set_q.way[way_q].state);
    owner_start = set_q.way[way_q].start;
    if (!kind_q[1]) begin
      set_new.way[owner].state[req_q.line] = demand_state;
      set_new.rank[owner] = '0;
    end
    if (kind_q == 2'd1 && bm_result_i.bm_case == BM_RELOCATE) begin
      set_new.way[bm_result_i.neighbor].start = bm_result_i.new_start;
    end

    // Check the early update
    owner_present_new = present_of(set_new.way[owner].state);
    owner_used = count_of(used_of(set_new.way[owner].state));
    owner_level = level_for(owner_used, thresh_q);
    if (!kind_q[1] && owner_level > set_new.way[owner].level) begin
      set_new.way[owner].level = owner_level;
    end

    // Fetch and hand-off records
    fetch = '0;
    if (kind_q == 2'd1) fetch[req_q.line] = 1'b1;
    if (req_q.kind == REQ_WRITE && req_q.full) fetch[req_q.line] = 1'b0;

    mshr_new = '0;
    mshr_new.set = req_q.set;
    mshr_new.tag = req_q.tag;
    mshr_new.start = owner_start;
    mshr_new.present = owner_present_new;
    mshr_new.fetch = fetch;
    mshr_new.line = req_q.line;
    unique case (bm_result_i.bm_case)
      BM_RELOCATE: mshr_new.kind = OP_RELOCATE;
      BM_EVICT: mshr_new.kind = OP_EVICT_NB;
      default: mshr_new.kind = OP_GROW;
    endcase
    if (bm_result_i.bm_case != BM_GROW) begin
      mshr_new.nb_tag = set_q.way[bm_result_i.neighbor].tag;
      mshr_new.nb_old_start = set_q.way[bm_result_i.neighbor].start;
      mshr_new.nb_present = present_of(set_q.way[bm_result_i.neighbor].state);
    end
    if (bm_result_i.bm_case == BM_RELOCATE) mshr_new.nb_new_start = bm_result_i.new_start;

    group_new = '0;
    group_new.set = req_q.set;
    group_new.victim = victims;
    unique case (kind_q)
      2'd1: group_new.mask = evict;
      2'd2: group_new.mask = req_q.maint_flush ? (evict & victim_dirty) : '0;
      default: group_new.mask = evict & victim_dirty;
    endcase
    group_needed_new = |group_new.mask;

    hold_new = '0;
    hold_new.req.write = req_q.kind == REQ_WRITE;
    hold_new.req.set = req_q.set;
    hold_new.req.slot = owner_start + SLOT_W'(count_of(owner_present_old & below_line));
    hold_new.req.buffer = (req_q.kind == REQ_WRITE) ? NBUF_WDB : NBUF_RBUF;
    hold_new.req.index = (req_q.kind == REQ_WRITE) ? BUF_IDX_W'(req_q.wdb) : BUF_IDX_W'(req_q.rbuf);
    hold_new.sb = {req_q.tag, req_q.set};
    hold_new.line = req_q.line;
    hold_new.full = req_q.kind == REQ_WRITE && req_q.full;

    // Trace and counters
    trace_new = '0;
    trace_new.order = order_q;
    trace_new.set = req_q.set;
    trace_new.evict_mask = listed;
    trace_new.evict_tag = listed_tag;
    trace_new.evict_start = listed_start;
    if (!kind_q[1]) begin
      trace_new.tag   = req_q.tag;
      trace_new.start = owner_start;
    end
    if (kind_q == 2'd3) begin
      trace_new.tag = req_q.tag;
      if (resident_q) trace_new.start = set_q.way[way_q].start;
    end
    events_new = '0;
    events_new.lines_used = used_sum;
    events_new.lines_unused = unused_sum;
    events_new.hole_delta = (SLOT_W + 6)'(freed_sum);
    unique case (kind_q)
      2'd1: begin
        unique case (bm_result_i.bm_case)
          BM_RELOCATE: begin
            trace_new.kind = TRACE_BM_RELOCATE;
            trace_new.reloc_start = bm_result_i.new_start;
            events_new.bm_relocate = 1'b1;
          end
          BM_EVICT: begin
            trace_new.kind = TRACE_BM_EVICT;
            events_new.bm_evict = 1'b1;
          end
          default: begin
            trace_new.kind = TRACE_BM_GROW;
            events_new.bm_grow = 1'b1;
          end
        endcase
        events_new.hole_delta = events_new.hole_delta - 1'b1;
      end
      2'd2: trace_new.kind = TRACE_MAINT;
      default: begin
        trace_new.kind = TRACE_REPAIR;
        events_new.lines_used = '0;
        events_new.lines_unused = '0;
      end
    endcase
    events_new.lines_fetched = count_of(fetch);

    // Predictor updates, victims first
    batch_valid_new = '0;
    batch_new = '0;
    if (!kind_q[1]) begin
      batch_valid_new[TAGS-1:0] = listed;
      batch_new[TAGS-1:0] = listed_update;
      batch_valid_new[TAGS] = owner_level > set_q.way[owner].level;
      batch_new[TAGS].key = set_new.way[owner].key;
      batch_new[TAGS].used = used_of(set_new.way[owner].state);
    end
  end

  always_ff @(posedge clk_i) begin
    if (layout_en) begin
      set_out_q      <= set_new;
      mshr_needed_q  <= !kind_q[1];
      mshr_q         <= mshr_new;
      group_needed_q <= group_needed_new;
      group_q        <= group_new;
      hold_needed_q  <= !kind_q[1];
      hold_q         <= hold_new;
      trace_q        <= trace_new;
      events_q       <= events_new;
      batch_valid_q  <= batch_valid_new;
      batch_q        <= batch_new;
    end
  end

  assign busy_o         = state_q != IDLE;
  assign req_o          = req_q;
  assign done_o         = state_q == DONE;
  assign set_o          = set_out_q;
  assign mshr_needed_o  = mshr_needed_q;
  assign mshr_o         = mshr_q;
  assign group_needed_o = group_needed_q;
  assign group_o        = group_q;
  assign hold_needed_o  = hold_needed_q;
  assign hold_o         = hold_q;
  assign trace_o        = trace_q;
  assign events_o       = events_q;
  assign batch_valid_o  = batch_valid_q;
  assign batch_o        = batch_q;

  `PLC_ASSERT(a_finish_when_done, finish_i |-> state_q == DONE)
  `PLC_ASSERT(a_no_stray_bm, bm_valid_i |-> state_q == SELECT && kind_q == 2'd1)
  `PLC_ASSERT(a_evict_valid, layout_en |-> (evict & ~held_valid) == '0)
  `PLC_ASSERT(a_resident_miss,
              accept && req_i.kind != REQ_MAINT && req_i.kind != REQ_REPAIR |-> resident_i)
  `PLC_ASSERT(a_start_taken, start_i |-> accept)

endmodule
