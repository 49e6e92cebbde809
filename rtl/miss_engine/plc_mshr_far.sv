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
    input  logic        [   GROUPS-1:0]            grp_read_i,
    output logic                                   fwd_valid_o,
    output logic        [SB_ADDR_W-1:0]            fwd_sb_o,
    output logic        [   LINE_W-1:0]            fwd_line_o,
    output logic        [   GROUPS-1:0]            fwd_mask_o,
    input  logic                                   fwd_wait_i,
    input  logic                                   fwd_hit_i,
    input  logic        [WBB_IDX_W-1:0]            fwd_wbb_i,
    input  logic        [  GROUP_W-1:0]            fwd_group_i,
    input  logic        [  FRB_IDX_W:0]            frb_free_i,
    output logic                                   far_rd_valid_o,
    output far_rd_req_t                            far_rd_o,
    output logic                                   far_rd_fwd_o,
    output logic        [WBB_IDX_W-1:0]            far_rd_wbb_o,
    input  logic                                   far_rd_ready_i,
    input  logic        [  SLICE_W-1:0]            slice_id_i,
    output logic                                   far_forward_o
);

  localparam int unsigned CREDIT_W = FRB_IDX_W + 2;
  // Query register, two match stages and the result
  localparam int unsigned LOOK_STAGES = 4;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    far_rd_req_t req;
    logic forward;
    logic [WBB_IDX_W-1:0] wbb;
  } queue_entry_t;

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
  logic [MSHRS-1:0] demand_q;
  logic [MSHRS-1:0][COUNT_W-1:0] left_q;
  logic [MSHRS-1:0][COUNT_W-1:0] credit_q;
  line_vec_t [MSHRS-1:0] remaining_q;
  line_vec_t [MSHRS-1:0] blocked_q;
  logic [MSHRS-1:0][GROUPS-1:0] wait_group_q;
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
  logic issue_room;
  logic issue_load;
  logic issue_demand;
  line_vec_t issue_vec;
  logic [LINE_W-1:0] lowest_line;
  logic [LINE_W-1:0] issue_line;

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

  assign issue_pick = oldest(live_i & has_credit & has_read, older_i);
  assign issue_idx = encode(issue_pick);
  assign issue_load = |issue_pick && issue_room;
  assign issue_demand = demand_q[issue_idx];
  assign issue_vec = remaining_q[issue_idx];

  always_comb begin
    lowest_line = '0;
    for (int j = SB_LINES - 1; j >= 0; j--) begin
      if (issue_vec[j]) lowest_line = LINE_W'(j);
    end
  end

  assign issue_line = issue_demand ? op_i[issue_idx].line : lowest_line;

  // Look the line up among the victim records older than the MSHR
  // A read with no older live group skips the look-up when none is in flight, which keeps
  // the far read latency of a quiet slice.
  logic [GROUPS-1:0] issue_mask;
  logic issue_direct;
  logic issue_look;
  logic [LOOK_STAGES-1:0] look_valid_q;
  logic [MSHR_W-1:0] look_mshr_q[LOOK_STAGES];
  logic [LINE_W-1:0] look_line_q[LOOK_STAGES];
  logic [SB_ADDR_W-1:0] query_sb_q;
  logic [GROUPS-1:0] query_mask_q;
  logic [MSHR_W-1:0] result_mshr;
  logic [LINE_W-1:0] result_line;
  logic result_wait;
  logic result_block;
  logic result_push;

  assign issue_mask = snapshot_q[issue_idx] & grp_live_i;
  assign issue_direct = issue_load && issue_mask == '0 && look_valid_q == '0;
  assign issue_look = issue_load && !issue_direct;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) look_valid_q <= '0;
    else look_valid_q <= {look_valid_q[LOOK_STAGES-2:0], issue_look};
  end

  always_ff @(posedge clk_i) begin
    if (issue_look) begin
      look_mshr_q[0] <= issue_idx;
      look_line_q[0] <= issue_line;
      query_sb_q <= {op_i[issue_idx].tag, op_i[issue_idx].set};
      query_mask_q <= issue_mask;
    end
    for (int s = 1; s < LOOK_STAGES; s++) begin
      look_mshr_q[s] <= look_mshr_q[s-1];
      look_line_q[s] <= look_line_q[s-1];
    end
  end

  assign fwd_valid_o = look_valid_q[0];
  assign fwd_sb_o = query_sb_q;
  assign fwd_line_o = look_line_q[0];
  assign fwd_mask_o = query_mask_q;

  // Act on the result
  // A line whose record has not read it out yet waits for that group's read-out, then looks
  // up again. A group that ended or finished meanwhile sends the line straight back.
  assign result_mshr = look_mshr_q[LOOK_STAGES-1];
  assign result_line = look_line_q[LOOK_STAGES-1];
  assign result_wait = look_valid_q[LOOK_STAGES-1] && fwd_wait_i;
  assign result_block = result_wait && grp_live_i[fwd_group_i] && !grp_read_i[fwd_group_i];
  assign result_push = look_valid_q[LOOK_STAGES-1] && !fwd_wait_i;

  // Queue far reads and forwards in order
  queue_entry_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_head_q;
  logic [QUEUE_W-1:0] queue_tail_q;
  logic [QUEUE_W:0] queue_count_q;
  logic [QUEUE_W:0] inflight;
  logic queue_push;
  queue_entry_t queue_in;
  logic far_fire;

  always_comb begin
    inflight = queue_count_q;
    for (int s = 0; s < LOOK_STAGES; s++) inflight += (QUEUE_W + 1)'(look_valid_q[s]);
  end

  assign issue_room = inflight < (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign far_rd_valid_o = queue_count_q != '0;
  assign far_fire = far_rd_valid_o && far_rd_ready_i;
  assign far_rd_o = queue_q[queue_head_q].req;
  assign far_rd_fwd_o = queue_q[queue_head_q].forward;
  assign far_rd_wbb_o = queue_q[queue_head_q].wbb;
  assign far_forward_o = far_fire && far_rd_fwd_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_tail_q <= queue_tail_q + QUEUE_W'(1);
      if (far_fire) queue_head_q <= queue_head_q + QUEUE_W'(1);
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(far_fire);
    end
  end

  always_comb begin
    if (issue_direct) begin
      queue_in = '{
          req: '{
              line_addr: {op_i[issue_idx].tag, op_i[issue_idx].set, slice_id_i, issue_line},
              mshr: issue_idx,
              line: issue_line
          },
          forward: 1'b0,
          wbb: '0
      };
    end else begin
      queue_in = '{
          req: '{
              line_addr: {op_i[result_mshr].tag, op_i[result_mshr].set, slice_id_i, result_line},
              mshr: result_mshr,
              line: result_line
          },
          forward: fwd_hit_i,
          wbb: fwd_wbb_i
      };
    end
  end

  assign queue_push = result_push || issue_direct;

  always_ff @(posedge clk_i) begin
    if (queue_push) queue_q[queue_tail_q] <= queue_in;
  end

  // Update per-MSHR state
  logic [MSHRS-1:0] wake;
  line_vec_t [MSHRS-1:0] remaining_next;
  line_vec_t [MSHRS-1:0] blocked_next;
  logic [MSHRS-1:0][GROUPS-1:0] wait_group_next;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      wake[m] = (wait_group_q[m] & (~grp_live_i | grp_read_i)) != '0;
      remaining_next[m] = remaining_q[m];
      blocked_next[m] = blocked_q[m];
      wait_group_next[m] = wait_group_q[m];
      if (wake[m]) begin
        remaining_next[m] |= blocked_q[m];
        blocked_next[m] = '0;
        wait_group_next[m] = '0;
      end
      if (result_wait && result_mshr == MSHR_W'(m)) begin
        if (result_block) begin
          blocked_next[m][result_line] = 1'b1;
          wait_group_next[m][fwd_group_i] = 1'b1;
        end else begin
          remaining_next[m][result_line] = 1'b1;
        end
      end
      if (issue_load && !issue_demand && issue_idx == MSHR_W'(m)) begin
        remaining_next[m][issue_line] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      counted_q <= '0;
      demand_q <= '0;
      remaining_q <= '0;
      blocked_q <= '0;
      wait_group_q <= '0;
      snapshot_q <= '0;
    end else begin
      // Drop retired groups from the snapshot
      for (int m = 0; m < MSHRS; m++) begin
        snapshot_q[m] <= snapshot_q[m] & grp_live_i;
      end
      remaining_q <= remaining_next;
      blocked_q <= blocked_next;
      wait_group_q <= wait_group_next;

      if (count_valid_i) counted_q[count_idx_i] <= 1'b1;
      if (reserve_last) reserved_q <= reserved_q | reserve_pick;
      if (issue_load && issue_demand) demand_q[issue_idx] <= 1'b0;

      // Snapshot the groups older than this MSHR
      if (alloc_i) begin
        reserved_q[alloc_idx_i] <= 1'b0;
        counted_q[alloc_idx_i] <= 1'b0;
        snapshot_q[alloc_idx_i] <= grp_live_i;
        demand_q[alloc_idx_i] <= alloc_op_i.fetch[alloc_op_i.line];
        remaining_q[alloc_idx_i] <= alloc_op_i.fetch & ~(line_vec_t'(1) << alloc_op_i.line);
        blocked_q[alloc_idx_i] <= '0;
        wait_group_q[alloc_idx_i] <= '0;
      end
    end
  end

  // Count entries left to reserve and reserved entries not yet issued
  // A line sent back by its look-up returns its credit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q   <= '0;
      credit_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        credit_q[m] <= credit_q[m] + COUNT_W'(reserve_take && reserve_idx == MSHR_W'(m)) +
            COUNT_W'(result_wait && result_mshr == MSHR_W'(m)) -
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

  // Check handshakes, credits and look-ups
  `PLC_ASSERT(a_far_stable, far_rd_valid_o && !far_rd_ready_i |=> far_rd_valid_o && $stable
                            ({far_rd_o, far_rd_fwd_o, far_rd_wbb_o}))
  `PLC_ASSERT(a_far_reserved, far_fire |-> unissued_q != '0)
  `PLC_ASSERT(a_far_credit, unissued_q <= (FRB_IDX_W + 1)'(FRB_ENTRIES))
  `PLC_ASSERT(a_issue_reserved, issue_load |-> credit_q[issue_idx] != '0 && live_i[issue_idx])
  `PLC_ASSERT(a_reserve_one, $onehot0(reserve_pick))
  `PLC_ASSERT(a_credit_at_alloc, alloc_i |-> credit_q[alloc_idx_i] == '0)
  `PLC_ASSERT(a_alloc_free, alloc_i |-> !live_i[alloc_idx_i])
  `PLC_ASSERT(a_alloc_unblocked, alloc_i |-> blocked_q[alloc_idx_i] == '0)
  `PLC_ASSERT(a_queue_room, queue_push |-> queue_count_q < (QUEUE_W + 1)'(QUEUE_DEPTH) || far_fire)
  `PLC_ASSERT(a_one_push, !(result_push && issue_direct))
  `PLC_ASSERT(a_result_kind, !(fwd_wait_i && fwd_hit_i))
  // A record decided after the MSHR is never used, because it can only evict the MSHR's own
  // allocation
  `PLC_ASSERT(a_record_older, look_valid_q[LOOK_STAGES-1] && (fwd_wait_i || fwd_hit_i) |->
              snapshot_q[result_mshr][fwd_group_i])

endmodule
