// Tag pipeline

`include "plc_assert.svh"

module plc_tag_pipe
  import plc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic          [SLICE_W-1:0] slice_id_i,
    output logic                        init_done_o,
    input  logic                        pipe_valid_i,
    input  pipe_req_t                   pipe_req_i,
    output logic                        pipe_ready_o,
    input  logic          [ ADDR_W-1:0] maint_lo_i,
    input  logic          [ ADDR_W-1:0] maint_hi_i,
    // hits to the near scheduler
    output logic                        near_valid_o,
    output near_req_t                   near_req_o,
    input  logic                        near_ready_i,
    // held requests
    output logic                        hold_valid_o,
    output hold_req_t                   hold_req_o,
    input  logic                        hold_ready_i,
    // requests to failed lines
    output logic                        fail_valid_o,
    output fail_resp_t                  fail_o,
    output cam_query_t                  s4_query_o,
    input  logic                        s4_failed_i,
    output logic                        full_valid_o,
    output cam_query_t                  full_o,
    // repair steps
    output logic                        repair_done_o,
    output logic          [ MSHR_W-1:0] repair_done_idx_o,
    input  line_vec_t                   repair_drop_i,
    // hazard CAM
    output logic                        cam_query_valid_o,
    output cam_query_t                  cam_query_o,
    input  cam_result_t                 cam_result_i,
    // structural decision
    output logic                        mshr_valid_o,
    output mshr_alloc_t                 mshr_alloc_o,
    output logic                        mshr_defer_o,
    input  logic                        mshr_ready_i,
    input  logic          [ MSHR_W-1:0] mshr_alloc_idx_i,
    input  logic          [  MSHRS-1:0] mshr_busy_i,
    output logic                        group_valid_o,
    output victim_group_t               group_o,
    input  logic                        group_ready_i,
    // placement of a super-block miss
    output logic                        place_valid_o,
    output logic          [ MSHR_W-1:0] place_mshr_o,
    output logic          [ SLOT_W-1:0] place_start_o,
    // predictor
    output logic                        pred_lookup_valid_o,
    output pred_key_t                   pred_lookup_key_o,
    input  logic                        pred_lookup_ready_i,
    input  logic                        pred_result_valid_i,
    input  pred_result_t                pred_result_i,
    output logic                        pred_update_valid_o,
    output pred_update_t                pred_update_o,
    input  logic                        pred_update_ready_i,
    // victim selector
    output logic                        vsel_valid_o,
    output vsel_req_t                   vsel_req_o,
    input  logic                        vsel_valid_i,
    input  vsel_result_t                vsel_result_i,
    output logic                        bm_valid_o,
    output bm_req_t                     bm_req_o,
    input  logic                        bm_valid_i,
    input  bm_result_t                  bm_result_i,
    // CSR side
    output pipe_events_t                events_o,
    output logic                        trace_valid_o,
    output trace_t                      trace_o,
    output logic                        dbg_valid_o,
    output dbg_data_t                   dbg_data_o,
    output logic                        maint_last_o
);

  localparam int unsigned INDEX_W = $clog2(BANK_SETS);
  localparam int unsigned UPD_RECORDS = 4;
  localparam int unsigned UPD_REC_W = $clog2(UPD_RECORDS);

  function automatic logic ranks_ok(input tag_set_t set);
    logic [TAGS-1:0] seen;
    logic [RANK_W:0] count;
    seen  = '0;
    count = '0;
    for (int i = 0; i < TAGS; i++) count = count + set.way[i].valid;
    for (int i = 0; i < TAGS; i++) begin
      if (set.way[i].valid) begin
        if ((RANK_W + 1)'(set.rank[i]) >= count || seen[set.rank[i]]) return 1'b0;
        seen[set.rank[i]] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  // Reset walk and configuration
  logic init_busy_q;
  logic [INDEX_W-1:0] init_index_q;
  cfg_t cfg_q;
  logic [31:0] order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q  <= 1'b1;
      init_index_q <= '0;
    end else if (init_busy_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == INDEX_W'(BANK_SETS - 1)) init_busy_q <= 1'b0;
    end
  end

  assign init_done_o = !init_busy_q;

  // Stage registers
  logic s2_valid_q;
  logic s2_fresh_q;
  pipe_req_t s2_req_q;
  tag_set_t s2_data_q;

  logic s3_valid_q;
  pipe_req_t s3_req_q;
  tag_set_t s3_set_q;
  logic s3_hit_q;
  logic s3_struct_q;
  logic s3_miss_q;
  logic s3_attach_q;
  logic s3_resident_q;
  logic [WAY_W-1:0] s3_way_q;

  logic s4_valid_q;
  logic s4_hold_q;
  logic s4_rel_q;
  hold_req_t s4_req_q;

  // Stage control
  logic s1_read;
  logic s1_fire;
  logic s2_free;
  logic s2_fire;
  logic s2_wait;
  logic s2_attach;
  logic s3_fin;
  logic s3_free;
  logic s4_free;
  logic s4_fire;
  logic dec_start;
  logic dec_busy;
  logic dec_done;
  logic s3_writes;
  logic s3_bank_write;
  tag_set_t s3_hit_out;

  // Allocation and placement
  logic s3_alloc;
  line_vec_t s3_footprint;
  logic place_busy;
  logic place_ready;
  logic place_finish;
  logic [SET_W-1:0] place_set_idx;
  logic [WAY_W-1:0] place_owner;
  logic [SLOT_W-1:0] place_start;
  logic start_known;
  logic [SLOT_W-1:0] start_slot;
  tag_set_t place_layout;
  tag_set_t place_set;

  // Layout written off the main path, by the placement or by a one-step decision
  logic off_busy;
  logic off_open;
  logic off_finish;
  logic [SET_W-1:0] off_set_idx;
  tag_set_t off_set;

  // Banks
  logic [BANKS-1:0] bank_rd_en;
  logic [BANKS-1:0] bank_wr_en;
  logic [BANKS-1:0] bank_place_wr;
  logic [BANKS-1:0] bank_fwd_hit;
  logic [BANKS-1:0] bank_busy;
  tag_set_t [BANKS-1:0] bank_rd_data;
  tag_set_t [BANKS-1:0] bank_fwd_data;

  assign s1_read = pipe_req_i.kind != REQ_MARKER && pipe_req_i.kind != REQ_ILLEGAL;
  assign pipe_ready_o = !init_busy_q && s2_free &&
      !(s1_read && bank_busy[pipe_req_i.set[BANK_W-1:0]]);
  assign s1_fire = pipe_valid_i && pipe_ready_o;

  // Count the writes that can reach each bank in this cycle
  logic s2_reads;
  logic [BANKS-1:0][1:0] bank_writers;

  assign s2_reads = s2_req_q.kind != REQ_MARKER && s2_req_q.kind != REQ_ILLEGAL;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_writers[b] =
        2'(s3_valid_q && s3_bank_write && s3_req_q.set[BANK_W-1:0] == BANK_W'(b)) +
        2'(off_busy && off_set_idx[BANK_W-1:0] == BANK_W'(b));
    assign bank_rd_en[b] = s1_fire && s1_read && pipe_req_i.set[BANK_W-1:0] == BANK_W'(b);
    assign bank_place_wr[b] = off_finish && off_set_idx[BANK_W-1:0] == BANK_W'(b);
    assign bank_wr_en[b] = bank_place_wr[b] ||
        (s3_fin && s3_bank_write && s3_req_q.set[BANK_W-1:0] == BANK_W'(b));

    plc_tag_bank u_bank (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_en_i(init_busy_q),
        .init_index_i(init_index_q),
        .rd_en_i(bank_rd_en[b]),
        .rd_index_i(pipe_req_i.set[SET_W-1:BANK_W]),
        .rd_data_o(bank_rd_data[b]),
        .wr_en_i(bank_wr_en[b]),
        .wr_index_i  (bank_place_wr[b] ? off_set_idx[SET_W-1:BANK_W] :
                                         s3_req_q.set[SET_W-1:BANK_W]),
        .wr_data_i(bank_place_wr[b] ? off_set : s3_hit_out),
        .fwd_index_i(s2_req_q.set[SET_W-1:BANK_W]),
        .fwd_hit_o(bank_fwd_hit[b]),
        .fwd_data_o(bank_fwd_data[b]),
        .writers_i(bank_writers[b]),
        .busy_o(bank_busy[b])
    );
  end

  // S2 set with forwarding
  logic s3_fwd;
  logic off_fwd;
  tag_set_t s2_set;

  assign s3_fwd = s3_valid_q && s3_hit_q && s3_req_q.set == s2_req_q.set;
  assign off_fwd = off_finish && off_set_idx == s2_req_q.set;

  always_comb begin
    s2_set = s2_fresh_q ? bank_rd_data[s2_req_q.set[BANK_W-1:0]] : s2_data_q;
    if (s3_fwd) s2_set = s3_hit_out;
    else if (off_fwd) s2_set = off_set;
    else if (bank_fwd_hit[s2_req_q.set[BANK_W-1:0]])
      s2_set = bank_fwd_data[s2_req_q.set[BANK_W-1:0]];
  end

  // S2 classification and hit update
  logic [TAGS-1:0] s2_match;
  logic [WAY_W-1:0] s2_way;
  logic s2_resident;
  logic s2_access;
  logic s2_hit;
  logic s2_struct;
  line_state_e s2_state;
  tag_set_t s2_set_new;

  always_comb begin
    s2_way = '0;
    for (int i = 0; i < TAGS; i++) begin
      s2_match[i] = s2_set.way[i].valid && s2_set.way[i].tag == s2_req_q.tag;
      if (s2_match[i]) s2_way = WAY_W'(i);
    end
    s2_resident = |s2_match;
    s2_state = s2_set.way[s2_way].state[s2_req_q.line];
    s2_access = s2_req_q.kind == REQ_READ || s2_req_q.kind == REQ_WRITE;
    s2_hit = s2_access && s2_resident && s2_state != LS_ABSENT;
    s2_struct = (s2_access && !s2_hit) || s2_req_q.kind == REQ_MAINT || s2_req_q.kind == REQ_REPAIR;

    s2_set_new = s2_set;
    if (s2_hit) begin
      for (int i = 0; i < TAGS; i++) begin
        if (s2_set.rank[i] < s2_set.rank[s2_way]) s2_set_new.rank[i] = s2_set.rank[i] + 1'b1;
      end
      s2_set_new.rank[s2_way] = '0;
      if (s2_req_q.kind == REQ_WRITE) s2_set_new.way[s2_way].state[s2_req_q.line] = LS_DIRTY;
      else if (s2_state == LS_FETCHED) s2_set_new.way[s2_way].state[s2_req_q.line] = LS_CLEAN;
    end
  end

  // Attach footprint lines to a placement in flight
  logic s3_attach_early;
  pred_update_t s3_attach_update;
  logic [SLOT_W-1:0] s3_attach_offset;
  state_vec_t attach_state;
  logic [1:0] attach_level;

  plc_tag_attach u_attach (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .thresh_i         (cfg_q.thresh),
      .alloc_i          (s3_alloc),
      .alloc_req_i      (s3_req_q),
      .alloc_footprint_i(s3_footprint),
      .open_i           (place_busy && !place_finish),
      .s2_fire_i        (s2_fire),
      .s2_access_i      (s2_access),
      .s2_req_i         (s2_req_q),
      .s2_attach_o      (s2_attach),
      .s3_req_i         (s3_req_q),
      .s3_take_i        (s3_fin && s3_attach_q),
      .s3_early_o       (s3_attach_early),
      .s3_update_o      (s3_attach_update),
      .s3_offset_o      (s3_attach_offset),
      .state_o          (attach_state),
      .level_o          (attach_level)
  );

  // Merge the attached hits into the layout the placement writes
  always_comb begin
    place_set = place_layout;
    place_set.way[place_owner].state = attach_state;
    place_set.way[place_owner].level = attach_level;
  end

  // Keep a request of a set with a layout still to come in S2, where the layout write
  // reaches it through the forward. In S3 it would carry a stale set.
  assign s2_wait = s2_reads && !s2_attach &&
      ((s3_valid_q && s3_struct_q && s3_req_q.set == s2_req_q.set) ||
       (off_open && off_set_idx == s2_req_q.set));
  assign s2_free = !s2_valid_q || s2_fire;
  assign s2_fire = s2_valid_q && s3_free && !s2_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_fresh_q <= 1'b0;
    end else begin
      if (s2_free) s2_valid_q <= s1_fire;
      s2_fresh_q <= s1_fire && s1_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_fire) s2_req_q <= pipe_req_i;
    s2_data_q <= s2_set;
  end

  // S3 early update and slot
  line_vec_t below_line;
  logic [1:0] s3_level;
  logic s3_early;
  logic [SLOT_W-1:0] s3_slot;
  near_req_t s3_near;

  always_comb begin
    below_line = line_vec_t'((SB_LINES'(1) << s3_req_q.line) - SB_LINES'(1));
    s3_level   = level_for(count_of(used_of(s3_set_q.way[s3_way_q].state)), cfg_q.thresh);
    s3_early   = s3_hit_q && s3_level > s3_set_q.way[s3_way_q].level;
    s3_hit_out = s3_set_q;
    if (s3_early) s3_hit_out.way[s3_way_q].level = s3_level;

    s3_slot = s3_set_q.way[s3_way_q].start +
        SLOT_W'(count_of(present_of(s3_set_q.way[s3_way_q].state) & below_line));
    // An attached request takes its slot once the placement knows its start
    if (s3_attach_q) s3_slot = start_known ? s3_attach_offset + start_slot : s3_attach_offset;
    s3_near.write = s3_req_q.kind == REQ_WRITE;
    s3_near.set = s3_req_q.set;
    s3_near.slot = s3_slot;
    s3_near.buffer = (s3_req_q.kind == REQ_WRITE) ? NBUF_WDB : NBUF_RBUF;
    s3_near.index = (s3_req_q.kind == REQ_WRITE) ? BUF_IDX_W'(s3_req_q.wdb) :
        BUF_IDX_W'(s3_req_q.rbuf);
  end

  assign cam_query_valid_o = s3_valid_q && (s3_hit_q || s3_attach_q);
  assign cam_query_o.sb    = {s3_req_q.tag, s3_req_q.set};
  assign cam_query_o.line  = s3_req_q.line;

  // Predictor lookup ahead of S3
  logic upd_space;
  logic upd_drained;
  logic upd_push;
  logic upd_push_any;
  logic [TAGS:0] upd_push_valid;
  pred_update_t [TAGS:0] upd_push_update;
  logic [UPD_REC_W-1:0] upd_reserve_idx;
  logic s3_fp_ready;
  logic s3_pred_hit;

  plc_tag_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .default_fp_i  (cfg_q.default_fp),
      .drained_i     (upd_drained),
      .queued_i      (upd_push_any || s3_alloc || dec_start),
      .s2_fire_i     (s2_fire),
      .s2_miss_i     (s2_access && !s2_resident && !s2_attach),
      .s2_hint_i     (s2_req_q.hint),
      .s2_line_i     (s2_req_q.line),
      .s3_miss_i     (s3_valid_q && s3_miss_q),
      .s3_hint_i     (s3_req_q.hint),
      .s3_line_i     (s3_req_q.line),
      .ready_o       (s3_fp_ready),
      .hit_o         (s3_pred_hit),
      .footprint_o   (s3_footprint),
      .lookup_valid_o(pred_lookup_valid_o),
      .lookup_key_o  (pred_lookup_key_o),
      .lookup_ready_i(pred_lookup_ready_i),
      .result_valid_i(pred_result_valid_i),
      .result_i      (pred_result_i)
  );

  // Allocate a super-block miss in S3
  logic s3_alloc_base;
  mshr_alloc_t miss_op;

  assign s3_alloc_base = s3_valid_q && s3_miss_q && s3_fp_ready && !place_busy && !dec_busy &&
      upd_space;
  assign s3_alloc = s3_alloc_base && mshr_ready_i;

  always_comb begin
    miss_op = '0;
    miss_op.kind = OP_FILL;
    miss_op.set = s3_req_q.set;
    miss_op.tag = s3_req_q.tag;
    miss_op.present = s3_footprint;
    miss_op.fetch = s3_footprint;
    miss_op.line = s3_req_q.line;
    if (s3_req_q.kind == REQ_WRITE && s3_req_q.full) miss_op.fetch[s3_req_q.line] = 1'b0;
  end

  // Place the super-block miss off the pipeline
  logic place_group_needed;
  victim_group_t place_group;
  hold_req_t place_hold;
  trace_t place_trace;
  pipe_events_t place_events;
  logic place_fill;
  logic [UPD_REC_W-1:0] place_record;
  logic [TAGS:0] place_batch_valid;
  pred_update_t [TAGS:0] place_batch;

  plc_tag_place #(
      .REC_W(UPD_REC_W)
  ) u_place (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (s3_alloc),
      .req_i         (s3_req_q),
      .set_i         (s3_set_q),
      .footprint_i   (s3_footprint),
      .pred_hit_i    (s3_pred_hit),
      .policy_i      (cfg_q.policy),
      .thresh_i      (cfg_q.thresh),
      .mshr_i        (mshr_alloc_idx_i),
      .record_i      (upd_reserve_idx),
      .order_i       (order_q),
      .busy_o        (place_busy),
      .set_idx_o     (place_set_idx),
      .vsel_valid_o  (vsel_valid_o),
      .vsel_req_o    (vsel_req_o),
      .vsel_valid_i  (vsel_valid_i),
      .vsel_result_i (vsel_result_i),
      .ready_o       (place_ready),
      .finish_i      (place_finish),
      .set_o         (place_layout),
      .owner_o       (place_owner),
      .mshr_o        (place_mshr_o),
      .place_o       (place_start),
      .start_known_o (start_known),
      .start_slot_o  (start_slot),
      .group_needed_o(place_group_needed),
      .group_o       (place_group),
      .hold_o        (place_hold),
      .trace_o       (place_trace),
      .events_o      (place_events),
      .fill_o        (place_fill),
      .record_o      (place_record),
      .batch_valid_o (place_batch_valid),
      .batch_o       (place_batch)
  );

  // The placement finishes in one cycle: bank write, victim group, held request, update
  // batch and placement message. It has the bank port and the hold output first, and it
  // waits for an attached request in S3 so that the layout it writes includes that hit.
  logic s4_holding;

  assign place_finish = place_ready && !s4_holding && !(s3_valid_q && s3_attach_q) &&
      hold_ready_i && (!place_group_needed || group_ready_i);
  assign place_valid_o = place_finish;
  assign place_start_o = place_start;

  // Decide block misses, maintenance and repair steps in one step
  logic dec_finish;
  // Only the set, kind and repair fields of the request in flight are used here
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_req_t dec_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [UPD_REC_W-1:0] dec_record_q;
  tag_set_t dec_set;
  logic dec_mshr_needed;
  logic dec_group_needed;
  logic dec_hold_needed;
  mshr_alloc_t dec_mshr;
  victim_group_t dec_group;
  hold_req_t dec_hold;
  trace_t dec_trace;
  pipe_events_t dec_events;
  logic [TAGS:0] dec_batch_valid;
  pred_update_t [TAGS:0] dec_batch;

  plc_tag_decide u_decide (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slice_id_i    (slice_id_i),
      .maint_lo_i    (maint_lo_i),
      .maint_hi_i    (maint_hi_i),
      .thresh_i      (cfg_q.thresh),
      .order_i       (order_q),
      .start_i       (dec_start),
      .req_i         (s3_req_q),
      .set_i         (s3_set_q),
      .resident_i    (s3_resident_q),
      .way_i         (s3_way_q),
      .repair_drop_i (repair_drop_i),
      .bm_valid_o    (bm_valid_o),
      .bm_req_o      (bm_req_o),
      .bm_valid_i    (bm_valid_i),
      .bm_result_i   (bm_result_i),
      .busy_o        (dec_busy),
      .req_o         (dec_req),
      .done_o        (dec_done),
      .finish_i      (dec_finish),
      .set_o         (dec_set),
      .mshr_needed_o (dec_mshr_needed),
      .mshr_o        (dec_mshr),
      .group_needed_o(dec_group_needed),
      .group_o       (dec_group),
      .hold_needed_o (dec_hold_needed),
      .hold_o        (dec_hold),
      .trace_o       (dec_trace),
      .events_o      (dec_events),
      .batch_valid_o (dec_batch_valid),
      .batch_o       (dec_batch)
  );

  // Hand-off of a decision
  logic dec_free;
  logic dec_mshr_ok;
  logic dec_group_ok;
  logic dec_hold_ok;

  // A one-step decision leaves S3 once the placement in flight is done, so that traces,
  // set chain entries and the hold output stay in decision order. It also waits until no
  // older request is left in S4, so that an older hit's near access to the set goes out
  // ahead of the decision's own near operations.
  assign dec_free = !dec_busy || dec_finish;
  assign dec_start = s3_valid_q && s3_struct_q && !s3_miss_q && dec_free && !place_busy &&
      upd_space && s4_free;
  assign dec_mshr_ok = !dec_mshr_needed || mshr_ready_i;
  assign dec_group_ok = !dec_group_needed || group_ready_i;
  assign dec_hold_ok = !dec_hold_needed || (hold_ready_i && !s4_holding);
  // Raise the three hand-offs only together, once every receiver is ready, so none of them
  // is ever left waiting on a withdrawn decision. No receiver's ready depends on its valid.
  assign dec_finish = dec_done && dec_mshr_ok && dec_group_ok && dec_hold_ok;
  assign mshr_valid_o = s3_alloc || (dec_finish && dec_mshr_needed);
  assign mshr_alloc_o = dec_busy ? dec_mshr : miss_op;
  assign mshr_defer_o = !dec_busy;
  assign group_valid_o = (place_finish && place_group_needed) || (dec_finish && dec_group_needed);
  assign group_o = place_busy ? place_group : dec_group;

  always_ff @(posedge clk_i) begin
    if (dec_start) dec_record_q <= upd_reserve_idx;
  end

  // Off-path layout write
  assign off_busy = place_busy || dec_busy;
  assign off_finish = place_finish || dec_finish;
  assign off_open = off_busy && !off_finish;
  assign off_set_idx = place_busy ? place_set_idx : dec_req.set;
  assign off_set = place_busy ? place_set : dec_set;

  // S3 completion
  // A hit waits while an off-path layout writes its bank. It stays out of S4 while the
  // placement waits for the hold output, and while a decision waits for the hold output
  // that S4 has.
  logic hit_blocked;

  assign hit_blocked =
      (place_ready && (!place_finish ||
                       place_set_idx[BANK_W-1:0] == s3_req_q.set[BANK_W-1:0])) ||
      (dec_finish && dec_req.set[BANK_W-1:0] == s3_req_q.set[BANK_W-1:0]) ||
      (dec_done && !dec_finish && dec_hold_needed && s4_holding);
  assign s3_writes = s3_hit_q || s3_struct_q;
  assign s3_bank_write = s3_hit_q;

  always_comb begin
    if (s3_hit_q) s3_fin = s3_valid_q && s4_free && (upd_space || !s3_early) && !hit_blocked;
    else if (s3_attach_q) s3_fin = s3_valid_q && s4_free && (upd_space || !s3_attach_early);
    else if (s3_miss_q) s3_fin = s3_alloc;
    else if (s3_struct_q) s3_fin = dec_start;
    else s3_fin = s3_valid_q;
  end

  assign s3_free = !s3_valid_q || s3_fin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (s3_free) begin
      s3_valid_q <= s2_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_fire) begin
      s3_req_q      <= s2_req_q;
      s3_set_q      <= s2_set_new;
      s3_hit_q      <= s2_hit;
      s3_struct_q   <= s2_struct && !s2_attach;
      s3_miss_q     <= s2_access && !s2_resident && !s2_attach;
      s3_attach_q   <= s2_attach;
      s3_resident_q <= s2_resident;
      s3_way_q      <= s2_way;
    end
  end

  // Configuration markers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.policy <= POLICY_LRU_EXPAND;
      cfg_q.thresh <= 24'h302010;
      cfg_q.default_fp <= line_vec_t'(64'hFFFF);
      order_q <= '0;
    end else if (s3_fin) begin
      if (s3_req_q.kind == REQ_MARKER) begin
        unique case (s3_req_q.marker)
          MARK_POLICY: cfg_q.policy <= policy_e'(s3_req_q.data[1:0]);
          MARK_THRESH: cfg_q.thresh <= s3_req_q.data[23:0];
          MARK_FP_LO:  cfg_q.default_fp[31:0] <= s3_req_q.data;
          default: begin
            if (SB_LINES > 32) cfg_q.default_fp[SB_LINES-1:SB_LINES-32] <= s3_req_q.data;
          end
        endcase
      end
      if (s3_req_q.kind != REQ_MAINT && s3_req_q.kind != REQ_REPAIR) order_q <= order_q + 1'b1;
    end
  end

  // S4 dispatch. A request whose MSHR retired while it waited for the hold queue finds its
  // line in place, so it goes out as a hit. A request to a failed line is answered SLVERR at
  // once unless it is held, and the hold queue then checks it again at release.
  logic s4_hold;
  logic s4_error;

  assign s4_hold = s4_hold_q && mshr_busy_i[s4_req_q.mshr];
  // An attached request waits in S4 until its slot is known
  assign s4_holding = s4_valid_q && s4_hold && !s4_rel_q;
  assign s4_error = !s4_req_q.full && (s4_req_q.failed || s4_failed_i);
  assign s4_query_o = '{sb: s4_req_q.sb, line: s4_req_q.line};

  always_comb begin
    near_valid_o = s4_valid_q && !s4_hold && !s4_error;
    near_req_o   = s4_req_q.req;
    fail_valid_o = s4_valid_q && !s4_hold && s4_error;
    fail_o.write = s4_req_q.req.write;
    fail_o.index = s4_req_q.req.index;
    hold_valid_o = s4_holding;
    hold_req_o   = s4_req_q;
    if (place_ready && !s4_holding) begin
      hold_valid_o = place_finish;
      hold_req_o   = place_hold;
    end else if (dec_done && !s4_holding) begin
      hold_valid_o = dec_finish && dec_hold_needed;
      hold_req_o = dec_hold;
      hold_req_o.mshr = mshr_alloc_idx_i;
    end
  end

  assign s4_fire = s4_valid_q &&
      (s4_hold ? (hold_ready_i && !s4_rel_q) : (s4_error || near_ready_i));
  assign s4_free = !s4_valid_q || s4_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (s4_free) begin
      s4_valid_q <= s3_fin && (s3_hit_q || s3_attach_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_rel_q <= 1'b0;
    end else if (s4_free && s3_fin && (s3_hit_q || s3_attach_q)) begin
      s4_rel_q <= s3_attach_q && !start_known;
    end else if (s4_rel_q && start_known) begin
      s4_rel_q <= 1'b0;
    end
  end

  // Drop the hold for good once its MSHR has retired. A stalled request must not see the
  // index again when a younger decision reallocates it, because that operation never
  // moves the request's line.
  always_ff @(posedge clk_i) begin
    if (s4_rel_q && start_known) s4_req_q.req.slot <= s4_req_q.req.slot + start_slot;
    if (s4_valid_q && !mshr_busy_i[s4_req_q.mshr]) s4_hold_q <= 1'b0;
    if (s4_free && s3_fin && (s3_hit_q || s3_attach_q)) begin
      s4_hold_q       <= cam_result_i.hit;
      s4_req_q.req    <= s3_near;
      s4_req_q.mshr   <= cam_result_i.mshr;
      s4_req_q.sb     <= {s3_req_q.tag, s3_req_q.set};
      s4_req_q.line   <= s3_req_q.line;
      s4_req_q.full   <= s3_req_q.kind == REQ_WRITE && s3_req_q.full;
      s4_req_q.failed <= cam_result_i.failed;
    end
  end

  // Full writes end line failures, and repair steps free their records
  assign full_valid_o = s3_fin && s3_req_q.kind == REQ_WRITE && s3_req_q.full;
  assign full_o = '{sb: {s3_req_q.tag, s3_req_q.set}, line: s3_req_q.line};
  assign repair_done_o = dec_finish && dec_req.kind == REQ_REPAIR;
  assign repair_done_idx_o = dec_req.record;

  // Predictor updates
  // Every structural decision reserves its record when it leaves S3, and the placement
  // or the decision fills it.
  always_comb begin
    upd_push = s3_fin && (s3_bank_write || s3_attach_q);
    upd_push_valid = '0;
    upd_push_valid[TAGS] = s3_early;
    upd_push_update = '0;
    upd_push_update[TAGS].key = s3_set_q.way[s3_way_q].key;
    for (int j = 0; j < SB_LINES; j++) begin
      upd_push_update[TAGS].used[j] = s3_set_q.way[s3_way_q].state[j][1];
    end
    if (s3_attach_q) begin
      upd_push_valid[TAGS]  = s3_attach_early;
      upd_push_update[TAGS] = s3_attach_update;
    end
  end

  assign upd_push_any = upd_push && upd_push_valid != '0;

  plc_tag_updates #(
      .RECORDS(UPD_RECORDS)
  ) u_updates (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (upd_push),
      .push_valid_i  (upd_push_valid),
      .push_update_i (upd_push_update),
      .reserve_i     (s3_alloc || dec_start),
      .reserve_idx_o (upd_reserve_idx),
      .fill_i        (place_fill || dec_finish),
      .fill_idx_i    (dec_finish ? dec_record_q : place_record),
      .fill_valid_i  (dec_finish ? dec_batch_valid : place_batch_valid),
      .fill_update_i (dec_finish ? dec_batch : place_batch),
      .space_o       (upd_space),
      .drained_o     (upd_drained),
      .update_valid_o(pred_update_valid_o),
      .update_o      (pred_update_o),
      .update_ready_i(pred_update_ready_i)
  );

  // Counters, trace and debug
  pipe_events_t events_q;
  pipe_events_t events_d;
  logic trace_valid_q;
  trace_t trace_q;
  logic dbg_valid_q;
  dbg_data_t dbg_data_q;
  logic maint_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q      <= '0;
      trace_valid_q <= 1'b0;
      dbg_valid_q   <= 1'b0;
      maint_last_q  <= 1'b0;
    end else begin
      events_q      <= events_d;
      trace_valid_q <= place_finish || dec_finish;
      dbg_valid_q   <= s3_fin && s3_req_q.kind == REQ_DEBUG;
      maint_last_q  <= dec_finish && dec_req.kind == REQ_MAINT && dec_req.maint_last;
    end
  end

  always_comb begin
    events_d = '0;
    if (dec_finish) events_d = dec_events;
    if (place_finish) events_d = place_events;
    if (s3_fin && (s3_hit_q || s3_attach_q)) events_d.hit = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (place_finish) begin
      trace_q <= place_trace;
    end else if (dec_finish) begin
      trace_q <= dec_trace;
    end
    if (s3_fin && s3_req_q.kind == REQ_DEBUG) begin
      dbg_data_q.entry <= s3_set_q.way[s3_req_q.dbg_way];
      dbg_data_q.rank  <= s3_set_q.rank[s3_req_q.dbg_way];
    end
  end

  assign events_o      = events_q;
  assign trace_valid_o = trace_valid_q;
  assign trace_o       = trace_q;
  assign dbg_valid_o   = dbg_valid_q;
  assign dbg_data_o    = dbg_data_q;
  assign maint_last_o  = maint_last_q;

  `PLC_ASSERT(a_near_stable, near_valid_o && !near_ready_i |=> $stable(near_req_o))
  `PLC_ASSERT(a_near_kept, near_valid_o && !near_ready_i |=> near_valid_o)
  `PLC_ASSERT(a_s4_hold_stable, s4_holding && !hold_ready_i |=> s4_valid_q && $stable(hold_req_o))
  `PLC_ASSERT(a_s4_hold_withdrawn,
              s4_holding && !hold_ready_i ##1 !s4_hold |-> !mshr_busy_i[s4_req_q.mshr])
  `PLC_ASSERT(a_s4_rel_held, s4_valid_q && s4_rel_q |-> s4_hold)
  `PLC_ASSERT(a_attach_held, s3_valid_q && s3_attach_q |-> cam_result_i.hit)
  `PLC_ASSERT(a_attach_not_resident, s2_attach |-> !s2_resident)
  `PLC_ASSERT(a_one_class, s3_valid_q |-> !(s3_hit_q && s3_struct_q))
  `PLC_ASSERT(a_ranks_unique, s3_fin && s3_bank_write |-> ranks_ok(s3_hit_out))
  `PLC_ASSERT(a_dec_ranks_unique, dec_finish |-> ranks_ok(dec_set))
  `PLC_ASSERT(a_place_ranks_unique, place_finish |-> ranks_ok(place_set))
  `PLC_ASSERT(a_single_tag_match, s2_valid_q && s2_access |-> $onehot0(s2_match))
  `PLC_ASSERT(a_no_accept_in_init, init_busy_q |-> !pipe_ready_o)
  `PLC_ASSERT(a_hand_together, mshr_valid_o && mshr_ready_i |-> dec_finish || s3_alloc)
  `PLC_ASSERT(a_group_together, group_valid_o && group_ready_i |-> dec_finish || place_finish)
  `PLC_ASSERT(a_place_not_with_decision, !(place_busy && dec_finish))
  `PLC_ASSERT(a_place_set_held,
              place_busy && s3_valid_q && s3_writes |-> s3_req_q.set != place_set_idx)
  `PLC_ASSERT(a_dec_set_held,
              dec_busy && s3_valid_q && s3_writes |-> s3_req_q.set != dec_req.set)
  `PLC_ASSERT(a_dec_not_with_alloc, !(dec_busy && s3_alloc))
  `PLC_ASSERT(a_dec_start_alone, !(dec_start && place_busy))

endmodule
