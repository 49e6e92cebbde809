// Per-set chain

`include "plc_assert.svh"

module plc_set_chain
  import plc_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               mshr_alloc_i,
    input  logic [ MSHR_W-1:0] mshr_idx_i,
    input  logic               grp_alloc_i,
    input  logic [GROUP_W-1:0] grp_idx_i,
    input  logic [  SET_W-1:0] set_i,
    input  logic [  MSHRS-1:0] mshr_done_i,
    input  logic [ GROUPS-1:0] grp_done_i,
    output logic [  MSHRS-1:0] mshr_go_o,
    output logic [ GROUPS-1:0] grp_go_o
);

  // Items 0 to MSHRS-1 are MSHRs, the rest victim groups
  localparam int unsigned ITEMS = MSHRS + GROUPS;
  localparam int unsigned ITEM_W = $clog2(ITEMS);

  logic [ITEMS-1:0] live_q;
  logic [ITEMS-1:0] tail_q;
  logic [ITEMS-1:0] wait_q;
  logic [ITEMS-1:0][ITEM_W-1:0] pred_q;
  logic [ITEMS-1:0][SET_W-1:0] set_q;
  logic [ITEMS-1:0] done;

  assign done = {grp_done_i, mshr_done_i};

  // Find the youngest live item of the set
  logic tail_found;
  logic [ITEM_W-1:0] tail_idx;

  always_comb begin
    tail_found = 1'b0;
    tail_idx   = '0;
    for (int i = 0; i < ITEMS; i++) begin
      if (live_q[i] && tail_q[i] && set_q[i] == set_i) begin
        tail_found = 1'b1;
        tail_idx |= ITEM_W'(i);
      end
    end
  end

  // Chain each new item behind the one ahead of it
  logic [ITEM_W-1:0] grp_item;
  logic [ITEM_W-1:0] mshr_item;
  logic grp_waits;
  logic mshr_waits;
  logic [ITEM_W-1:0] mshr_pred;

  assign grp_item   = ITEM_W'(MSHRS) + ITEM_W'(grp_idx_i);
  assign mshr_item  = ITEM_W'(mshr_idx_i);
  assign grp_waits  = tail_found && !done[tail_idx];
  assign mshr_waits = grp_alloc_i || grp_waits;
  assign mshr_pred  = grp_alloc_i ? grp_item : tail_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      tail_q <= '0;
      wait_q <= '0;
    end else begin
      for (int i = 0; i < ITEMS; i++) begin
        if (done[i]) live_q[i] <= 1'b0;
        if (wait_q[i] && done[pred_q[i]]) wait_q[i] <= 1'b0;
      end
      if (grp_alloc_i || mshr_alloc_i) begin
        if (tail_found) tail_q[tail_idx] <= 1'b0;
      end
      if (grp_alloc_i) begin
        live_q[grp_item] <= 1'b1;
        tail_q[grp_item] <= !mshr_alloc_i;
        wait_q[grp_item] <= grp_waits;
      end
      if (mshr_alloc_i) begin
        live_q[mshr_item] <= 1'b1;
        tail_q[mshr_item] <= 1'b1;
        wait_q[mshr_item] <= mshr_waits;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grp_alloc_i) begin
      set_q[grp_item]  <= set_i;
      pred_q[grp_item] <= tail_idx;
    end
    if (mshr_alloc_i) begin
      set_q[mshr_item]  <= set_i;
      pred_q[mshr_item] <= mshr_pred;
    end
  end

  assign mshr_go_o = live_q[MSHRS-1:0] & ~wait_q[MSHRS-1:0];
  assign grp_go_o  = live_q[ITEMS-1:MSHRS] & ~wait_q[ITEMS-1:MSHRS];

  // Check allocation and completion
  `PLC_ASSERT(a_mshr_alloc_free, mshr_alloc_i |-> !live_q[mshr_item])
  `PLC_ASSERT(a_grp_alloc_free, grp_alloc_i |-> !live_q[grp_item])
  `PLC_ASSERT(a_done_live, (done & ~live_q) == '0)
  `PLC_ASSERT(a_done_after_go, (done & wait_q) == '0)
  `PLC_ASSERT(a_same_cycle_set, !(grp_alloc_i && mshr_alloc_i) || grp_item != mshr_item)

endmodule
