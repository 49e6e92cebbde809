// Write-back engine

`include "plc_assert.svh"

module plc_wb_engine
  import plc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,

    // Victim groups
    input  logic                        group_valid_i,
    input  victim_group_t               group_i,
    output logic                        group_ready_o,
    output logic          [GROUP_W-1:0] group_idx_o,
    output logic                        chain_grp_alloc_o,
    input  logic          [ GROUPS-1:0] chain_grp_go_i,
    output logic          [ GROUPS-1:0] chain_grp_done_o,
    output logic          [ GROUPS-1:0] grp_live_o,
    output logic          [ GROUPS-1:0] grp_read_o,

    // Failed lines dropped from write-backs
    input line_vec_t [     TAGS-1:0] group_drop_i,
    input logic                      late_drop_valid_i,
    input logic      [  GROUP_W-1:0] late_drop_group_i,
    input logic      [SB_ADDR_W-1:0] late_drop_sb_i,
    input logic      [   LINE_W-1:0] late_drop_line_i,

    // Far read look-ups
    input  logic                 fwd_query_valid_i,
    input  logic [SB_ADDR_W-1:0] fwd_query_sb_i,
    input  logic [   LINE_W-1:0] fwd_query_line_i,
    input  logic [   GROUPS-1:0] fwd_query_mask_i,
    output logic                 fwd_wait_o,
    output logic                 fwd_hit_o,
    output logic [WBB_IDX_W-1:0] fwd_wbb_o,
    output logic [  GROUP_W-1:0] fwd_group_o,
    input  logic [WBB_IDX_W-1:0] fwd_check_idx_i,
    output logic                 fwd_filled_o,

    // Read-outs into the WBB
    output logic                      near_valid_o,
    output near_req_t                 near_req_o,
    input  logic                      near_ready_i,
    input  logic                      wbb_wr_en_i,
    input  logic      [WBB_IDX_W-1:0] wbb_wr_idx_i,
    input  logic      [   DATA_W-1:0] wbb_wr_data_i,

    // Far writes
    output logic                        far_wr_valid_o,
    output far_wr_req_t                 far_wr_o,
    input  logic                        far_wr_ready_i,
    input  logic                        wbb_rd_en_i,
    input  logic        [WBB_IDX_W-1:0] wbb_rd_idx_i,
    input  logic                        wbb_rd_fwd_i,
    output logic        [   DATA_W-1:0] wbb_rd_data_o,
    input  logic                        far_b_valid_i,
    input  logic        [WBB_IDX_W-1:0] far_b_idx_i,
    // Far write errors are counted by the far scheduler
    // verilator lint_off UNUSEDSIGNAL
    input  logic                        far_b_err_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        writeback_o
);

  localparam int unsigned VICTIM_W = SLOT_W + SB_LINES;
  localparam int unsigned PENDING_W = $clog2(TAGS * SB_LINES + 1);
  // Forwards in flight sit in the look-up result, the miss engine queue or the far scheduler
  localparam int unsigned PIN_W = 4;

  typedef struct packed {
    logic [SLOT_W-1:0] start;
    line_vec_t present;
  } layout_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [WAY_W-1:0]   victim;
    logic [LINE_W-1:0]  line;
  } entry_info_t;

  // Group slots
  logic [GROUPS-1:0] live_q;
  logic [GROUPS-1:0] started_q;
  logic [GROUPS-1:0] readout_done_q;
  logic [GROUPS-1:0][SET_W-1:0] group_set_q;
  logic [GROUPS-1:0][TAGS-1:0][TAG_W-1:0] victim_tag_q;
  logic [PENDING_W-1:0] pending_q[GROUPS];
  // Victim records, each with the dirty lines it has not yet written back
  line_vec_t [GROUPS-1:0][TAGS-1:0] record_lines_q;
  logic free_found;
  logic [GROUP_W-1:0] free_group;
  logic group_take;

  always_comb begin
    free_found = 1'b0;
    free_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (!live_q[g]) begin
        free_found = 1'b1;
        free_group = GROUP_W'(g);
      end
    end
  end

  assign group_ready_o = free_found;
  assign group_idx_o = free_group;
  assign group_take = group_valid_i && free_found;
  assign chain_grp_alloc_o = group_take;
  assign grp_live_o = live_q;
  assign grp_read_o = live_q & readout_done_q;

  always_ff @(posedge clk_i) begin
    if (group_take) begin
      group_set_q[free_group] <= group_i.set;
      for (int t = 0; t < TAGS; t++) victim_tag_q[free_group][t] <= group_i.victim[t].tag;
    end
  end

  // Track group age, with bit h of row g set when group h is older than group g
  logic [GROUPS-1:0][GROUPS-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (group_take) begin
      for (int g = 0; g < GROUPS; g++) older_q[g][free_group] <= 1'b0;
      older_q[free_group] <= live_q;
    end
  end

  // Keep the dirty lines that are written back
  line_vec_t [TAGS-1:0] kept_dirty;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      kept_dirty[t] = group_i.mask[t] ? group_i.victim[t].dirty & ~group_drop_i[t] : '0;
    end
  end

  // Store victim layouts for the read-out
  layout_t [TAGS-1:0] layout_in;
  layout_t [TAGS-1:0] layout_out;
  logic pick_take;
  logic [GROUP_W-1:0] pick_group;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      layout_in[t] = '{group_i.victim[t].start, group_i.victim[t].present};
    end
  end

  plc_ram_1r1w #(
      .WIDTH(TAGS * VICTIM_W),
      .DEPTH(GROUPS)
  ) u_layout (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (group_take),
      .wr_addr_i(free_group),
      .wr_data_i(layout_in),
      .rd_en_i  (pick_take),
      .rd_addr_i(pick_group),
      .rd_data_o(layout_out)
  );

  // Pick the oldest group whose chain turn has come
  logic [GROUPS-1:0] ready_groups;
  logic [GROUPS-1:0] oldest_ready;
  logic pick_found;
  logic pick_empty;

  assign ready_groups = chain_grp_go_i & live_q & ~started_q;

  always_comb begin
    pick_found = 1'b0;
    pick_group = '0;
    for (int g = 0; g < GROUPS; g++) begin
      oldest_ready[g] = ready_groups[g] && (ready_groups & older_q[g]) == '0;
      if (oldest_ready[g]) begin
        pick_found = 1'b1;
        pick_group |= GROUP_W'(g);
      end
    end
  end

  // Next group, waiting for the scan stage
  // The layout row is on the RAM output only in the cycle after the pick. It is kept in
  // next_row_q when the scan stage is busy then, because the macros need not hold it.
  logic next_valid_q;
  logic next_fresh_q;
  logic [GROUP_W-1:0] next_group_q;
  layout_t [TAGS-1:0] next_row_q;
  layout_t [TAGS-1:0] next_row;
  logic next_move;

  assign next_row   = next_fresh_q ? layout_out : next_row_q;
  assign pick_empty = record_lines_q[pick_group] == '0;
  assign pick_take  = pick_found && (!next_valid_q || next_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_fresh_q <= 1'b0;
    end else begin
      next_fresh_q <= pick_take && !pick_empty;
      if (pick_take && !pick_empty) next_valid_q <= 1'b1;
      else if (next_move) next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_take && !pick_empty) next_group_q <= pick_group;
    if (next_fresh_q) next_row_q <= layout_out;
  end

  // Scan the current group, one line per cycle
  logic cur_valid_q;
  logic [GROUP_W-1:0] cur_group_q;
  layout_t [TAGS-1:0] cur_row_q;
  line_vec_t [TAGS-1:0] cur_todo_q;
  logic [TAGS-1:0] victim_left;
  logic [WAY_W-1:0] scan_victim;
  line_vec_t scan_todo;
  line_vec_t lowest;
  logic [LINE_W-1:0] lowest_line;
  logic scan_last;
  logic scan_take;
  logic stage_b_valid_q, stage_c_valid_q;
  logic stage_c_take;

  // Find the lowest line of every victim at once, then choose the victim
  line_vec_t [TAGS-1:0] victim_lowest;
  logic [TAGS-1:0] victim_one;

  always_comb begin
    scan_victim = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      victim_left[t] = cur_todo_q[t] != '0;
      victim_lowest[t] = cur_todo_q[t] & (~cur_todo_q[t] + 1'b1);
      victim_one[t] = cur_todo_q[t] == victim_lowest[t];
      if (victim_left[t]) scan_victim = WAY_W'(t);
    end
  end

  assign scan_todo = cur_todo_q[scan_victim];
  assign lowest = victim_lowest[scan_victim];

  always_comb begin
    lowest_line = '0;
    for (int l = 0; l < SB_LINES; l++) if (lowest[l]) lowest_line = LINE_W'(l);
  end

  assign scan_last = (victim_left & (victim_left - 1'b1)) == '0 && victim_one[scan_victim];
  assign scan_take = cur_valid_q && (!stage_b_valid_q || stage_c_take);
  assign next_move = next_valid_q && (!cur_valid_q || (scan_take && scan_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_todo_q  <= '0;
    end else if (next_move) begin
      cur_valid_q <= 1'b1;
      cur_todo_q  <= record_lines_q[next_group_q];
    end else if (scan_take) begin
      if (scan_last) cur_valid_q <= 1'b0;
      cur_todo_q[scan_victim] <= scan_todo & ~lowest;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_move) begin
      cur_group_q <= next_group_q;
      cur_row_q   <= next_row;
    end
  end

  // Stage B: lines below the one read out
  logic [GROUP_W-1:0] b_group_q;
  logic [WAY_W-1:0] b_victim_q;
  logic [LINE_W-1:0] b_line_q;
  logic [SLOT_W-1:0] b_start_q;
  line_vec_t b_below_q;
  logic b_last_q;
  logic [SLOT_W-1:0] b_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_b_valid_q <= 1'b0;
    else if (scan_take) stage_b_valid_q <= 1'b1;
    else if (stage_c_take) stage_b_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (scan_take) begin
      b_group_q  <= cur_group_q;
      b_victim_q <= scan_victim;
      b_line_q   <= lowest_line;
      b_start_q  <= cur_row_q[scan_victim].start;
      b_below_q  <= cur_row_q[scan_victim].present & (lowest - 1'b1);
      b_last_q   <= scan_last;
    end
  end

  assign b_slot = b_start_q + SLOT_W'($countones(b_below_q));

  // WBB free list
  logic [WBB_ENTRIES-1:0] wbb_busy_q;
  logic [WBB_ENTRIES-1:0] wbb_free_keep, wbb_free_take;
  logic [WBB_IDX_W-1:0] wbb_pick_q, wbb_keep_id, wbb_take_id;
  logic wbb_pick_ok_q, wbb_keep_ok, wbb_take_ok;

  assign wbb_free_keep = ~wbb_busy_q;
  assign wbb_free_take = wbb_free_keep & ~(WBB_ENTRIES'(1) << wbb_pick_q);

  always_comb begin
    wbb_keep_ok = 1'b0;
    wbb_take_ok = 1'b0;
    wbb_keep_id = '0;
    wbb_take_id = '0;
    for (int i = WBB_ENTRIES - 1; i >= 0; i--) begin
      if (wbb_free_keep[i]) begin
        wbb_keep_ok = 1'b1;
        wbb_keep_id = WBB_IDX_W'(i);
      end
      if (wbb_free_take[i]) begin
        wbb_take_ok = 1'b1;
        wbb_take_id = WBB_IDX_W'(i);
      end
    end
  end

  // Stage C: near read request
  logic c_free;
  logic [GROUP_W-1:0] c_group_q;
  logic c_last_q;
  logic c_done;

  assign c_free = !stage_c_valid_q || near_ready_i;
  assign stage_c_take = stage_b_valid_q && c_free && wbb_pick_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_c_valid_q <= 1'b0;
    else if (stage_c_take) stage_c_valid_q <= 1'b1;
    else if (near_ready_i) stage_c_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (stage_c_take) begin
      c_group_q <= b_group_q;
      c_last_q <= b_last_q;
      near_req_o <= '{
          write: 1'b0,
          set: group_set_q[b_group_q],
          slot: b_slot,
          buffer: NBUF_WBB,
          index: BUF_IDX_W'(wbb_pick_q)
      };
    end
  end

  assign near_valid_o = stage_c_valid_q;
  assign c_done = stage_c_valid_q && near_ready_i && c_last_q;

  entry_info_t [WBB_ENTRIES-1:0] entry_info_q;
  entry_info_t b_info;
  logic [GROUPS-1:0][TAGS-1:0] late_hit;

  // Clear a late failure from the one group that the miss engine names. That group is
  // behind the failed miss in its set chain, so its read-out has not started yet.
  logic late_started;

  assign late_started = !live_q[late_drop_group_i] || started_q[late_drop_group_i] ||
      (pick_take && pick_group == late_drop_group_i);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int t = 0; t < TAGS; t++) begin
        late_hit[g][t] = late_drop_valid_i && !late_started &&
            late_drop_group_i == GROUP_W'(g) &&
            {victim_tag_q[g][t], group_set_q[g]} == late_drop_sb_i;
      end
    end
  end

  assign b_info = entry_info_q[far_b_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < GROUPS; g++) record_lines_q[g] <= '0;
    end else begin
      if (far_b_valid_i) record_lines_q[b_info.group][b_info.victim][b_info.line] <= 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (late_hit[g][t]) record_lines_q[g][t][late_drop_line_i] <= 1'b0;
        end
      end
      if (group_take) record_lines_q[free_group] <= kept_dirty;
    end
  end

  // WBB entry tracking
  logic [WBB_ENTRIES-1:0] filled_q;
  logic [WBB_ENTRIES-1:0] issued_q;
  logic [WBB_ENTRIES-1:0] b_done_q;
  logic [WBB_ENTRIES-1:0] blocked_q;
  logic [WBB_ENTRIES-1:0] succ_valid_q;
  logic [WBB_ENTRIES-1:0][WBB_IDX_W-1:0] succ_q;
  logic [WBB_ENTRIES-1:0][PIN_W-1:0] pin_q;
  logic [WBB_ENTRIES-1:0] entry_open;
  logic [WBB_ENTRIES-1:0] sendable;
  logic send_found;
  logic [WBB_IDX_W-1:0] send_idx;
  logic far_load;
  entry_info_t send_info;

  assign entry_open = wbb_busy_q & ~b_done_q;
  assign sendable   = filled_q & ~issued_q & ~blocked_q;

  always_comb begin
    send_found = 1'b0;
    send_idx   = '0;
    for (int i = WBB_ENTRIES - 1; i >= 0; i--) begin
      if (sendable[i]) begin
        send_found = 1'b1;
        send_idx   = WBB_IDX_W'(i);
      end
    end
  end

  assign far_load  = send_found && (!far_wr_valid_o || far_wr_ready_i);
  assign send_info = entry_info_q[send_idx];

  always_ff @(posedge clk_i) begin
    if (stage_c_take) entry_info_q[wbb_pick_q] <= '{b_group_q, b_victim_q, b_line_q};
  end

  // Order far writes of one line
  // Each new entry looks up the youngest older record that still has to write its line, and
  // waits for the B of that record's entry. Groups of one set read out in age order, so the
  // older entry already exists. The mask keeps only live groups, because a slot taken in this
  // cycle still has its old bit in the age rows.
  logic ord_valid_q;
  logic [WBB_IDX_W-1:0] ord_entry_q[3];
  logic [TAG_W-1:0] ord_tag_q;
  logic [SET_W-1:0] ord_set_q;
  logic [LINE_W-1:0] ord_line_q;
  logic [GROUPS-1:0] ord_mask_q;
  logic ord_valid;
  logic ord_found;
  logic [GROUP_W-1:0] ord_group;
  logic [WAY_W-1:0] ord_victim;
  logic [LINE_W-1:0] ord_line;
  logic ord_hit;
  logic [WBB_ENTRIES-1:0] ord_hit_vec;
  logic [WBB_IDX_W-1:0] ord_hit_idx;
  logic ord_b_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ord_valid_q <= 1'b0;
    else ord_valid_q <= stage_c_take;
  end

  always_ff @(posedge clk_i) begin
    if (stage_c_take) begin
      ord_entry_q[0] <= wbb_pick_q;
      ord_tag_q <= victim_tag_q[b_group_q][b_victim_q];
      ord_set_q <= group_set_q[b_group_q];
      ord_line_q <= b_line_q;
      ord_mask_q <= older_q[b_group_q] & live_q;
    end
    ord_entry_q[1] <= ord_entry_q[0];
    ord_entry_q[2] <= ord_entry_q[1];
  end

  plc_wb_match u_order_match (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .query_valid_i(ord_valid_q),
      .query_tag_i  (ord_tag_q),
      .query_set_i  (ord_set_q),
      .query_line_i (ord_line_q),
      .query_mask_i (ord_mask_q),
      .live_i       (live_q),
      .older_i      (older_q),
      .set_i        (group_set_q),
      .tag_i        (victim_tag_q),
      .pending_i    (record_lines_q),
      .entry_key_i  (entry_info_q),
      .entry_open_i (entry_open),
      .valid_o      (ord_valid),
      .found_o      (ord_found),
      .group_o      (ord_group),
      .victim_o     (ord_victim),
      .line_o       (ord_line),
      .hit_o        (ord_hit),
      .hit_vec_o    (ord_hit_vec),
      .hit_idx_o    (ord_hit_idx)
  );

  assign ord_b_now = far_b_valid_i && far_b_idx_i == ord_hit_idx;

  // Look up far reads
  // A hit pins its entry until the far scheduler has copied it, so that a B arriving
  // meanwhile cannot free it.
  logic fwd_valid;
  logic fwd_found;
  logic [GROUP_W-1:0] fwd_group;
  logic fwd_hit;
  logic [WBB_ENTRIES-1:0] fwd_hit_vec;
  logic [WBB_IDX_W-1:0] fwd_hit_idx;
  // Far reads need only the group and the entry
  // verilator lint_off UNUSEDSIGNAL
  logic [WAY_W-1:0] fwd_victim;
  logic [LINE_W-1:0] fwd_line;
  // verilator lint_on UNUSEDSIGNAL

  plc_wb_match u_forward_match (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .query_valid_i(fwd_query_valid_i),
      .query_tag_i  (fwd_query_sb_i[SB_ADDR_W-1-:TAG_W]),
      .query_set_i  (fwd_query_sb_i[SET_W-1:0]),
      .query_line_i (fwd_query_line_i),
      .query_mask_i (fwd_query_mask_i),
      .live_i       (live_q),
      .older_i      (older_q),
      .set_i        (group_set_q),
      .tag_i        (victim_tag_q),
      .pending_i    (record_lines_q),
      .entry_key_i  (entry_info_q),
      .entry_open_i (entry_open),
      .valid_o      (fwd_valid),
      .found_o      (fwd_found),
      .group_o      (fwd_group),
      .victim_o     (fwd_victim),
      .line_o       (fwd_line),
      .hit_o        (fwd_hit),
      .hit_vec_o    (fwd_hit_vec),
      .hit_idx_o    (fwd_hit_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_wait_o <= 1'b0;
      fwd_hit_o  <= 1'b0;
    end else begin
      fwd_wait_o <= fwd_found && !fwd_hit;
      fwd_hit_o  <= fwd_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_valid) begin
      fwd_wbb_o   <= fwd_hit_idx;
      fwd_group_o <= fwd_group;
    end
  end

  assign fwd_filled_o = filled_q[fwd_check_idx_i];

  // Update entries
  // An entry is freed once it has its B and no forward still has to copy it.
  logic [WBB_ENTRIES-1:0] alloc_vec;
  logic [WBB_ENTRIES-1:0] b_vec;
  logic [WBB_ENTRIES-1:0] unpin_vec;
  logic [WBB_ENTRIES-1:0] release_vec;
  logic [WBB_ENTRIES-1:0][PIN_W-1:0] pin_next;

  always_comb begin
    release_vec = '0;
    if (ord_valid && (!ord_hit || ord_b_now)) release_vec[ord_entry_q[2]] = 1'b1;
    if (far_b_valid_i && succ_valid_q[far_b_idx_i]) release_vec[succ_q[far_b_idx_i]] = 1'b1;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      alloc_vec[i] = stage_c_take && wbb_pick_q == WBB_IDX_W'(i);
      b_vec[i] = far_b_valid_i && far_b_idx_i == WBB_IDX_W'(i);
      unpin_vec[i] = wbb_rd_en_i && wbb_rd_fwd_i && wbb_rd_idx_i == WBB_IDX_W'(i);
      pin_next[i] = pin_q[i] + PIN_W'(fwd_hit_vec[i]) - PIN_W'(unpin_vec[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_busy_q <= '0;
      filled_q <= '0;
      issued_q <= '0;
      b_done_q <= '0;
      blocked_q <= '0;
      succ_valid_q <= '0;
      pin_q <= '0;
      wbb_pick_q <= '0;
      wbb_pick_ok_q <= 1'b0;
    end else begin
      wbb_pick_q <= stage_c_take ? wbb_take_id : wbb_keep_id;
      wbb_pick_ok_q <= stage_c_take ? wbb_take_ok : wbb_keep_ok;
      for (int i = 0; i < WBB_ENTRIES; i++) begin
        if (alloc_vec[i]) begin
          wbb_busy_q[i]   <= 1'b1;
          filled_q[i]     <= 1'b0;
          issued_q[i]     <= 1'b0;
          b_done_q[i]     <= 1'b0;
          blocked_q[i]    <= 1'b1;
          succ_valid_q[i] <= 1'b0;
        end else begin
          if ((b_done_q[i] || b_vec[i]) && pin_next[i] == '0) wbb_busy_q[i] <= 1'b0;
          if (b_vec[i]) b_done_q[i] <= 1'b1;
          if (release_vec[i]) blocked_q[i] <= 1'b0;
          if (ord_hit_vec[i] && !b_vec[i]) succ_valid_q[i] <= 1'b1;
          if (wbb_wr_en_i && wbb_wr_idx_i == WBB_IDX_W'(i)) filled_q[i] <= 1'b1;
          if (far_load && send_idx == WBB_IDX_W'(i)) issued_q[i] <= 1'b1;
        end
        pin_q[i] <= pin_next[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ord_hit) succ_q[ord_hit_idx] <= ord_entry_q[2];
  end

  plc_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(WBB_ENTRIES)
  ) u_wbb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wbb_wr_en_i),
      .wr_addr_i(wbb_wr_idx_i),
      .wr_data_i(wbb_wr_data_i),
      .rd_en_i  (wbb_rd_en_i),
      .rd_addr_i(wbb_rd_idx_i),
      .rd_data_o(wbb_rd_data_o)
  );

  // Far writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) far_wr_valid_o <= 1'b0;
    else if (far_load) far_wr_valid_o <= 1'b1;
    else if (far_wr_ready_i) far_wr_valid_o <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (far_load) begin
      far_wr_o <= '{
          line_addr: {
            victim_tag_q[send_info.group][send_info.victim],
            group_set_q[send_info.group],
            slice_id_i,
            send_info.line
          },
          wbb: send_idx
      };
    end
  end

  assign writeback_o = far_wr_valid_o && far_wr_ready_i;

  // Group bookkeeping
  logic [GROUPS-1:0] pending_up, pending_down;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      pending_up[g]   = stage_c_take && b_group_q == GROUP_W'(g);
      pending_down[g] = far_b_valid_i && b_info.group == GROUP_W'(g);
    end
  end

  // A group with nothing left to read is done at its pick
  logic [GROUPS-1:0] done_now;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      done_now[g] = (c_done && c_group_q == GROUP_W'(g)) ||
          (pick_take && pick_empty && pick_group == GROUP_W'(g));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      started_q <= '0;
      readout_done_q <= '0;
      chain_grp_done_o <= '0;
      for (int g = 0; g < GROUPS; g++) pending_q[g] <= '0;
    end else begin
      chain_grp_done_o <= done_now;
      for (int g = 0; g < GROUPS; g++) begin
        pending_q[g] <= pending_q[g] + PENDING_W'(pending_up[g]) - PENDING_W'(pending_down[g]);
        if (group_take && free_group == GROUP_W'(g)) begin
          live_q[g] <= 1'b1;
          started_q[g] <= 1'b0;
          readout_done_q[g] <= 1'b0;
        end else if (readout_done_q[g] && pending_q[g] == '0) begin
          live_q[g] <= 1'b0;
        end
        if (pick_take && pick_group == GROUP_W'(g)) started_q[g] <= 1'b1;
        if (done_now[g]) readout_done_q[g] <= 1'b1;
      end
    end
  end

  // Checks
  logic [GROUPS-1:0] older_waiting;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      older_waiting[g] = live_q[g] && !started_q[g] && older_q[pick_group][g] &&
          group_set_q[g] == group_set_q[pick_group];
    end
  end

  `PLC_ASSERT(a_group_stable, group_valid_i && !group_ready_o |=> group_valid_i && $stable(group_i))
  `PLC_ASSERT(a_near_stable, near_valid_o && !near_ready_i |=> near_valid_o && $stable(near_req_o))
  `PLC_ASSERT(a_far_stable, far_wr_valid_o && !far_wr_ready_i |=> far_wr_valid_o && $stable
                            (far_wr_o))
  `PLC_ASSERT(a_fill_busy, wbb_wr_en_i |-> wbb_busy_q[wbb_wr_idx_i] && !filled_q[wbb_wr_idx_i])
  `PLC_ASSERT(a_b_issued, far_b_valid_i |-> entry_open[far_b_idx_i] && issued_q[far_b_idx_i])
  `PLC_ASSERT(a_pending_positive, far_b_valid_i |-> pending_q[b_info.group] != '0)
  `PLC_ASSERT(a_scan_lines, cur_valid_q |-> victim_left != '0)
  `PLC_ASSERT(a_pick_order, pick_take |-> older_waiting == '0)
  `PLC_ASSERT(a_done_once, (done_now & readout_done_q) == '0)
  `PLC_ASSERT(a_late_waiting, late_drop_valid_i |-> !late_started)
  `PLC_ASSERT(a_records_clear, group_take |-> record_lines_q[free_group] == '0)
  `PLC_ASSERT(a_alloc_unpinned, stage_c_take |-> pin_q[wbb_pick_q] == '0)
  `PLC_ASSERT(a_pin_range, fwd_hit && !unpin_vec[fwd_hit_idx] |-> pin_q[fwd_hit_idx] != '1)
  `PLC_ASSERT(
      a_copy_pinned,
      wbb_rd_en_i && wbb_rd_fwd_i |-> wbb_busy_q[wbb_rd_idx_i] && filled_q[wbb_rd_idx_i] && pin_q[wbb_rd_idx_i] != '0)
  `PLC_ASSERT(a_one_successor, ord_hit && !ord_b_now |-> !succ_valid_q[ord_hit_idx])
  `PLC_ASSERT(a_older_read_out,
              ord_found && !ord_hit |-> !record_lines_q[ord_group][ord_victim][ord_line])

`ifndef SYNTHESIS
  // Never send a far write while another write of its line has no B
  logic [WBB_ENTRIES-1:0] same_line_open;

  always_comb begin
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      same_line_open[i] = wbb_busy_q[i] && issued_q[i] && !b_done_q[i] &&
          entry_info_q[i].line == send_info.line &&
          group_set_q[entry_info_q[i].group] == group_set_q[send_info.group] &&
          victim_tag_q[entry_info_q[i].group][entry_info_q[i].victim] ==
          victim_tag_q[send_info.group][send_info.victim];
    end
  end

  `PLC_ASSERT(a_line_order, far_load |-> same_line_open == '0)
`endif

endmodule
