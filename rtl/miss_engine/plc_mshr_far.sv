// MSHR far reads

`include "plc_assert.svh"

module plc_mshr_far
  import plc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   alloc_i,
    input  logic        [   MSHR_W-1:0]            alloc_idx_i,
    // Each unit reads only its own fields of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_alloc_t                            alloc_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    MSHRS-1:0]            live_i,
    input  logic        [    MSHRS-1:0][MSHRS-1:0] older_i,
    input  mshr_alloc_t [    MSHRS-1:0]            op_i,
    input  logic                                   count_valid_i,
    input  logic        [   MSHR_W-1:0]            count_idx_i,
    input  logic        [  COUNT_W-1:0]            fetch_count_i,
    input  logic        [   GROUPS-1:0]            grp_live_i,
    output logic                                   wbq_valid_o,
    output logic        [SB_ADDR_W-1:0]            wbq_sb_o,
    output logic        [   GROUPS-1:0]            wbq_mask_o,
    input  logic                                   wbq_busy_i,
    input  logic        [  FRB_IDX_W:0]            frb_free_i,
    output logic                                   far_rd_valid_o,
    output far_rd_req_t                            far_rd_o,
    input  logic                                   far_rd_ready_i,
    input  logic        [  SLICE_W-1:0]            slice_id_i,
    output logic        [    MSHRS-1:0]            wb_wait_o
);

  localparam int unsigned CREDIT_W = FRB_IDX_W + 2;

  function automatic logic [MSHRS-1:0] oldest(input logic [MSHRS-1:0] candidates,
                                              input logic [MSHRS-1:0][MSHRS-1:0] older);
    logic [MSHRS-1:0] pick;
    for (int m = 0; m < MSHRS; m++) begin
      pick[m] = candidates[m] && ((candidates & older[m]) == '0);
    end
    return pick;
  endfunction

  function automatic logic [MSHR_W-1:0] encode(input logic [MSHRS-1:0] onehot);
    logic [MSHR_W-1:0] idx;
    idx = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (onehot[m]) idx |= MSHR_W'(m);
    end
    return idx;
  endfunction

  logic [MSHRS-1:0] reserved_q;
  logic [MSHRS-1:0] counted_q;
  logic [MSHRS-1:0] wb_wait_q;
  logic [MSHRS-1:0] demand_q;
  logic [MSHRS-1:0][COUNT_W-1:0] left_q;
  logic [MSHRS-1:0][COUNT_W-1:0] credit_q;
  line_vec_t [MSHRS-1:0] remaining_q;
  logic [MSHRS-1:0][GROUPS-1:0] snapshot_q;
  logic [FRB_IDX_W:0] unissued_q;

  // Reserve FRB entries in allocation order, one per cycle
  // The oldest MSHR still reserving takes single entries as they free up, because waiting for
  // its whole footprint at once leaves freed entries idle.
  logic [MSHRS-1:0] reserve_pick;
  logic [MSHR_W-1:0] reserve_idx;
  logic reserve_counted;
  logic reserve_last;
  logic reserve_take;

  assign reserve_pick = oldest(live_i & ~reserved_q, older_i);
  assign reserve_idx = encode(reserve_pick);
  assign reserve_counted = |(reserve_pick & counted_q);
  assign reserve_take = reserve_counted && left_q[reserve_idx] != '0 &&
      CREDIT_W'(unissued_q) < CREDIT_W'(frb_free_i);
  assign reserve_last = reserve_counted &&
      (left_q[reserve_idx] == '0 || (reserve_take && left_q[reserve_idx] == COUNT_W'(1)));

  // Pick the oldest MSHR with a far read to issue
  logic [MSHRS-1:0] has_read;
  logic [MSHRS-1:0] has_credit;
  logic [MSHRS-1:0] issue_pick;
  logic [MSHR_W-1:0] issue_idx;
  logic issue_load;
  logic issue_demand;
  line_vec_t issue_vec;
  logic [LINE_W-1:0] lowest_line;
  logic [LINE_W-1:0] issue_line;
  logic far_valid_q;
  logic far_fire;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      has_read[m] = demand_q[m] || (remaining_q[m] != '0);
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      has_credit[m] = credit_q[m] != '0;
    end
  end

  assign issue_pick = oldest(live_i & has_credit & ~wb_wait_q & has_read, older_i);
  assign issue_idx = encode(issue_pick);
  assign issue_load = |issue_pick && (!far_valid_q || far_rd_ready_i);
  assign issue_demand = demand_q[issue_idx];
  assign issue_vec = remaining_q[issue_idx];

  always_comb begin
    lowest_line = '0;
    for (int j = SB_LINES - 1; j >= 0; j--) begin
      if (issue_vec[j]) lowest_line = LINE_W'(j);
    end
  end

  assign issue_line = issue_demand ? op_i[issue_idx].line : lowest_line;
  assign far_fire   = far_valid_q && far_rd_ready_i;

  // Register the far read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_valid_q <= 1'b0;
    end else if (!far_valid_q || far_rd_ready_i) begin
      far_valid_q <= |issue_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      far_rd_o.line_addr <= {op_i[issue_idx].tag, op_i[issue_idx].set, slice_id_i, issue_line};
      far_rd_o.mshr <= issue_idx;
      far_rd_o.line <= issue_line;
    end
  end

  assign far_rd_valid_o = far_valid_q;

  // Ask the write-back engine about one waiting MSHR per cycle
  logic [MSHR_W-1:0] query_ptr_q;
  logic query_valid_q;
  logic [MSHR_W-1:0] query_idx_q;
  logic [SB_ADDR_W-1:0] query_sb_q;
  logic [GROUPS-1:0] query_mask_q;
  logic [MSHRS-1:0] waiting;
  logic query_found;
  logic [MSHR_W-1:0] query_pick;
  logic query_clear;

  assign waiting = live_i & wb_wait_q;

  always_comb begin
    query_found = 1'b0;
    query_pick  = '0;
    for (int i = 0; i < MSHRS; i++) begin
      logic [MSHR_W-1:0] idx;
      idx = query_ptr_q + MSHR_W'(i);
      if (!query_found && waiting[idx]) begin
        query_found = 1'b1;
        query_pick  = idx;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_valid_q <= 1'b0;
      query_ptr_q   <= '0;
    end else begin
      query_valid_q <= query_found;
      if (query_found) query_ptr_q <= query_pick + MSHR_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (query_found) begin
      query_idx_q  <= query_pick;
      query_sb_q   <= {op_i[query_pick].tag, op_i[query_pick].set};
      query_mask_q <= snapshot_q[query_pick] & grp_live_i;
    end
  end

  assign wbq_valid_o = query_valid_q && waiting[query_idx_q];
  assign wbq_sb_o = query_sb_q;
  assign wbq_mask_o = query_mask_q & grp_live_i;
  assign query_clear = wbq_valid_o && !wbq_busy_i;

  // Hold the whole operation, not only its far reads, so that a full write that needs no
  // far read still cannot start a second write-back of a line before the first is done.
  assign wb_wait_o = waiting;

  // Update per-MSHR state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      counted_q <= '0;
      wb_wait_q <= '0;
      demand_q <= '0;
      remaining_q <= '0;
      snapshot_q <= '0;
    end else begin
      // Drop retired groups from the snapshot
      for (int m = 0; m < MSHRS; m++) begin
        snapshot_q[m] <= snapshot_q[m] & grp_live_i;
        if ((snapshot_q[m] & grp_live_i) == '0) wb_wait_q[m] <= 1'b0;
      end
      if (query_clear) wb_wait_q[query_idx_q] <= 1'b0;

      if (count_valid_i) counted_q[count_idx_i] <= 1'b1;
      if (reserve_last) reserved_q <= reserved_q | reserve_pick;

      if (issue_load) begin
        if (issue_demand) begin
          demand_q[issue_idx] <= 1'b0;
        end else begin
          remaining_q[issue_idx][issue_line] <= 1'b0;
        end
      end

      // Snapshot the groups older than this MSHR
      if (alloc_i) begin
        reserved_q[alloc_idx_i] <= 1'b0;
        counted_q[alloc_idx_i] <= 1'b0;
        snapshot_q[alloc_idx_i] <= grp_live_i;
        wb_wait_q[alloc_idx_i] <= |grp_live_i;
        demand_q[alloc_idx_i] <= alloc_op_i.fetch[alloc_op_i.line];
        remaining_q[alloc_idx_i] <= alloc_op_i.fetch & ~(line_vec_t'(1) << alloc_op_i.line);
      end
    end
  end

  // Count entries left to reserve and reserved entries not yet issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q   <= '0;
      credit_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        credit_q[m] <= credit_q[m] + COUNT_W'(reserve_take && reserve_idx == MSHR_W'(m)) -
            COUNT_W'(issue_load && issue_idx == MSHR_W'(m));
      end
      if (reserve_take) left_q[reserve_idx] <= left_q[reserve_idx] - COUNT_W'(1);
      if (count_valid_i) left_q[count_idx_i] <= fetch_count_i;
    end
  end

  // Count entries reserved but not yet read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unissued_q <= '0;
    end else begin
      unissued_q <= unissued_q + (FRB_IDX_W + 1)'(reserve_take) - (FRB_IDX_W + 1)'(far_fire);
    end
  end

  // Check handshakes and credits
  `PLC_ASSERT(a_far_stable, far_rd_valid_o && !far_rd_ready_i |=> far_rd_valid_o && $stable
                            (far_rd_o))
  `PLC_ASSERT(a_far_reserved, far_fire |-> unissued_q != '0)
  `PLC_ASSERT(a_far_credit, unissued_q <= (FRB_IDX_W + 1)'(FRB_ENTRIES))
  `PLC_ASSERT(a_issue_reserved, issue_load |-> credit_q[issue_idx] != '0 && live_i[issue_idx])
  `PLC_ASSERT(a_reserve_one, $onehot0(reserve_pick))
  `PLC_ASSERT(a_credit_at_alloc, alloc_i |-> credit_q[alloc_idx_i] == '0)
  `PLC_ASSERT(a_alloc_free, alloc_i |-> !live_i[alloc_idx_i])

endmodule
