// Slice cover points

`include "plc_assert.svh"

module plc_slice_cover
  import plc_pkg::*;
#(
    localparam int unsigned ITEMS  = MSHRS + GROUPS,
    localparam int unsigned ITEM_W = $clog2(ITEMS)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       rst_n,
    input logic                                       init_done,
    input logic                                       s_axi_rvalid_o,
    input logic                                       s_axi_rready_i,
    input logic                                       s_axi_bvalid_o,
    input logic                                       s_axi_bready_i,
    input logic        [RBUF_ENTRIES-1:0]             rbuf_free,
    input logic        [ WDB_ENTRIES-1:0]             wdb_free,
    input logic        [       MSHRS-1:0]             mshr_busy,
    input logic        [       MSHRS-1:0]             op_ready,
    input mshr_alloc_t [       MSHRS-1:0]             mshr_op,
    input logic        [       ITEMS-1:0]             chain_wait,
    input logic        [       ITEMS-1:0][ITEM_W-1:0] chain_pred,
    input logic                                       fwd_wait,
    input logic        [      GROUPS-1:0]             grp_live,
    input logic                                       group_valid,
    input logic                                       group_ready,
    input logic        [     GROUP_W-1:0]             group_idx,
    input logic                                       maint_group,
    input logic                                       flush_waiting,
    input logic        [      GROUPS-1:0]             flush_wait_mask,
    input logic        [HOLD_ENTRIES-1:0]             hold_valid,
    input logic        [     FRB_IDX_W:0]             frb_free,
    input logic        [ WBB_ENTRIES-1:0]             wbb_busy,
    input logic                                       move_free
);

  // MSHR without far reads chained behind a victim group
  logic group_wait;

  always_comb begin
    group_wait = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_busy[m] && !op_ready[m] && mshr_op[m].fetch == '0 && chain_wait[m] &&
          chain_pred[m] >= ITEM_W'(MSHRS)) begin
        group_wait = 1'b1;
      end
    end
  end

  `PLC_COVER(cp_handoff_mshr_waits_group, group_wait)
  `PLC_COVER(cp_handoff_far_read_waits_group, fwd_wait)

  // Mark the victim groups of decisions other than maintenance steps
  logic [GROUPS-1:0] miss_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_group_q <= '0;
    end else begin
      miss_group_q <= miss_group_q & grp_live;
      if (group_valid && group_ready) miss_group_q[group_idx] <= !maint_group;
    end
  end

  // Flush walk done, waiting for those groups
  `PLC_COVER(cp_maintenance_flush_waits_victims,
             flush_waiting && (flush_wait_mask & miss_group_q) != '0)

  // Full resources
  `PLC_COVER(cp_full_mshrs, &mshr_busy)
  `PLC_COVER(cp_full_victim_groups, &grp_live)
  `PLC_COVER(cp_full_hold_queue, &hold_valid)
  `PLC_COVER(cp_full_write_data_buffer, wdb_free == '0)
  `PLC_COVER(cp_full_response_buffer, rbuf_free == '0)
  `PLC_COVER(cp_full_far_read_buffer, frb_free == '0)
  `PLC_COVER(cp_full_write_back_buffer, &wbb_busy)
  `PLC_COVER(cp_full_move_buffer, !move_free)

  // Backpressure with misses outstanding
  `PLC_COVER(cp_backpressure_rready_low, s_axi_rvalid_o && !s_axi_rready_i && mshr_busy != '0)
  `PLC_COVER(cp_backpressure_bready_low, s_axi_bvalid_o && !s_axi_bready_i && mshr_busy != '0)

  // Reset during traffic and during the array walk
  // These sample the cycle before the reset, so they run without the reset disable.
  logic traffic;

  assign traffic = mshr_busy != '0 || rbuf_free != '1;

  cp_reset_during_traffic :
  cover property (@(posedge clk_i) (rst_ni && rst_n && traffic) ##1 !rst_ni);
  cp_reset_during_walk :
  cover property (@(posedge clk_i) (rst_ni && rst_n && !init_done) ##1 !rst_ni);

endmodule

bind plc_slice plc_slice_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rst_n(rst_n),
    .init_done(init_done),
    .s_axi_rvalid_o(s_axi_rvalid_o),
    .s_axi_rready_i(s_axi_rready_i),
    .s_axi_bvalid_o(s_axi_bvalid_o),
    .s_axi_bready_i(s_axi_bready_i),
    .rbuf_free(u_front_end.rbuf_free_q),
    .wdb_free(u_front_end.wdb_free_q),
    .mshr_busy(mshr_busy),
    .op_ready(op_ready),
    .mshr_op(u_miss_engine.op_q),
    .chain_wait(u_set_chain.wait_q),
    .chain_pred(u_set_chain.pred_q),
    .fwd_wait(fwd_wait),
    .grp_live(grp_live),
    .group_valid(group_valid),
    .group_ready(group_ready),
    .group_idx(group_idx),
    .maint_group(u_tag_pipe.dec_finish && u_tag_pipe.dec_req.kind == REQ_MAINT),
    .flush_waiting(u_csr.busy_q && u_csr.walk_flush_q && u_csr.last_seen_q && !u_csr.capture_live),
    .flush_wait_mask(u_csr.wait_mask_q),
    .hold_valid(u_hold_queue.valid_q),
    .frb_free(frb_free),
    .wbb_busy(u_wb_engine.wbb_busy_q),
    .move_free(u_miss_engine.u_near.any_free)
);
