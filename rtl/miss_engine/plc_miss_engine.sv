// Miss engine

`include "plc_assert.svh"

module plc_miss_engine
  import plc_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           mshr_valid_i,
    input  mshr_alloc_t                    mshr_alloc_i,
    input  logic                           mshr_defer_i,
    output logic                           mshr_ready_o,
    output logic          [    MSHR_W-1:0] mshr_alloc_idx_o,
    input  logic                           place_valid_i,
    input  logic          [    MSHR_W-1:0] place_mshr_i,
    input  logic          [    SLOT_W-1:0] place_start_i,
    input  logic                           cam_query_valid_i,
    input  cam_query_t                     cam_query_i,
    output cam_result_t                    cam_result_o,
    input  logic                           hold_insert_i,
    input  logic          [    MSHR_W-1:0] hold_insert_mshr_i,
    input  logic                           s4_take_i,
    input  logic          [    MSHR_W-1:0] s4_take_mshr_i,
    input  logic                           hold_look_valid_i,
    input  logic          [    MSHR_W-1:0] hold_look_mshr_i,
    input  cam_query_t                     hold_look_i,
    output logic                           hold_look_nb_o,
    output logic                           hold_in_place_o,
    output logic                           moved_valid_o,
    output logic          [    MSHR_W-1:0] moved_mshr_o,
    output logic                           moved_nb_o,
    output logic          [    LINE_W-1:0] moved_line_o,
    input  logic                           hold_release_i,
    input  logic          [    MSHR_W-1:0] hold_release_mshr_i,
    input  cam_query_t                     hold_check_i,
    input  logic                           hold_check_demand_i,
    output logic                           hold_check_failed_o,
    input  logic                           hold_full_release_i,
    input  cam_query_t                     s4_query_i,
    output logic                           s4_failed_o,
    input  logic                           full_valid_i,
    input  cam_query_t                     full_i,
    output logic                           repair_valid_o,
    output repair_req_t                    repair_o,
    input  logic                           repair_ready_i,
    input  logic                           repair_done_i,
    input  logic          [    MSHR_W-1:0] repair_done_idx_i,
    input  logic          [    MSHR_W-1:0] repair_idx_i,
    output line_vec_t                      repair_drop_o,
    input  logic                           group_take_i,
    input  logic          [   GROUP_W-1:0] group_idx_i,
    // Only the set, the mask and the victim tags of a group are looked up
    /* verilator lint_off UNUSEDSIGNAL */
    input  victim_group_t                  group_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output line_vec_t     [      TAGS-1:0] group_drop_o,
    output logic                           late_drop_valid_o,
    output logic          [   GROUP_W-1:0] late_drop_group_o,
    output logic          [ SB_ADDR_W-1:0] late_drop_sb_o,
    output logic          [    LINE_W-1:0] late_drop_line_o,
    output logic          [     MSHRS-1:0] op_ready_o,
    output logic                           chain_mshr_alloc_o,
    output logic          [    MSHR_W-1:0] chain_mshr_idx_o,
    output logic          [     SET_W-1:0] chain_set_o,
    input  logic          [     MSHRS-1:0] chain_mshr_go_i,
    output logic          [     MSHRS-1:0] chain_mshr_done_o,
    input  logic          [    GROUPS-1:0] grp_live_i,
    input  logic          [    GROUPS-1:0] grp_read_i,
    output logic                           fwd_query_valid_o,
    output logic          [ SB_ADDR_W-1:0] fwd_query_sb_o,
    output logic          [    LINE_W-1:0] fwd_query_line_o,
    output logic          [    GROUPS-1:0] fwd_query_mask_o,
    input  logic                           fwd_wait_i,
    input  logic                           fwd_hit_i,
    input  logic          [ WBB_IDX_W-1:0] fwd_wbb_i,
    input  logic          [   GROUP_W-1:0] fwd_group_i,
    input  logic          [   FRB_IDX_W:0] frb_free_i,
    output logic                           far_rd_valid_o,
    output far_rd_req_t                    far_rd_o,
    output logic                           far_rd_fwd_o,
    output logic          [ WBB_IDX_W-1:0] far_rd_wbb_o,
    input  logic                           far_rd_ready_i,
    input  logic                           far_fill_valid_i,
    input  far_fill_t                      far_fill_i,
    output logic                           near_valid_o,
    output near_req_t                      near_req_o,
    input  logic                           near_ready_i,
    input  logic                           move_wr_en_i,
    input  logic          [MOVE_IDX_W-1:0] move_wr_idx_i,
    input  logic          [    DATA_W-1:0] move_wr_data_i,
    input  logic                           move_rd_en_i,
    input  logic          [MOVE_IDX_W-1:0] move_rd_idx_i,
    output logic          [    DATA_W-1:0] move_rd_data_o,
    input  logic          [   SLICE_W-1:0] slice_id_i,
    output logic          [     MSHRS-1:0] busy_o,
    output logic                           far_forward_o
);

  logic [MSHRS-1:0] busy_q;
  logic [MSHRS-1:0] op_ready_q;
  logic [MSHRS-1:0][MSHRS-1:0] older_q;
  mshr_alloc_t [MSHRS-1:0] op_q;
  logic [MSHRS-1:0] retire;

  // Allocate the lowest free MSHR
  logic alloc;
  logic [MSHR_W-1:0] alloc_idx;

  always_comb begin
    alloc_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (!busy_q[m]) alloc_idx = MSHR_W'(m);
    end
  end

  assign mshr_ready_o = !(&busy_q);
  assign mshr_alloc_idx_o = alloc_idx;
  assign alloc = mshr_valid_i && mshr_ready_o;

  always_ff @(posedge clk_i) begin
    if (alloc) op_q[alloc_idx] <= mshr_alloc_i;
    if (place_valid_i) op_q[place_mshr_i].start <= place_start_i;
  end

  // Track placement. A deferred allocation knows its lines but not its slots, so its far
  // reads start at once and its near operations wait for the placement.
  logic [MSHRS-1:0] placed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= '0;
    end else begin
      if (alloc) placed_q[alloc_idx] <= !mshr_defer_i;
      if (place_valid_i) placed_q[place_mshr_i] <= 1'b1;
    end
  end

  // Track age, with bit j of row m set when MSHR j is older than MSHR m
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (alloc) begin
      for (int m = 0; m < MSHRS; m++) begin
        older_q[m][alloc_idx] <= 1'b0;
      end
      older_q[alloc_idx] <= busy_q;
    end
  end

  // Look up pending lines
  logic [MSHRS-1:0] cam_hit;
  cam_result_t cam_pending;

  plc_hazard_cam u_cam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc),
      .alloc_idx_i  (alloc_idx),
      .alloc_op_i   (mshr_alloc_i),
      .live_i       (busy_q),
      .older_i      (older_q),
      .query_valid_i(cam_query_valid_i),
      .query_i      (cam_query_i),
      .result_o     (cam_pending),
      .hit_o        (cam_hit)
  );

  // Track failed far reads and their repair records
  logic s3_failed;
  logic [MSHRS-1:0] fail_block;
  logic [TAGS-1:0][TAG_W-1:0] group_tag;

  always_comb begin
    for (int t = 0; t < TAGS; t++) group_tag[t] = group_i.victim[t].tag;
  end

  plc_mshr_fail u_fail (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc),
      .alloc_idx_i      (alloc_idx),
      .alloc_op_i       (mshr_alloc_i),
      .live_i           (busy_q),
      .older_i          (older_q),
      .op_i             (op_q),
      .fill_err_i       (far_fill_valid_i && far_fill_i.error),
      .fill_mshr_i      (far_fill_i.mshr),
      .fill_line_i      (far_fill_i.line),
      .s3_query_i       (cam_query_i),
      .s3_failed_o      (s3_failed),
      .s4_query_i       (s4_query_i),
      .s4_failed_o      (s4_failed_o),
      .full_valid_i     (full_valid_i),
      .full_i           (full_i),
      .rel_mshr_i       (hold_release_mshr_i),
      .rel_i            (hold_check_i),
      .rel_demand_i     (hold_check_demand_i),
      .rel_failed_o     (hold_check_failed_o),
      .rel_full_i       (hold_full_release_i),
      .retire_i         (retire),
      .block_o          (fail_block),
      .repair_valid_o   (repair_valid_o),
      .repair_o         (repair_o),
      .repair_ready_i   (repair_ready_i),
      .repair_done_i    (repair_done_i),
      .repair_done_idx_i(repair_done_idx_i),
      .repair_idx_i     (repair_idx_i),
      .repair_drop_o    (repair_drop_o),
      .group_take_i     (group_take_i),
      .group_idx_i      (group_idx_i),
      .group_set_i      (group_i.set),
      .group_mask_i     (group_i.mask),
      .group_tag_i      (group_tag),
      .group_drop_o     (group_drop_o),
      .late_drop_valid_o(late_drop_valid_o),
      .late_drop_group_o(late_drop_group_o),
      .late_drop_sb_o   (late_drop_sb_o),
      .late_drop_line_o (late_drop_line_o)
  );

  always_comb begin
    cam_result_o = cam_pending;
    cam_result_o.failed = s3_failed;
  end

  // Count lines of a new operation
  logic setup_valid;
  logic [MSHR_W-1:0] setup_idx;
  logic [COUNT_W-1:0] fetch_count;
  logic [COUNT_W-1:0] reloc_count;
  logic [COUNT_W-1:0] shift_count;
  logic [SLOT_W-1:0] shift_top;

  plc_mshr_setup u_setup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc),
      .alloc_idx_i  (alloc_idx),
      .alloc_op_i   (mshr_alloc_i),
      .done_o       (setup_valid),
      .done_idx_o   (setup_idx),
      .fetch_count_o(fetch_count),
      .reloc_count_o(reloc_count),
      .shift_count_o(shift_count),
      .shift_top_o  (shift_top)
  );

  // Issue far reads
  plc_mshr_far u_far (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc),
      .alloc_idx_i   (alloc_idx),
      .alloc_op_i    (mshr_alloc_i),
      .live_i        (busy_q),
      .older_i       (older_q),
      .op_i          (op_q),
      .count_valid_i (setup_valid),
      .count_idx_i   (setup_idx),
      .fetch_count_i (fetch_count),
      .grp_live_i    (grp_live_i),
      .grp_read_i    (grp_read_i),
      .fwd_valid_o   (fwd_query_valid_o),
      .fwd_sb_o      (fwd_query_sb_o),
      .fwd_line_o    (fwd_query_line_o),
      .fwd_mask_o    (fwd_query_mask_o),
      .fwd_wait_i    (fwd_wait_i),
      .fwd_hit_i     (fwd_hit_i),
      .fwd_wbb_i     (fwd_wbb_i),
      .fwd_group_i   (fwd_group_i),
      .frb_free_i    (frb_free_i),
      .far_rd_valid_o(far_rd_valid_o),
      .far_rd_o      (far_rd_o),
      .far_rd_fwd_o  (far_rd_fwd_o),
      .far_rd_wbb_o  (far_rd_wbb_o),
      .far_rd_ready_i(far_rd_ready_i),
      .slice_id_i    (slice_id_i),
      .far_forward_o (far_forward_o)
  );

  // Park returned fills
  // A fill can return before its placement, so it is parked with its offset from the start
  // slot, and the start is added when the fill is taken.
  logic [MSHRS-1:0] fill_ok;
  logic cand_valid;
  logic [MSHR_W-1:0] cand_mshr;
  logic [FRB_IDX_W-1:0] cand_frb;
  logic [SLOT_W-1:0] cand_offset;
  logic [SLOT_W-1:0] cand_slot;
  logic [LINE_W-1:0] cand_line;
  logic cand_error;
  logic cand_take;
  mshr_alloc_t [MSHRS-1:0] fill_op;

  always_comb begin
    fill_op = op_q;
    for (int m = 0; m < MSHRS; m++) fill_op[m].start = '0;
  end

  assign cand_slot = cand_offset + op_q[cand_mshr].start;

  plc_mshr_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .op_i            (fill_op),
      .live_i          (busy_q),
      .far_fill_valid_i(far_fill_valid_i),
      .far_fill_i      (far_fill_i),
      .fill_ok_i       (fill_ok),
      .take_i          (cand_take),
      .cand_valid_o    (cand_valid),
      .cand_mshr_o     (cand_mshr),
      .cand_frb_o      (cand_frb),
      .cand_slot_o     (cand_offset),
      .cand_line_o     (cand_line),
      .cand_error_o    (cand_error)
  );

  // Hand near operations
  logic [MSHRS-1:0] go;
  logic [MSHRS-1:0] near_idle;
  line_vec_t [MSHRS-1:0] placed_own;
  line_vec_t [MSHRS-1:0] placed_nb;

  assign go = chain_mshr_go_i & busy_q & placed_q;

  plc_mshr_near u_near (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc),
      .alloc_idx_i  (alloc_idx),
      .op_i         (op_q),
      .go_i         (go),
      .setup_valid_i(setup_valid),
      .setup_idx_i  (setup_idx),
      .fetch_count_i(fetch_count),
      .reloc_count_i(reloc_count),
      .shift_count_i(shift_count),
      .shift_top_i  (shift_top),
      .cand_valid_i (cand_valid),
      .cand_mshr_i  (cand_mshr),
      .cand_frb_i   (cand_frb),
      .cand_slot_i  (cand_slot),
      .cand_line_i  (cand_line),
      .cand_error_i (cand_error),
      .cand_take_o  (cand_take),
      .fill_ok_o    (fill_ok),
      .idle_o       (near_idle),
      .move_wr_en_i (move_wr_en_i),
      .move_wr_idx_i(move_wr_idx_i),
      .move_rd_en_i (move_rd_en_i),
      .move_rd_idx_i(move_rd_idx_i),
      .near_valid_o (near_valid_o),
      .near_req_o   (near_req_o),
      .near_ready_i (near_ready_i),
      .placed_own_o (placed_own),
      .placed_nb_o  (placed_nb),
      .moved_valid_o(moved_valid_o),
      .moved_mshr_o (moved_mshr_o),
      .moved_nb_o   (moved_nb_o),
      .moved_line_o (moved_line_o)
  );

  // Store moved lines
  plc_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MOVE_ENTRIES)
  ) u_move_buf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (move_wr_en_i),
      .wr_addr_i(move_wr_idx_i),
      .wr_data_i(move_wr_data_i),
      .rd_en_i  (move_rd_en_i),
      .rd_addr_i(move_rd_idx_i),
      .rd_data_o(move_rd_data_o)
  );

  // Count held requests per MSHR
  logic [MSHRS-1:0][HOLD_IDX_W:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        held_q[m] <= held_q[m] +
            (HOLD_IDX_W + 1)'(hold_insert_i && hold_insert_mshr_i == MSHR_W'(m)) -
            (HOLD_IDX_W + 1)'(hold_release_i && hold_release_mshr_i == MSHR_W'(m));
      end
    end
  end

  // Look up whether the line of a new held request is already in place
  logic [SB_ADDR_W-1:0] look_nb_sb;

  assign look_nb_sb = {op_q[hold_look_mshr_i].nb_tag, op_q[hold_look_mshr_i].set};
  assign hold_look_nb_o = op_q[hold_look_mshr_i].kind == OP_RELOCATE &&
      look_nb_sb == hold_look_i.sb;
  assign hold_in_place_o = hold_look_nb_o ? placed_nb[hold_look_mshr_i][hold_look_i.line] :
      placed_own[hold_look_mshr_i][hold_look_i.line];

  // A held request names a line that its operation moves, so it is placed or waits for op_ready
  logic look_pending;

  always_comb begin
    if (hold_look_nb_o) begin
      look_pending = op_q[hold_look_mshr_i].nb_present[hold_look_i.line];
    end else begin
      look_pending = {op_q[hold_look_mshr_i].tag, op_q[hold_look_mshr_i].set} == hold_look_i.sb &&
          op_q[hold_look_mshr_i].present[hold_look_i.line] &&
          (op_q[hold_look_mshr_i].kind == OP_FILL ||
           hold_look_i.line >= op_q[hold_look_mshr_i].line);
    end
  end

  // Finish idle MSHRs
  // A held request keeps its MSHR from the cycle the hold path takes it. In that cycle
  // s4_take_i names it from registers, so that the insert decision stays off this path, and
  // in the next cycle the hold queue inserts it from its input register. A hand-off inserts
  // only for an MSHR that has not reported op_ready yet. A lookup hit that waits for a full
  // hold queue does not hold the MSHR back: the tag pipeline sends it as a hit once the MSHR
  // is gone, because waiting for it here can deadlock.
  logic [MSHRS-1:0] finish;
  logic [MSHRS-1:0] chain_done;
  logic [MSHRS-1:0] chained_q;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      finish[m] = busy_q[m] && op_ready_q[m] && held_q[m] == '0 &&
          !(s4_take_i && s4_take_mshr_i == MSHR_W'(m)) &&
          !(hold_insert_i && hold_insert_mshr_i == MSHR_W'(m));
    end
  end

  // Leave the set chain when finished, and free the MSHR once a failed one has its record.
  // A failed MSHR may wait for the repair of an older failure on its index, and nothing in
  // the chain waits for repairs.
  assign chain_done = finish & ~chained_q;
  assign retire = finish & ~fail_block;

  // A free MSHR reports op_ready so that a late insert on it drains at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      op_ready_q <= '1;
      chained_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc && alloc_idx == MSHR_W'(m)) begin
          busy_q[m] <= 1'b1;
          op_ready_q[m] <= 1'b0;
          chained_q[m] <= 1'b0;
        end else if (retire[m]) begin
          busy_q[m] <= 1'b0;
          op_ready_q[m] <= 1'b1;
        end else if (busy_q[m] && !chained_q[m]) begin
          op_ready_q[m] <= near_idle[m] && go[m];
        end
        if (chain_done[m] && !(alloc && alloc_idx == MSHR_W'(m))) chained_q[m] <= 1'b1;
      end
    end
  end

  assign op_ready_o = op_ready_q;
  assign busy_o = busy_q;

  // Report to the set chain
  // A deferred MSHR joins the chain with its placement, together with its victim group. No
  // other decision of its set is taken in between.
  assign chain_mshr_alloc_o = (alloc && !mshr_defer_i) || place_valid_i;
  assign chain_mshr_idx_o = place_valid_i ? place_mshr_i : alloc_idx;
  assign chain_set_o = place_valid_i ? op_q[place_mshr_i].set : mshr_alloc_i.set;
  assign chain_mshr_done_o = chain_done;

  // Check interfaces
  // A released demanded request names a line that its miss fetches, unless it is a full write.
  logic demand_fetched;

  assign demand_fetched = {op_q[hold_release_mshr_i].tag, op_q[hold_release_mshr_i].set} ==
      hold_check_i.sb && op_q[hold_release_mshr_i].fetch[hold_check_i.line];

  `PLC_ASSERT(a_alloc_stable, mshr_valid_i && !mshr_ready_o |=> mshr_valid_i && $stable
                              (mshr_alloc_i))
  `PLC_ASSERT(a_release_held, hold_release_i |-> held_q[hold_release_mshr_i] != '0)
  `PLC_ASSERT(a_demand_fetched,
              hold_release_i && hold_check_demand_i && !hold_full_release_i |-> demand_fetched)
  // The hold queue's output register holds one request beyond its pool
  `PLC_ASSERT(a_held_range,
              hold_insert_i |-> held_q[hold_insert_mshr_i] <= (HOLD_IDX_W + 1)'(HOLD_ENTRIES))
  `PLC_ASSERT(a_go_only_live, (chain_mshr_go_i & ~busy_q) == '0)
  `PLC_ASSERT(a_place_deferred, place_valid_i |-> busy_q[place_mshr_i] && !placed_q[place_mshr_i])
  `PLC_ASSERT(a_place_alone, place_valid_i |-> !(alloc && !mshr_defer_i))
  `PLC_ASSERT(a_go_placed, (chain_mshr_go_i & busy_q & ~placed_q) == '0)
  `PLC_ASSERT(a_hit_only_live, cam_query_valid_i |-> (cam_hit & ~busy_q) == '0)
  `PLC_ASSERT(a_insert_unfinished, hold_insert_i |-> busy_q[hold_insert_mshr_i])
  `PLC_ASSERT(a_ready_stays, ($past(op_ready_q & busy_q & ~retire) & ~op_ready_q) == '0)
  `PLC_ASSERT(a_chained_ready, (chained_q & busy_q & ~op_ready_q) == '0)
  `PLC_ASSERT(a_retire_chained, (retire & ~(chained_q | chain_done)) == '0)
  `PLC_ASSERT(a_look_pending, hold_look_valid_i |-> busy_q[hold_look_mshr_i] && look_pending)
  `PLC_ASSERT(a_move_rd_data, move_rd_en_i |-> !move_wr_en_i || move_wr_idx_i != move_rd_idx_i)

`ifndef SYNTHESIS
  // Record the lines whose far read has returned
  line_vec_t [MSHRS-1:0] returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else begin
      if (far_fill_valid_i) returned_q[far_fill_i.mshr][far_fill_i.line] <= 1'b1;
      if (alloc) returned_q[alloc_idx] <= '0;
    end
  end

  // Find reads of a released line by its MSHR or an older one that have not returned
  // The hold queue releases a request only after its MSHR's go from plc_set_chain, and an
  // older MSHR of the set leaves the chain only once its fills_left count is zero, so the
  // failure of such a read has already reached the release check.
  logic [MSHRS-1:0] rel_read_open;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      rel_read_open[m] = busy_q[m] &&
          (MSHR_W'(m) == hold_release_mshr_i || older_q[hold_release_mshr_i][m]) &&
          {op_q[m].tag, op_q[m].set} == hold_check_i.sb && op_q[m].fetch[hold_check_i.line] &&
          !returned_q[m][hold_check_i.line];
    end
  end

  `PLC_ASSERT(a_rel_after_older_reads, hold_release_i |-> rel_read_open == '0)
`endif

endmodule
