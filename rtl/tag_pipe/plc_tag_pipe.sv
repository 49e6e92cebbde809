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
    output logic                        s4_held_o,
    output logic          [ MSHR_W-1:0] s4_held_mshr_o,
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
  localparam int unsigned PLACES = 2;
  localparam int unsigned ENTRIES = PLACES + 1;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned DECIDE = PLACES;
  localparam int unsigned PLACE_W = $clog2(PLACES);
  // Requests held on a placement in flight wait for its hand-off, so all placements
  // together keep half of the hold queue free for handed operations.
  localparam int unsigned ATTACH_MAX = HOLD_ENTRIES / 2;
  localparam int unsigned OUT_ENTRIES = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_ENTRIES + 1);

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
  logic [ENTRY_W-1:0] s3_entry_q;
  logic [PLACE_W-1:0] s3_place;
  logic s3_resident_q;
  logic [WAY_W-1:0] s3_way_q;

  logic s4_valid_q;
  logic s4_hold_q;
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
  logic s4_drained;
  logic s3_writes;
  logic s3_bank_write;
  tag_set_t s3_hit_out;

  // Allocation and placement entries
  logic s3_start;
  logic s3_alloc;
  logic [PLACES-1:0] place_linked;
  line_vec_t s3_footprint;
  logic [ENTRY_W-1:0] alloc_entry;
  logic place_free;
  logic [PLACES-1:0] place_busy;
  logic [PLACES-1:0] place_ready;
  logic [PLACES-1:0] place_finish;
  logic [PLACES-1:0][SET_W-1:0] place_set_idx;
  logic [PLACES-1:0][WAY_W-1:0] place_owner;
  logic [PLACES-1:0][SLOT_W-1:0] place_start;
  logic [PLACES-1:0] start_known;
  logic [PLACES-1:0][SLOT_W-1:0] start_slot;
  tag_set_t [PLACES-1:0] place_layout;
  tag_set_t [PLACES-1:0] place_set;

  // Hand-off order over the placement and decision entries
  logic [ENTRIES-1:0][ENTRY_W-1:0] turn_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] turn_hot_q;
  logic [ENTRIES-1:0] head_hot;
  logic [ENTRY_W:0] turn_count_q;
  logic [ENTRY_W-1:0] head;
  logic [PLACE_W-1:0] head_slot;
  logic head_valid;
  logic handoff;
  logic turn_push;
  logic [ENTRY_W-1:0] turn_entry;

  // Layout written off the main path by the head entry
  logic [ENTRIES-1:0] entry_busy;
  logic [ENTRIES-1:0] entry_open;
  logic [ENTRIES-1:0][SET_W-1:0] entry_set_idx;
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
  logic [1:0][INDEX_W-1:0] writer_index;

  assign writer_index[0] = s3_req_q.set[SET_W-1:BANK_W];
  assign writer_index[1] = off_set_idx[SET_W-1:BANK_W];

  assign s2_reads = s2_req_q.kind != REQ_MARKER && s2_req_q.kind != REQ_ILLEGAL;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_writers[b][0] = s3_valid_q && s3_bank_write &&
        s3_req_q.set[BANK_W-1:0] == BANK_W'(b);
    assign bank_writers[b][1] = head_valid && off_set_idx[BANK_W-1:0] == BANK_W'(b);
    assign bank_rd_en[b] = s1_fire && s1_read && pipe_req_i.set[BANK_W-1:0] == BANK_W'(b);
    assign bank_place_wr[b] = handoff && off_set_idx[BANK_W-1:0] == BANK_W'(b);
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
        .wr_index_i(bank_place_wr[b] ? off_set_idx[SET_W-1:BANK_W] : s3_req_q.set[SET_W-1:BANK_W]),
        .wr_data_i(bank_place_wr[b] ? off_set : s3_hit_out),
        .fwd_index_i(s2_req_q.set[SET_W-1:BANK_W]),
        .fwd_hit_o(bank_fwd_hit[b]),
        .fwd_data_o(bank_fwd_data[b]),
        .writer_valid_i(bank_writers[b]),
        .writer_index_i(writer_index),
        .busy_o(bank_busy[b])
    );
  end

  // S2 set with forwarding
  logic s3_fwd;
  logic off_fwd;
  tag_set_t s2_set;

  assign s3_fwd  = s3_valid_q && s3_hit_q && s3_req_q.set == s2_req_q.set;
  assign off_fwd = handoff && off_set_idx == s2_req_q.set;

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
  logic [PLACES-1:0] s2_attach_at;
  logic [PLACES-1:0] attach_early;
  logic [PLACES-1:0][1:0] attach_level_new;
  pred_update_t [PLACES-1:0] attach_update;
  logic [PLACES-1:0][SLOT_W-1:0] attach_offset;
  logic [PLACES-1:0][HOLD_IDX_W:0] attach_count;
  state_vec_t [PLACES-1:0] attach_state;
  logic [PLACES-1:0][1:0] attach_level;
  logic [HOLD_IDX_W+1:0] attached;
  logic attach_room;
  logic [ENTRY_W-1:0] s2_attach_entry;
  logic s3_attach_early;
  // The level after an attached request is read only by the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] s3_attach_level;
  /* verilator lint_on UNUSEDSIGNAL */
  pred_update_t s3_attach_update;
  logic [SLOT_W-1:0] s3_attach_offset;

  // Count the requests attached to every placement still in flight
  always_comb begin
    attached = '0;
    for (int p = 0; p < PLACES; p++) begin
      if (place_busy[p]) attached = attached + (HOLD_IDX_W + 2)'(attach_count[p]);
    end
  end

  assign attach_room = attached < (HOLD_IDX_W + 2)'(ATTACH_MAX);

  for (genvar p = 0; p < PLACES; p++) begin : g_attach
    plc_tag_attach u_attach (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .thresh_i         (cfg_q.thresh),
        .alloc_i          (s3_start && alloc_entry == ENTRY_W'(p)),
        .alloc_req_i      (s3_req_q),
        .alloc_footprint_i(s3_footprint),
        .open_i           (place_busy[p] && !place_finish[p]),
        .linked_i         (place_linked[p]),
        .room_i           (attach_room),
        .s2_fire_i        (s2_fire),
        .s2_access_i      (s2_access),
        .s2_req_i         (s2_req_q),
        .s2_attach_o      (s2_attach_at[p]),
        .s3_req_i         (s3_req_q),
        .s3_here_i        (s3_valid_q && s3_attach_q && s3_entry_q == ENTRY_W'(p)),
        .s3_take_i        (s3_fin && s3_attach_q && s3_entry_q == ENTRY_W'(p)),
        .s3_early_o       (attach_early[p]),
        .s3_level_o       (attach_level_new[p]),
        .s3_update_o      (attach_update[p]),
        .s3_offset_o      (attach_offset[p]),
        .count_o          (attach_count[p]),
        .state_o          (attach_state[p]),
        .level_o          (attach_level[p])
    );

    // Merge the attached requests into the layout the entry writes
    always_comb begin
      place_set[p] = place_layout[p];
      place_set[p].way[place_owner[p]].state = attach_state[p];
      place_set[p].way[place_owner[p]].level = attach_level[p];
    end
  end

  always_comb begin
    s2_attach_entry = '0;
    for (int p = 0; p < PLACES; p++) begin
      if (s2_attach_at[p]) s2_attach_entry = ENTRY_W'(p);
    end
  end

  assign s2_attach = |s2_attach_at;
  assign s3_place = PLACE_W'(s3_entry_q);
  assign s3_attach_early = attach_early[s3_place];
  assign s3_attach_level = attach_level_new[s3_place];
  assign s3_attach_update = attach_update[s3_place];
  assign s3_attach_offset = attach_offset[s3_place];

  // Keep a request of a set with a layout still to come in S2, where the layout write
  // reaches it through the forward. In S3 it would carry a stale set.
  logic s2_held;

  always_comb begin
    s2_held = s3_valid_q && s3_struct_q && s3_req_q.set == s2_req_q.set;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_open[e] && entry_set_idx[e] == s2_req_q.set) s2_held = 1'b1;
    end
  end

  assign s2_wait = s2_reads && !s2_attach && s2_held;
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
    // Give an attached request its offset alone while the start is unknown
    if (s3_attach_q) begin
      s3_slot = start_known[s3_place] ? s3_attach_offset + start_slot[s3_place] : s3_attach_offset;
    end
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
  logic upd_push;
  logic upd_push_any;
  logic [TAGS:0] upd_push_valid;
  pred_update_t [TAGS:0] upd_push_update;
  logic [UPD_REC_W-1:0] upd_reserve_idx;
  logic upd_reserve;
  logic [TAGS:0] upd_reserve_valid;
  pred_key_t [TAGS:0] upd_reserve_key;
  logic [1:0] upd_clash;
  logic upd_last_valid;
  pred_update_t upd_last;
  logic s3_fp_ready;
  logic s3_pred_hit;
  pred_key_t s2_key;
  pred_key_t s3_key;
  logic s3_named_s2;
  logic push_clash;
  logic push_same;
  logic reserve_clash;
  logic s2_clash;
  logic s2_forward;
  line_vec_t s2_forward_fp;
  logic s3_forward;

  assign s2_key = pred_key(s2_req_q.hint, s2_req_q.line);
  assign s3_key = pred_key(s3_req_q.hint, s3_req_q.line);

  // Name every key a decision leaving S3 can put in its record
  always_comb begin
    upd_reserve_valid = '0;
    upd_reserve_key = '0;
    upd_reserve_valid[TAGS] = 1'b1;
    upd_reserve_key[TAGS] = s3_key;
    for (int i = 0; i < TAGS; i++) begin
      upd_reserve_valid[i] = s3_set_q.way[i].valid;
      upd_reserve_key[i]   = s3_set_q.way[i].key;
    end
    s3_named_s2 = 1'b0;
    for (int k = 0; k <= TAGS; k++) begin
      if (upd_reserve_valid[k] && pred_index(upd_reserve_key[k]) == pred_index(s2_key)) begin
        s3_named_s2 = 1'b1;
      end
    end
  end

  // Find the youngest update of the history set of the miss in S2. A record that S3 queues
  // in this cycle is younger than any record already queued.
  assign push_clash = upd_push_any && pred_index(upd_push_update[TAGS].key) == pred_index(s2_key);
  assign push_same = upd_push_any && upd_push_update[TAGS].key == s2_key;
  assign reserve_clash = upd_reserve && s3_named_s2;
  assign s2_clash = push_clash || reserve_clash || upd_clash[0];
  assign s2_forward = push_same ||
      (!push_clash && !reserve_clash && upd_last_valid && upd_last.key == s2_key);
  assign s2_forward_fp = push_same ? upd_push_update[TAGS].used : upd_last.used;
  assign s3_forward = upd_last_valid && upd_last.key == s3_key;

  plc_tag_lookup u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .default_fp_i   (cfg_q.default_fp),
      .s2_fire_i      (s2_fire),
      .s2_miss_i      (s2_access && !s2_resident && !s2_attach),
      .s2_key_i       (s2_key),
      .s2_clash_i     (s2_clash),
      .s2_forward_i   (s2_forward),
      .s2_forward_fp_i(s2_forward_fp),
      .s3_miss_i      (s3_valid_q && s3_miss_q),
      .s3_key_i       (s3_key),
      .s3_line_i      (s3_req_q.line),
      .s3_clash_i     (upd_clash[1]),
      .s3_forward_i   (s3_forward),
      .s3_forward_fp_i(upd_last.used),
      .ready_o        (s3_fp_ready),
      .hit_o          (s3_pred_hit),
      .footprint_o    (s3_footprint),
      .lookup_valid_o (pred_lookup_valid_o),
      .lookup_key_o   (pred_lookup_key_o),
      .lookup_ready_i (pred_lookup_ready_i),
      .result_valid_i (pred_result_valid_i),
      .result_i       (pred_result_i)
  );

  // Start a super-block miss in S3
  // The miss waits for an older hit in S4 or the near output buffer, which can access a line
  // that the placement evicts. It takes its MSHR at once unless an older entry has none yet.
  logic dec_bm_busy;
  logic unlinked;
  mshr_alloc_t miss_op;

  always_comb begin
    place_free  = 1'b0;
    alloc_entry = '0;
    for (int p = PLACES - 1; p >= 0; p--) begin
      if (!place_busy[p]) begin
        place_free  = 1'b1;
        alloc_entry = ENTRY_W'(p);
      end
    end
  end

  assign s3_start = s3_valid_q && s3_miss_q && s3_fp_ready && place_free && upd_space &&
      s4_drained;
  assign s3_alloc = s3_start && !unlinked && mshr_ready_i;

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

  // Link a started placement to its MSHR later
  // A block miss takes its MSHR only at its hand-off, so a placement that starts behind it
  // keeps its allocation until every older entry has an MSHR. The allocations then stay in
  // decision order while S3 moves on.
  logic [PLACES-1:0] linked_q;
  mshr_alloc_t [PLACES-1:0] link_op_q;
  logic [PLACES-1:0] link;
  logic link_any;
  logic [PLACE_W-1:0] link_slot;

  always_comb begin
    logic blocked;
    link = '0;
    blocked = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (32'(i) < 32'(turn_count_q) && !blocked) begin
        if (turn_q[i] == ENTRY_W'(DECIDE)) begin
          blocked = dec_bm_busy;
        end else if (!linked_q[PLACE_W'(turn_q[i])]) begin
          link[PLACE_W'(turn_q[i])] = mshr_ready_i;
          blocked = 1'b1;
        end
      end
    end
  end

  always_comb begin
    unlinked  = dec_bm_busy;
    link_any  = |link;
    link_slot = '0;
    for (int p = 0; p < PLACES; p++) begin
      if (place_busy[p] && !linked_q[p]) unlinked = 1'b1;
      if (link[p]) link_slot = PLACE_W'(p);
      place_linked[p] = (s3_start && alloc_entry == ENTRY_W'(p)) ? s3_alloc :
          linked_q[p] || link[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
    end else begin
      for (int p = 0; p < PLACES; p++) begin
        if (s3_start && alloc_entry == ENTRY_W'(p)) linked_q[p] <= s3_alloc;
        else if (link[p]) linked_q[p] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_start) link_op_q[PLACE_W'(alloc_entry)] <= miss_op;
  end

  // Route the victim selector answers to the placements in request order
  logic [PLACES-1:0][ENTRY_W-1:0] vsel_wait_q;
  logic [$clog2(PLACES+1)-1:0] vsel_count_q;
  logic [PLACES-1:0] place_vsel_valid;
  logic [PLACES-1:0] place_vsel_start;
  vsel_req_t [PLACES-1:0] place_vsel_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vsel_count_q <= '0;
    end else begin
      vsel_count_q <= vsel_count_q + ($clog2(PLACES + 1))'(s3_start) -
          ($clog2(PLACES + 1))'(vsel_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (vsel_valid_i) begin
      for (int i = 0; i < PLACES - 1; i++) vsel_wait_q[i] <= vsel_wait_q[i+1];
    end
    if (s3_start) vsel_wait_q[vsel_count_q-($clog2(PLACES+1))'(vsel_valid_i)] <= alloc_entry;
  end

  assign vsel_valid_o = |place_vsel_start;
  assign vsel_req_o   = place_vsel_req[PLACE_W'(alloc_entry)];

  // Place super-block misses off the pipeline
  logic [PLACES-1:0] place_group_needed;
  victim_group_t [PLACES-1:0] place_group;
  hold_req_t [PLACES-1:0] place_hold;
  trace_t [PLACES-1:0] place_trace;
  pipe_events_t [PLACES-1:0] place_events;
  logic [PLACES-1:0] place_fill;
  logic [PLACES-1:0][UPD_REC_W-1:0] place_record;
  logic [PLACES-1:0][TAGS:0] place_batch_valid;
  pred_update_t [PLACES-1:0][TAGS:0] place_batch;
  logic [PLACES-1:0][MSHR_W-1:0] place_mshr;
  logic [PLACES-1:0][31:0] place_order;

  for (genvar p = 0; p < PLACES; p++) begin : g_place
    assign place_vsel_valid[p] = vsel_valid_i && vsel_wait_q[0] == ENTRY_W'(p);
    assign place_finish[p] = handoff && head == ENTRY_W'(p);

    plc_tag_place #(
        .REC_W(UPD_REC_W)
    ) u_place (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (s3_start && alloc_entry == ENTRY_W'(p)),
        .req_i         (s3_req_q),
        .set_i         (s3_set_q),
        .footprint_i   (s3_footprint),
        .pred_hit_i    (s3_pred_hit),
        .policy_i      (cfg_q.policy),
        .thresh_i      (cfg_q.thresh),
        .link_i        ((s3_alloc && alloc_entry == ENTRY_W'(p)) || link[p]),
        .mshr_i        (mshr_alloc_idx_i),
        .record_i      (upd_reserve_idx),
        .order_i       (order_q),
        .busy_o        (place_busy[p]),
        .set_idx_o     (place_set_idx[p]),
        .vsel_valid_o  (place_vsel_start[p]),
        .vsel_req_o    (place_vsel_req[p]),
        .vsel_valid_i  (place_vsel_valid[p]),
        .vsel_result_i (vsel_result_i),
        .ready_o       (place_ready[p]),
        .finish_i      (place_finish[p]),
        .set_o         (place_layout[p]),
        .owner_o       (place_owner[p]),
        .mshr_o        (place_mshr[p]),
        .place_o       (place_start[p]),
        .start_known_o (start_known[p]),
        .start_slot_o  (start_slot[p]),
        .group_needed_o(place_group_needed[p]),
        .group_o       (place_group[p]),
        .hold_o        (place_hold[p]),
        .trace_o       (place_trace[p]),
        .events_o      (place_events[p]),
        .fill_o        (place_fill[p]),
        .record_o      (place_record[p]),
        .batch_valid_o (place_batch_valid[p]),
        .batch_o       (place_batch[p])
    );

    assign place_order[p] = place_trace[p].order;
  end

  // Decide block misses, maintenance and repair steps in one step
  logic dec_start;
  logic dec_busy;
  logic dec_done;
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

  // A one-step decision leaves S3 once the decision entry is free. It waits until no older
  // request is left in S4 or the near output buffer, so that an older hit's near access to
  // the set goes out ahead of the decision's own near operations.
  // A maintenance step leaves only when no other entry is busy and a victim group is free.
  // Its trace is the only record of its place in the acceptance order, and with nothing
  // ahead of it and its group free it hands off within two cycles.
  logic dec_free;
  logic dec_maint_wait;

  assign dec_bm_busy = dec_busy && (dec_req.kind == REQ_READ || dec_req.kind == REQ_WRITE);
  assign dec_free = !dec_busy || dec_finish;
  assign dec_maint_wait = s3_req_q.kind == REQ_MAINT && (place_busy != '0 || dec_busy ||
      !group_ready_i);
  assign dec_start = s3_valid_q && s3_struct_q && !s3_miss_q && dec_free && upd_space &&
      !dec_maint_wait && s4_drained;
  assign dec_finish = handoff && head == ENTRY_W'(DECIDE);

  always_ff @(posedge clk_i) begin
    if (dec_start) dec_record_q <= upd_reserve_idx;
  end

  // Entries and their sets
  always_comb begin
    for (int p = 0; p < PLACES; p++) begin
      entry_busy[p] = place_busy[p];
      entry_set_idx[p] = place_set_idx[p];
    end
    entry_busy[DECIDE] = dec_busy;
    entry_set_idx[DECIDE] = dec_req.set;
    for (int e = 0; e < ENTRIES; e++)
    entry_open[e] = entry_busy[e] && !(handoff && head == ENTRY_W'(e));
  end

  // Queue the entries in the order they leave S3
  assign turn_push  = s3_start || dec_start;
  assign turn_entry = s3_start ? alloc_entry : ENTRY_W'(DECIDE);
  assign head       = turn_q[0];
  assign head_valid = turn_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_count_q <= '0;
    end else begin
      turn_count_q <= turn_count_q + (ENTRY_W + 1)'(turn_push) - (ENTRY_W + 1)'(handoff);
    end
  end

  // Keep a one-hot copy of the queue for the wide layout and group selects, so that the
  // binary head feeds only the hand-off decision and the held request.
  assign head_hot = turn_hot_q[0];

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      for (int i = 0; i < ENTRIES - 1; i++) begin
        turn_q[i] <= turn_q[i+1];
        turn_hot_q[i] <= turn_hot_q[i+1];
      end
    end
    if (turn_push) begin
      turn_q[turn_count_q-(ENTRY_W+1)'(handoff)] <= turn_entry;
      turn_hot_q[turn_count_q-(ENTRY_W+1)'(handoff)] <= ENTRIES'(1) << turn_entry;
    end
  end

  // Hand off the head entry once every receiver it needs is ready. No receiver's ready
  // depends on its valid, so a hand-off is never raised and then withdrawn.
  logic head_place;
  logic head_ready;
  logic head_group_needed;
  logic head_hold_needed;
  logic head_mshr_needed;
  logic s4_holding;

  assign head_place = head != ENTRY_W'(DECIDE);
  assign head_slot  = PLACE_W'(head);

  always_comb begin
    if (head_place) begin
      head_ready = place_ready[head_slot] && linked_q[head_slot];
      head_group_needed = place_group_needed[head_slot];
      head_hold_needed = 1'b1;
      head_mshr_needed = 1'b0;
      off_set_idx = place_set_idx[head_slot];
    end else begin
      head_ready = dec_done;
      head_group_needed = dec_group_needed;
      head_hold_needed = dec_hold_needed;
      head_mshr_needed = dec_mshr_needed;
      off_set_idx = dec_req.set;
    end
  end

  // Select the head's layout and victim group by the one-hot head
  always_comb begin
    logic [TAG_SET_W-1:0] set_bits;
    logic [$bits(victim_group_t)-1:0] group_bits;
    set_bits = {TAG_SET_W{head_hot[DECIDE]}} & TAG_SET_W'(dec_set);
    group_bits = {$bits(victim_group_t){head_hot[DECIDE]}} & $bits(victim_group_t)'(dec_group);
    for (int p = 0; p < PLACES; p++) begin
      set_bits |= {TAG_SET_W{head_hot[p]}} & TAG_SET_W'(place_set[p]);
      group_bits |= {$bits(victim_group_t){head_hot[p]}} & $bits(victim_group_t)'(place_group[p]);
    end
    off_set = tag_set_t'(set_bits);
    group_o = victim_group_t'(group_bits);
  end

  // Let a hit that has already waited one cycle for a hand-off to its bank go first, so
  // that back-to-back hand-offs to one bank delay a hit by one cycle at most
  logic hit_waited_q;
  logic bank_yield;

  assign bank_yield = hit_waited_q && s3_valid_q && s3_hit_q &&
      off_set_idx[BANK_W-1:0] == s3_req_q.set[BANK_W-1:0];
  assign handoff = head_valid && head_ready &&
      (!head_mshr_needed || mshr_ready_i) &&
      (!head_group_needed || group_ready_i) &&
      (!head_hold_needed || (hold_ready_i && !s4_holding)) && !bank_yield;

  logic dec_alloc;

  assign dec_alloc = dec_finish && dec_mshr_needed;
  assign mshr_valid_o = s3_alloc || link_any || dec_alloc;
  assign mshr_alloc_o = dec_alloc ? dec_mshr : link_any ? link_op_q[link_slot] : miss_op;
  assign mshr_defer_o = !dec_alloc;
  assign group_valid_o = handoff && head_group_needed;
  assign place_valid_o = handoff && head_place;
  assign place_mshr_o = place_mshr[head_slot];
  assign place_start_o = place_start[head_slot];

  // S3 completion
  // A hit waits while the head entry writes its bank. Hits and attached requests stay out
  // of S4 while the head entry waits only for the hold output, so S4 drains and the entry
  // takes the next free hold queue entry.
  logic hold_blocked;
  logic bank_blocked;
  logic hit_blocked;

  assign hold_blocked = head_valid && head_ready && head_hold_needed &&
      (!head_mshr_needed || mshr_ready_i) && (!head_group_needed || group_ready_i) &&
      (s4_holding || !hold_ready_i);
  assign bank_blocked = handoff && off_set_idx[BANK_W-1:0] == s3_req_q.set[BANK_W-1:0];
  assign hit_blocked = hold_blocked || bank_blocked;
  assign s3_writes = s3_hit_q || s3_struct_q;
  assign s3_bank_write = s3_hit_q;

  always_comb begin
    if (s3_hit_q) s3_fin = s3_valid_q && s4_free && (upd_space || !s3_early) && !hit_blocked;
    else if (s3_attach_q) begin
      s3_fin = s3_valid_q && s4_free && (upd_space || !s3_attach_early) && !hold_blocked;
    end else if (s3_miss_q) s3_fin = s3_start;
    else if (s3_struct_q) s3_fin = dec_start;
    else s3_fin = s3_valid_q;
  end

  assign s3_free = !s3_valid_q || s3_fin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hit_waited_q <= 1'b0;
    else hit_waited_q <= s3_valid_q && s3_hit_q && bank_blocked && !s3_fin;
  end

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
      s3_entry_q    <= s2_attach_entry;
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
  logic s4_near;
  logic s4_out;
  near_req_t [OUT_ENTRIES-1:0] out_req_q;
  logic [OUT_COUNT_W-1:0] out_count_q;
  logic out_empty;
  logic out_room;
  logic out_push;
  logic out_pop;

  assign s4_hold = s4_hold_q && mshr_busy_i[s4_req_q.mshr];
  assign s4_holding = s4_valid_q && s4_hold;
  assign s4_error = !s4_req_q.full && (s4_req_q.failed || s4_failed_i);
  assign s4_near = s4_valid_q && !s4_hold && !s4_error;
  assign s4_query_o = '{sb: s4_req_q.sb, line: s4_req_q.line};
  assign s4_held_o = s4_valid_q && s4_hold_q;
  assign s4_held_mshr_o = s4_req_q.mshr;

  // Near output buffer
  // A hit goes to the near port from S4 while the buffer is empty and enters the buffer when
  // the port refuses it, so S4 moves on without near_ready_i. A failed request has no ready
  // and leaves only with the buffer empty, behind every older hit.
  assign out_empty = out_count_q == '0;
  assign out_room  = out_count_q < OUT_COUNT_W'(OUT_ENTRIES);
  assign out_pop   = !out_empty && near_ready_i;
  assign out_push  = s4_near && s4_out && !(out_empty && near_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_count_q <= '0;
    else out_count_q <= out_count_q + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) begin
      for (int i = 0; i < OUT_ENTRIES - 1; i++) out_req_q[i] <= out_req_q[i+1];
    end
    if (out_push) out_req_q[out_count_q-OUT_COUNT_W'(out_pop)] <= s4_req_q.req;
  end

  always_comb begin
    near_valid_o = out_empty ? s4_near : 1'b1;
    near_req_o   = out_empty ? s4_req_q.req : out_req_q[0];
    fail_valid_o = s4_valid_q && !s4_hold && s4_error && out_empty;
    fail_o.write = s4_req_q.req.write;
    fail_o.index = s4_req_q.req.index;
    hold_valid_o = s4_holding;
    hold_req_o   = s4_req_q;
    if (!s4_holding && head_valid) begin
      hold_valid_o = handoff && head_hold_needed;
      if (head_place) begin
        hold_req_o = place_hold[head_slot];
        hold_req_o.mshr = place_mshr[head_slot];
      end else begin
        hold_req_o = dec_hold;
        hold_req_o.mshr = mshr_alloc_idx_i;
      end
      hold_req_o.demand = 1'b1;
    end
  end

  // Pass a request that is not held while the buffer has room, and a failed one only when
  // the buffer is empty
  assign s4_out = out_empty || (out_room && !s4_error);
  assign s4_fire = s4_valid_q && (s4_hold ? hold_ready_i : s4_out);
  assign s4_free = !s4_valid_q || s4_fire;

  // Let S3 start an entry once no older request can still reach the near port. A held
  // request that leaves for the hold queue goes to the near port only after its MSHR.
  assign s4_drained = out_empty && (!s4_valid_q || (s4_hold && hold_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (s4_free) begin
      s4_valid_q <= s3_fin && (s3_hit_q || s3_attach_q);
    end
  end

  // Drop the hold for good once its MSHR has retired. A stalled request must not see the
  // index again when a younger decision reallocates it, because that operation never
  // moves the request's line.
  always_ff @(posedge clk_i) begin
    if (s4_valid_q && !mshr_busy_i[s4_req_q.mshr]) s4_hold_q <= 1'b0;
    if (s4_free && s3_fin && (s3_hit_q || s3_attach_q)) begin
      s4_hold_q       <= cam_result_i.hit;
      s4_req_q.req    <= s3_near;
      s4_req_q.mshr   <= cam_result_i.mshr;
      s4_req_q.sb     <= {s3_req_q.tag, s3_req_q.set};
      s4_req_q.line   <= s3_req_q.line;
      s4_req_q.full   <= s3_req_q.kind == REQ_WRITE && s3_req_q.full;
      s4_req_q.failed <= cam_result_i.failed;
      s4_req_q.rel    <= s3_attach_q && !start_known[s3_place];
      s4_req_q.demand <= 1'b0;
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
  logic place_fill_any;
  logic [UPD_REC_W-1:0] place_fill_record;
  logic [TAGS:0] place_fill_valid;
  pred_update_t [TAGS:0] place_fill_batch;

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

  // Pick the one placement that fills its record in this cycle
  always_comb begin
    place_fill_any    = |place_fill;
    place_fill_record = '0;
    place_fill_valid  = '0;
    place_fill_batch  = '0;
    for (int p = 0; p < PLACES; p++) begin
      if (place_fill[p]) begin
        place_fill_record = place_record[p];
        place_fill_valid  = place_batch_valid[p];
        place_fill_batch  = place_batch[p];
      end
    end
  end

  assign upd_push_any = upd_push && upd_push_valid != '0;
  assign upd_reserve  = s3_start || dec_start;

  plc_tag_updates #(
      .RECORDS(UPD_RECORDS),
      .QUERIES(2)
  ) u_updates (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_i             (upd_push),
      .push_valid_i       (upd_push_valid),
      .push_update_i      (upd_push_update),
      .reserve_i          (upd_reserve),
      .reserve_valid_i    (upd_reserve_valid),
      .reserve_key_i      (upd_reserve_key),
      .reserve_idx_o      (upd_reserve_idx),
      .place_fill_i       (place_fill_any),
      .place_fill_idx_i   (place_fill_record),
      .place_fill_valid_i (place_fill_valid),
      .place_fill_update_i(place_fill_batch),
      .dec_fill_i         (dec_finish),
      .dec_fill_idx_i     (dec_record_q),
      .dec_fill_valid_i   (dec_batch_valid),
      .dec_fill_update_i  (dec_batch),
      .query_index_i      ({pred_index(s3_key), pred_index(s2_key)}),
      .clash_o            (upd_clash),
      .last_valid_o       (upd_last_valid),
      .last_update_o      (upd_last),
      .space_o            (upd_space),
      .update_valid_o     (pred_update_valid_o),
      .update_o           (pred_update_o),
      .update_ready_i     (pred_update_ready_i)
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
      trace_valid_q <= handoff;
      dbg_valid_q   <= s3_fin && s3_req_q.kind == REQ_DEBUG;
      maint_last_q  <= dec_finish && dec_req.kind == REQ_MAINT && dec_req.maint_last;
    end
  end

  always_comb begin
    events_d = '0;
    if (handoff) events_d = head_place ? place_events[head_slot] : dec_events;
    if (s3_fin && (s3_hit_q || s3_attach_q)) events_d.hit = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (handoff) trace_q <= head_place ? place_trace[head_slot] : dec_trace;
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

  // Check the entries against each other
  function automatic logic sets_apart(input logic [ENTRIES-1:0] busy,
                                      input logic [ENTRIES-1:0][SET_W-1:0] set);
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (busy[i] && busy[j] && set[i] == set[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic set_taken(input logic [ENTRIES-1:0] busy,
                                     input logic [ENTRIES-1:0][SET_W-1:0] set,
                                     input logic [SET_W-1:0] index);
    for (int i = 0; i < ENTRIES; i++) begin
      if (busy[i] && set[i] == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Order of the last hand-off
  logic handed_q;
  logic [31:0] handed_order_q;
  logic [31:0] head_order;
  logic [ENTRIES-1:0] queued;

  assign head_order = head_place ? place_order[head_slot] : dec_trace.order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) handed_q <= 1'b0;
    else if (handoff) handed_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (handoff) handed_order_q <= head_order;
  end

  always_comb begin
    queued = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (32'(i) < 32'(turn_count_q)) queued[turn_q[i]] = 1'b1;
    end
  end

  `PLC_ASSERT(a_near_stable, near_valid_o && !near_ready_i |=> $stable(near_req_o))
  `PLC_ASSERT(a_near_kept, near_valid_o && !near_ready_i |=> near_valid_o)
  `PLC_ASSERT(a_out_no_overflow, out_count_q <= OUT_COUNT_W'(OUT_ENTRIES))
  `PLC_ASSERT(a_out_push_room, out_push |-> out_room)
  `PLC_ASSERT(a_out_tail, out_push |=> out_req_q[out_count_q-1'b1] == $past(s4_req_q.req))
  `PLC_ASSERT(a_out_shift, out_pop && !out_room |=> near_req_o == $past(out_req_q[1]))
  `PLC_ASSERT(a_out_head, !out_empty |-> near_valid_o && near_req_o == out_req_q[0])
  `PLC_ASSERT(a_s4_near_taken, s4_near && s4_fire |-> out_push || (out_empty && near_ready_i))
  `PLC_ASSERT(a_fail_behind_hits, fail_valid_o |-> out_empty)
  `PLC_ASSERT(a_s4_hold_stable, s4_holding && !hold_ready_i |=> s4_valid_q && $stable(hold_req_o))
  `PLC_ASSERT(a_s4_hold_withdrawn,
              s4_holding && !hold_ready_i ##1 !s4_hold |-> !mshr_busy_i[s4_req_q.mshr])
  `PLC_ASSERT(a_s4_unheld_stays, s4_valid_q && !s4_hold && !s4_fire |=> !s4_hold)
  `PLC_ASSERT(a_s4_rel_held, s4_valid_q && s4_req_q.rel |-> s4_hold)
  `PLC_ASSERT(a_attach_held, s3_valid_q && s3_attach_q && place_busy[s3_place] |-> cam_result_i.hit)
  `PLC_ASSERT(a_attach_not_resident, s2_attach |-> !s2_resident)
  `PLC_ASSERT(a_attach_one_entry, $onehot0(s2_attach_at))
  `PLC_ASSERT(a_attach_limit, attached <= (HOLD_IDX_W + 2)'(ATTACH_MAX))
  `PLC_ASSERT(a_one_class, s3_valid_q |-> !(s3_hit_q && s3_struct_q))
  `PLC_ASSERT(a_ranks_unique, s3_fin && s3_bank_write |-> ranks_ok(s3_hit_out))
  `PLC_ASSERT(a_dec_ranks_unique, dec_finish |-> ranks_ok(dec_set))
  `PLC_ASSERT(a_place_ranks_unique, place_valid_o |-> ranks_ok(off_set))
  `PLC_ASSERT(a_single_tag_match, s2_valid_q && s2_access |-> $onehot0(s2_match))
  `PLC_ASSERT(a_no_accept_in_init, init_busy_q |-> !pipe_ready_o)
  `PLC_ASSERT(a_hand_together, mshr_valid_o && mshr_ready_i |-> dec_finish || s3_alloc || link_any)
  `PLC_ASSERT(a_one_alloc, $onehot0({s3_alloc, link_any, dec_alloc}))
  `PLC_ASSERT(a_link_one, $onehot0(link))
  `PLC_ASSERT(a_link_busy, link != '0 |-> (link & place_busy) == link)
  `PLC_ASSERT(a_head_hot, head_valid |-> head_hot == ENTRIES'(1) << head)
  `PLC_ASSERT(a_handoff_linked, place_valid_o |-> linked_q[head_slot])
  `PLC_ASSERT(a_group_together, group_valid_o && group_ready_i |-> handoff)
  `PLC_ASSERT(a_entry_sets_apart, sets_apart(entry_busy, entry_set_idx))
  `PLC_ASSERT(a_entry_set_held, s3_valid_q && s3_writes |-> !set_taken(entry_busy, entry_set_idx,
                                                                       s3_req_q.set))
  `PLC_ASSERT(a_queued_busy, queued == entry_busy)
  `PLC_ASSERT(a_handoff_in_order, handoff && handed_q |-> head_order >= handed_order_q)
  `PLC_ASSERT(a_dec_not_with_alloc, !(dec_bm_busy && s3_alloc))
  `PLC_ASSERT(a_one_start, !(s3_start && dec_start))
  `PLC_ASSERT(a_maint_alone, dec_start && s3_req_q.kind == REQ_MAINT |-> turn_count_q == '0)
  `PLC_ASSERT(a_hit_waits_once, hit_waited_q |-> !bank_blocked)
  `PLC_ASSERT(a_vsel_for_place, vsel_valid_i |-> vsel_count_q != '0)

endmodule
