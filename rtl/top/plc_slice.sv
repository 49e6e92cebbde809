// Cache slice top level

`include "plc_assert.svh"

module plc_slice
  import plc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,

    // Upstream AXI slave
    input logic [ID_W-1:0] s_axi_awid_i,
    input logic [ADDR_W-1:0] s_axi_awaddr_i,
    input logic [7:0] s_axi_awlen_i,
    input logic [2:0] s_axi_awsize_i,
    input logic [1:0] s_axi_awburst_i,
    input logic s_axi_awlock_i,
    input logic [3:0] s_axi_awcache_i,
    input logic [2:0] s_axi_awprot_i,
    input logic [USER_W-1:0] s_axi_awuser_i,
    input logic s_axi_awvalid_i,
    output logic s_axi_awready_o,
    input logic [DATA_W-1:0] s_axi_wdata_i,
    input logic [STRB_W-1:0] s_axi_wstrb_i,
    input logic s_axi_wlast_i,
    input logic s_axi_wvalid_i,
    output logic s_axi_wready_o,
    output logic [ID_W-1:0] s_axi_bid_o,
    output logic [1:0] s_axi_bresp_o,
    output logic s_axi_bvalid_o,
    input logic s_axi_bready_i,
    input logic [ID_W-1:0] s_axi_arid_i,
    input logic [ADDR_W-1:0] s_axi_araddr_i,
    input logic [7:0] s_axi_arlen_i,
    input logic [2:0] s_axi_arsize_i,
    input logic [1:0] s_axi_arburst_i,
    input logic s_axi_arlock_i,
    input logic [3:0] s_axi_arcache_i,
    input logic [2:0] s_axi_arprot_i,
    input logic [USER_W-1:0] s_axi_aruser_i,
    input logic s_axi_arvalid_i,
    output logic s_axi_arready_o,
    output logic [ID_W-1:0] s_axi_rid_o,
    output logic [DATA_W-1:0] s_axi_rdata_o,
    output logic [1:0] s_axi_rresp_o,
    output logic s_axi_rlast_o,
    output logic s_axi_rvalid_o,
    input logic s_axi_rready_i,

    // Near memory master
    output logic [NEAR_ID_W-1:0] m_near_awid_o,
    output logic [NEAR_AXI_ADDR_W-1:0] m_near_awaddr_o,
    output logic [7:0] m_near_awlen_o,
    output logic [2:0] m_near_awsize_o,
    output logic [1:0] m_near_awburst_o,
    output logic m_near_awvalid_o,
    input logic m_near_awready_i,
    output logic [DATA_W-1:0] m_near_wdata_o,
    output logic [STRB_W-1:0] m_near_wstrb_o,
    output logic m_near_wlast_o,
    output logic m_near_wvalid_o,
    input logic m_near_wready_i,
    input logic [NEAR_ID_W-1:0] m_near_bid_i,
    input logic [1:0] m_near_bresp_i,
    input logic m_near_bvalid_i,
    output logic m_near_bready_o,
    output logic [NEAR_ID_W-1:0] m_near_arid_o,
    output logic [NEAR_AXI_ADDR_W-1:0] m_near_araddr_o,
    output logic [7:0] m_near_arlen_o,
    output logic [2:0] m_near_arsize_o,
    output logic [1:0] m_near_arburst_o,
    output logic m_near_arvalid_o,
    input logic m_near_arready_i,
    input logic [NEAR_ID_W-1:0] m_near_rid_i,
    input logic [DATA_W-1:0] m_near_rdata_i,
    input logic [1:0] m_near_rresp_i,
    input logic m_near_rlast_i,
    input logic m_near_rvalid_i,
    output logic m_near_rready_o,

    // Far memory master
    output logic [FAR_ID_W-1:0] m_far_awid_o,
    output logic [ADDR_W-1:0] m_far_awaddr_o,
    output logic [7:0] m_far_awlen_o,
    output logic [2:0] m_far_awsize_o,
    output logic [1:0] m_far_awburst_o,
    output logic m_far_awvalid_o,
    input logic m_far_awready_i,
    output logic [DATA_W-1:0] m_far_wdata_o,
    output logic [STRB_W-1:0] m_far_wstrb_o,
    output logic m_far_wlast_o,
    output logic m_far_wvalid_o,
    input logic m_far_wready_i,
    input logic [FAR_ID_W-1:0] m_far_bid_i,
    input logic [1:0] m_far_bresp_i,
    input logic m_far_bvalid_i,
    output logic m_far_bready_o,
    output logic [FAR_ID_W-1:0] m_far_arid_o,
    output logic [ADDR_W-1:0] m_far_araddr_o,
    output logic [7:0] m_far_arlen_o,
    output logic [2:0] m_far_arsize_o,
    output logic [1:0] m_far_arburst_o,
    output logic m_far_arvalid_o,
    input logic m_far_arready_i,
    input logic [FAR_ID_W-1:0] m_far_rid_i,
    input logic [DATA_W-1:0] m_far_rdata_i,
    input logic [1:0] m_far_rresp_i,
    input logic m_far_rlast_i,
    input logic m_far_rvalid_i,
    output logic m_far_rready_o,

    // Registers
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic [APB_DATA_W-1:0] apb_pwdata_i,
    input logic [3:0] apb_pstrb_i,
    input logic [2:0] apb_pprot_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic apb_pready_o,
    output logic apb_pslverr_o,
    output logic irq_o,
    output logic trace_valid_o,
    output logic [TRACE_W-1:0] trace_o
);

  // Reset release
  logic rst_n;

  plc_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Front end and response wiring
  logic init_done;
  logic tag_init_done;
  logic pred_init_done;
  logic csr_req_valid;
  pipe_req_t csr_req;
  logic csr_req_ready;
  logic pipe_valid;
  pipe_req_t pipe_req;
  logic pipe_ready;
  logic rd_alloc_valid;
  logic [RBUF_IDX_W-1:0] rd_alloc_idx;
  logic [ID_W-1:0] rd_alloc_id;
  logic rd_alloc_err;
  logic [7:0] rd_alloc_len;
  logic rd_free_valid;
  logic [RBUF_IDX_W-1:0] rd_free_idx;
  logic wr_alloc_valid;
  logic [WDB_IDX_W-1:0] wr_alloc_idx;
  logic [ID_W-1:0] wr_alloc_id;
  logic wr_alloc_err;
  logic wr_drained;
  logic [WDB_IDX_W-1:0] wr_drained_idx;
  logic wr_free_valid;
  logic [WDB_IDX_W-1:0] wr_free_idx;
  logic wdb_rd_en;
  logic [WDB_IDX_W-1:0] wdb_rd_idx;
  logic [DATA_W-1:0] wdb_rd_data;
  logic [STRB_W-1:0] wdb_rd_strb;

  // Tag pipeline wiring
  logic [ADDR_W-1:0] maint_lo;
  logic [ADDR_W-1:0] maint_hi;
  logic hit_valid;
  near_req_t hit_req;
  logic hit_ready;
  logic hold_valid;
  hold_req_t hold_req;
  logic hold_ready;
  logic cam_query_valid;
  cam_query_t cam_query;
  cam_result_t cam_result;
  logic mshr_valid;
  mshr_alloc_t mshr_alloc;
  logic mshr_defer;
  logic mshr_ready;
  logic [MSHR_W-1:0] mshr_alloc_idx;
  logic place_valid;
  logic [MSHR_W-1:0] place_mshr;
  logic [SLOT_W-1:0] place_start;
  logic group_valid;
  victim_group_t group;
  logic group_ready;
  logic pred_lookup_valid;
  pred_key_t pred_lookup_key;
  logic pred_lookup_ready;
  logic pred_result_valid;
  pred_result_t pred_result;
  logic pred_update_valid;
  pred_update_t pred_update;
  logic pred_update_ready;
  logic vsel_req_valid;
  vsel_req_t vsel_req;
  logic vsel_result_valid;
  vsel_result_t vsel_result;
  logic bm_req_valid;
  bm_req_t bm_req;
  logic bm_result_valid;
  bm_result_t bm_result;
  pipe_events_t events;
  trace_t trace;
  logic dbg_valid;
  dbg_data_t dbg_data;
  logic maint_last;

  // Miss handling wiring
  logic hold_insert;
  logic [MSHR_W-1:0] hold_insert_mshr;
  logic hold_look_valid;
  logic [MSHR_W-1:0] hold_look_mshr;
  cam_query_t hold_look;
  logic hold_look_nb;
  logic hold_in_place;
  logic moved_valid;
  logic [MSHR_W-1:0] moved_mshr;
  logic moved_nb;
  logic [LINE_W-1:0] moved_line;
  logic hold_release;
  logic [MSHR_W-1:0] hold_release_mshr;
  logic [MSHRS-1:0] op_ready;
  logic chain_mshr_alloc;
  logic [MSHR_W-1:0] chain_mshr_idx;
  logic [SET_W-1:0] chain_mshr_set;
  logic [SET_W-1:0] chain_set;
  logic [MSHRS-1:0] chain_mshr_go;
  logic [MSHRS-1:0] chain_mshr_done;
  logic [GROUPS-1:0] grp_live;
  logic [GROUPS-1:0] grp_read;
  logic fwd_query_valid;
  logic [SB_ADDR_W-1:0] fwd_query_sb;
  logic [LINE_W-1:0] fwd_query_line;
  logic [GROUPS-1:0] fwd_query_mask;
  logic fwd_wait;
  logic fwd_hit;
  logic [WBB_IDX_W-1:0] fwd_wbb;
  logic [GROUP_W-1:0] fwd_group;
  logic [FRB_IDX_W:0] frb_free;
  logic far_rd_valid;
  far_rd_req_t far_rd;
  logic far_rd_fwd;
  logic [WBB_IDX_W-1:0] far_rd_wbb;
  logic far_rd_ready;
  logic far_fill_valid;
  far_fill_t far_fill;
  logic mov_valid;
  near_req_t mov_req;
  logic mov_ready;
  logic move_wr_en;
  logic [MOVE_IDX_W-1:0] move_wr_idx;
  logic [DATA_W-1:0] move_wr_data;
  logic move_rd_en;
  logic [MOVE_IDX_W-1:0] move_rd_idx;
  logic [DATA_W-1:0] move_rd_data;
  logic [MSHRS-1:0] mshr_busy;
  logic far_forward;
  logic held_valid;
  near_req_t held_req;
  logic held_ready;

  // Failed far read wiring
  logic repair_valid;
  repair_req_t repair_req;
  logic repair_ready;
  // One pulse per repair step decided, for the REPAIRS counter
  logic repair_done;
  logic [MSHR_W-1:0] repair_done_idx;
  line_vec_t repair_drop;
  line_vec_t [TAGS-1:0] group_drop;
  logic late_drop_valid;
  logic [GROUP_W-1:0] late_drop_group;
  logic [SB_ADDR_W-1:0] late_drop_sb;
  logic [LINE_W-1:0] late_drop_line;
  logic s4_fail_valid;
  fail_resp_t s4_fail;
  cam_query_t s4_query;
  logic s4_failed;
  logic s4_held;
  logic [MSHR_W-1:0] s4_held_mshr;
  logic full_valid;
  cam_query_t full_line;
  cam_query_t hold_check;
  logic hold_check_demand;
  logic hold_check_failed;
  logic hold_full_release;
  logic held_fail_valid;
  fail_resp_t held_fail;

  // Attached read wiring
  logic pass_valid;
  hold_req_t pass_req;
  logic pass_ready;
  logic pin_valid;
  logic [FRB_IDX_W-1:0] pin_idx;
  logic attach_rd_en;
  logic [FRB_IDX_W-1:0] attach_rd_idx;
  logic unpin_valid;
  logic [FRB_IDX_W-1:0] unpin_idx;
  logic copy_wr_en;
  logic [RBUF_IDX_W-1:0] copy_wr_idx;
  logic [DATA_W-1:0] copy_wr_data;
  logic attach_fail_valid;
  fail_resp_t attach_fail;

  // Write-back wiring
  logic [GROUP_W-1:0] group_idx;
  logic chain_grp_alloc;
  logic [GROUPS-1:0] chain_grp_go;
  logic [GROUPS-1:0] chain_grp_done;
  logic wbr_valid;
  near_req_t wbr_req;
  logic wbr_ready;
  logic wbb_wr_en;
  logic [WBB_IDX_W-1:0] wbb_wr_idx;
  logic [DATA_W-1:0] wbb_wr_data;
  logic far_wr_valid;
  far_wr_req_t far_wr;
  logic far_wr_ready;
  logic wbb_rd_en;
  logic [WBB_IDX_W-1:0] wbb_rd_idx;
  logic wbb_rd_fwd;
  logic [DATA_W-1:0] wbb_rd_data;
  logic [WBB_IDX_W-1:0] copy_wbb;
  logic copy_filled;
  logic far_b_valid;
  logic [WBB_IDX_W-1:0] far_b_idx;
  logic far_b_err;
  logic writeback;

  // Port scheduler wiring
  logic frb_rd_en;
  logic [FRB_IDX_W-1:0] frb_rd_idx;
  logic [DATA_W-1:0] frb_rd_data;
  logic rbuf_wr_en;
  logic [RBUF_IDX_W-1:0] rbuf_wr_idx;
  logic [DATA_W-1:0] rbuf_wr_data;
  logic rbuf_wr_err;
  logic wr_ack_valid;
  logic [WDB_IDX_W-1:0] wr_ack_idx;
  logic wr_ack_err;
  logic [1:0] raw_wait;
  err_event_t near_rd_err;
  err_event_t near_wr_err;
  err_event_t far_rd_err;
  err_event_t far_wr_err;
  logic [plc_regs_pkg::REG_NEAR_BATCH_LIMIT_W-1:0] near_batch_limit;
  logic [1:0] near_row_switch;

  // Open the upstream ports once both arrays are cleared
  assign init_done = tag_init_done && pred_init_done;

  assign trace_o   = trace;


  // Front end
  plc_front_end u_front_end (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axi_awid_i    (s_axi_awid_i),
      .s_axi_awaddr_i  (s_axi_awaddr_i),
      .s_axi_awlen_i   (s_axi_awlen_i),
      .s_axi_awsize_i  (s_axi_awsize_i),
      .s_axi_awburst_i (s_axi_awburst_i),
      .s_axi_awlock_i  (s_axi_awlock_i),
      .s_axi_awcache_i (s_axi_awcache_i),
      .s_axi_awprot_i  (s_axi_awprot_i),
      .s_axi_awuser_i  (s_axi_awuser_i),
      .s_axi_awvalid_i (s_axi_awvalid_i),
      .s_axi_awready_o (s_axi_awready_o),
      .s_axi_wdata_i   (s_axi_wdata_i),
      .s_axi_wstrb_i   (s_axi_wstrb_i),
      .s_axi_wlast_i   (s_axi_wlast_i),
      .s_axi_wvalid_i  (s_axi_wvalid_i),
      .s_axi_wready_o  (s_axi_wready_o),
      .s_axi_arid_i    (s_axi_arid_i),
      .s_axi_araddr_i  (s_axi_araddr_i),
      .s_axi_arlen_i   (s_axi_arlen_i),
      .s_axi_arsize_i  (s_axi_arsize_i),
      .s_axi_arburst_i (s_axi_arburst_i),
      .s_axi_arlock_i  (s_axi_arlock_i),
      .s_axi_arcache_i (s_axi_arcache_i),
      .s_axi_arprot_i  (s_axi_arprot_i),
      .s_axi_aruser_i  (s_axi_aruser_i),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (s_axi_arready_o),
      .init_done_i     (init_done),
      .repair_valid_i  (repair_valid),
      .repair_i        (repair_req),
      .repair_ready_o  (repair_ready),
      .csr_req_valid_i (csr_req_valid),
      .csr_req_i       (csr_req),
      .csr_req_ready_o (csr_req_ready),
      .pipe_valid_o    (pipe_valid),
      .pipe_req_o      (pipe_req),
      .pipe_ready_i    (pipe_ready),
      .rd_alloc_valid_o(rd_alloc_valid),
      .rd_alloc_idx_o  (rd_alloc_idx),
      .rd_alloc_id_o   (rd_alloc_id),
      .rd_alloc_err_o  (rd_alloc_err),
      .rd_alloc_len_o  (rd_alloc_len),
      .rd_free_valid_i (rd_free_valid),
      .rd_free_idx_i   (rd_free_idx),
      .wr_alloc_valid_o(wr_alloc_valid),
      .wr_alloc_idx_o  (wr_alloc_idx),
      .wr_alloc_id_o   (wr_alloc_id),
      .wr_alloc_err_o  (wr_alloc_err),
      .wr_drained_o    (wr_drained),
      .wr_drained_idx_o(wr_drained_idx),
      .wr_free_valid_i (wr_free_valid),
      .wr_free_idx_i   (wr_free_idx),
      .wdb_rd_en_i     (wdb_rd_en),
      .wdb_rd_idx_i    (wdb_rd_idx),
      .wdb_rd_data_o   (wdb_rd_data),
      .wdb_rd_strb_o   (wdb_rd_strb)
  );

  // Tag pipeline
  plc_tag_pipe u_tag_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .slice_id_i         (slice_id_i),
      .init_done_o        (tag_init_done),
      .pipe_valid_i       (pipe_valid),
      .pipe_req_i         (pipe_req),
      .pipe_ready_o       (pipe_ready),
      .maint_lo_i         (maint_lo),
      .maint_hi_i         (maint_hi),
      .near_valid_o       (hit_valid),
      .near_req_o         (hit_req),
      .near_ready_i       (hit_ready),
      .hold_valid_o       (hold_valid),
      .hold_req_o         (hold_req),
      .hold_ready_i       (hold_ready),
      .fail_valid_o       (s4_fail_valid),
      .fail_o             (s4_fail),
      .s4_query_o         (s4_query),
      .s4_failed_i        (s4_failed),
      .s4_held_o          (s4_held),
      .s4_held_mshr_o     (s4_held_mshr),
      .full_valid_o       (full_valid),
      .full_o             (full_line),
      .repair_done_o      (repair_done),
      .repair_done_idx_o  (repair_done_idx),
      .repair_drop_i      (repair_drop),
      .cam_query_valid_o  (cam_query_valid),
      .cam_query_o        (cam_query),
      .cam_result_i       (cam_result),
      .mshr_valid_o       (mshr_valid),
      .mshr_alloc_o       (mshr_alloc),
      .mshr_defer_o       (mshr_defer),
      .mshr_ready_i       (mshr_ready),
      .mshr_alloc_idx_i   (mshr_alloc_idx),
      .mshr_busy_i        (mshr_busy),
      .group_valid_o      (group_valid),
      .group_o            (group),
      .group_ready_i      (group_ready),
      .place_valid_o      (place_valid),
      .place_mshr_o       (place_mshr),
      .place_start_o      (place_start),
      .pred_lookup_valid_o(pred_lookup_valid),
      .pred_lookup_key_o  (pred_lookup_key),
      .pred_lookup_ready_i(pred_lookup_ready),
      .pred_result_valid_i(pred_result_valid),
      .pred_result_i      (pred_result),
      .pred_update_valid_o(pred_update_valid),
      .pred_update_o      (pred_update),
      .pred_update_ready_i(pred_update_ready),
      .vsel_valid_o       (vsel_req_valid),
      .vsel_req_o         (vsel_req),
      .vsel_valid_i       (vsel_result_valid),
      .vsel_result_i      (vsel_result),
      .bm_valid_o         (bm_req_valid),
      .bm_req_o           (bm_req),
      .bm_valid_i         (bm_result_valid),
      .bm_result_i        (bm_result),
      .events_o           (events),
      .trace_valid_o      (trace_valid_o),
      .trace_o            (trace),
      .dbg_valid_o        (dbg_valid),
      .dbg_data_o         (dbg_data),
      .maint_last_o       (maint_last)
  );

  // Victim selector
  plc_victim_sel u_victim_sel (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .vsel_valid_i (vsel_req_valid),
      .vsel_req_i   (vsel_req),
      .vsel_valid_o (vsel_result_valid),
      .vsel_result_o(vsel_result),
      .bm_valid_i   (bm_req_valid),
      .bm_req_i     (bm_req),
      .bm_valid_o   (bm_result_valid),
      .bm_result_o  (bm_result)
  );

  // Footprint predictor
  plc_predictor u_predictor (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .init_done_o   (pred_init_done),
      .lookup_valid_i(pred_lookup_valid),
      .lookup_key_i  (pred_lookup_key),
      .lookup_ready_o(pred_lookup_ready),
      .result_valid_o(pred_result_valid),
      .result_o      (pred_result),
      .update_valid_i(pred_update_valid),
      .update_i      (pred_update),
      .update_ready_o(pred_update_ready)
  );

  // Miss engine
  plc_miss_engine u_miss_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .mshr_valid_i       (mshr_valid),
      .mshr_alloc_i       (mshr_alloc),
      .mshr_defer_i       (mshr_defer),
      .mshr_ready_o       (mshr_ready),
      .mshr_alloc_idx_o   (mshr_alloc_idx),
      .place_valid_i      (place_valid),
      .place_mshr_i       (place_mshr),
      .place_start_i      (place_start),
      .cam_query_valid_i  (cam_query_valid),
      .cam_query_i        (cam_query),
      .cam_result_o       (cam_result),
      .hold_insert_i      (hold_insert),
      .hold_insert_mshr_i (hold_insert_mshr),
      .s4_take_i          (s4_held && pass_ready),
      .s4_take_mshr_i     (s4_held_mshr),
      .hold_look_valid_i  (hold_look_valid),
      .hold_look_mshr_i   (hold_look_mshr),
      .hold_look_i        (hold_look),
      .hold_look_nb_o     (hold_look_nb),
      .hold_in_place_o    (hold_in_place),
      .moved_valid_o      (moved_valid),
      .moved_mshr_o       (moved_mshr),
      .moved_nb_o         (moved_nb),
      .moved_line_o       (moved_line),
      .hold_release_i     (hold_release),
      .hold_release_mshr_i(hold_release_mshr),
      .hold_check_i       (hold_check),
      .hold_check_demand_i(hold_check_demand),
      .hold_check_failed_o(hold_check_failed),
      .hold_full_release_i(hold_full_release),
      .s4_query_i         (s4_query),
      .s4_failed_o        (s4_failed),
      .full_valid_i       (full_valid),
      .full_i             (full_line),
      .repair_valid_o     (repair_valid),
      .repair_o           (repair_req),
      .repair_ready_i     (repair_ready),
      .repair_done_i      (repair_done),
      .repair_done_idx_i  (repair_done_idx),
      .repair_idx_i       (repair_done_idx),
      .repair_drop_o      (repair_drop),
      .group_take_i       (chain_grp_alloc),
      .group_idx_i        (group_idx),
      .group_i            (group),
      .group_drop_o       (group_drop),
      .late_drop_valid_o  (late_drop_valid),
      .late_drop_group_o  (late_drop_group),
      .late_drop_sb_o     (late_drop_sb),
      .late_drop_line_o   (late_drop_line),
      .op_ready_o         (op_ready),
      .chain_mshr_alloc_o (chain_mshr_alloc),
      .chain_mshr_idx_o   (chain_mshr_idx),
      .chain_set_o        (chain_mshr_set),
      .chain_mshr_go_i    (chain_mshr_go),
      .chain_mshr_done_o  (chain_mshr_done),
      .grp_live_i         (grp_live),
      .grp_read_i         (grp_read),
      .fwd_query_valid_o  (fwd_query_valid),
      .fwd_query_sb_o     (fwd_query_sb),
      .fwd_query_line_o   (fwd_query_line),
      .fwd_query_mask_o   (fwd_query_mask),
      .fwd_wait_i         (fwd_wait),
      .fwd_hit_i          (fwd_hit),
      .fwd_wbb_i          (fwd_wbb),
      .fwd_group_i        (fwd_group),
      .frb_free_i         (frb_free),
      .far_rd_valid_o     (far_rd_valid),
      .far_rd_o           (far_rd),
      .far_rd_fwd_o       (far_rd_fwd),
      .far_rd_wbb_o       (far_rd_wbb),
      .far_rd_ready_i     (far_rd_ready),
      .far_fill_valid_i   (far_fill_valid),
      .far_fill_i         (far_fill),
      .near_valid_o       (mov_valid),
      .near_req_o         (mov_req),
      .near_ready_i       (mov_ready),
      .move_wr_en_i       (move_wr_en),
      .move_wr_idx_i      (move_wr_idx),
      .move_wr_data_i     (move_wr_data),
      .move_rd_en_i       (move_rd_en),
      .move_rd_idx_i      (move_rd_idx),
      .move_rd_data_o     (move_rd_data),
      .slice_id_i         (slice_id_i),
      .busy_o             (mshr_busy),
      .far_forward_o      (far_forward)
  );

  // Reads answered from the far read buffer
  plc_attach u_attach (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .hold_valid_i  (hold_valid),
      .hold_req_i    (hold_req),
      .hold_ready_o  (hold_ready),
      .pass_valid_o  (pass_valid),
      .pass_req_o    (pass_req),
      .pass_ready_i  (pass_ready),
      .alloc_i       (mshr_valid && mshr_ready),
      .alloc_idx_i   (mshr_alloc_idx),
      .alloc_op_i    (mshr_alloc),
      .busy_i        (mshr_busy),
      .fill_valid_i  (far_fill_valid),
      .fill_i        (far_fill),
      .pin_valid_o   (pin_valid),
      .pin_idx_o     (pin_idx),
      .unpin_valid_o (unpin_valid),
      .unpin_idx_o   (unpin_idx),
      .frb_busy_i    (frb_rd_en),
      .frb_busy_idx_i(frb_rd_idx),
      .frb_rd_en_o   (attach_rd_en),
      .frb_rd_idx_o  (attach_rd_idx),
      .frb_rd_data_i (frb_rd_data),
      .rbuf_busy_i   (rbuf_wr_en),
      .rbuf_wr_en_o  (copy_wr_en),
      .rbuf_wr_idx_o (copy_wr_idx),
      .rbuf_wr_data_o(copy_wr_data),
      .fail_valid_o  (attach_fail_valid),
      .fail_o        (attach_fail)
  );

  // Hold queue
  plc_hold_queue u_hold_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .hold_valid_i  (pass_valid),
      .hold_req_i    (pass_req),
      .hold_ready_o  (pass_ready),
      .op_ready_i    (op_ready),
      .place_valid_i (place_valid),
      .place_mshr_i  (place_mshr),
      .place_start_i (place_start),
      .insert_o      (hold_insert),
      .insert_mshr_o (hold_insert_mshr),
      .look_valid_o  (hold_look_valid),
      .look_mshr_o   (hold_look_mshr),
      .look_o        (hold_look),
      .look_nb_i     (hold_look_nb),
      .in_place_i    (hold_in_place),
      .moved_valid_i (moved_valid),
      .moved_mshr_i  (moved_mshr),
      .moved_nb_i    (moved_nb),
      .moved_line_i  (moved_line),
      .release_o     (hold_release),
      .release_mshr_o(hold_release_mshr),
      .check_o       (hold_check),
      .check_demand_o(hold_check_demand),
      .check_failed_i(hold_check_failed),
      .full_release_o(hold_full_release),
      .near_valid_o  (held_valid),
      .near_req_o    (held_req),
      .near_ready_i  (held_ready),
      .fail_valid_o  (held_fail_valid),
      .fail_o        (held_fail)
  );

  // Take the set from the group when a decision hands one, since a maintenance step has no MSHR
  assign chain_set = chain_grp_alloc ? group.set : chain_mshr_set;


  // Per-set chain
  plc_set_chain u_set_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .mshr_alloc_i(chain_mshr_alloc),
      .mshr_idx_i  (chain_mshr_idx),
      .grp_alloc_i (chain_grp_alloc),
      .grp_idx_i   (group_idx),
      .set_i       (chain_set),
      .mshr_done_i (chain_mshr_done),
      .grp_done_i  (chain_grp_done),
      .mshr_go_o   (chain_mshr_go),
      .grp_go_o    (chain_grp_go)
  );

  // Write-back engine
  plc_wb_engine u_wb_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .slice_id_i       (slice_id_i),
      .group_valid_i    (group_valid),
      .group_i          (group),
      .group_ready_o    (group_ready),
      .group_idx_o      (group_idx),
      .chain_grp_alloc_o(chain_grp_alloc),
      .chain_grp_go_i   (chain_grp_go),
      .chain_grp_done_o (chain_grp_done),
      .grp_live_o       (grp_live),
      .grp_read_o       (grp_read),
      .group_drop_i     (group_drop),
      .late_drop_valid_i(late_drop_valid),
      .late_drop_group_i(late_drop_group),
      .late_drop_sb_i   (late_drop_sb),
      .late_drop_line_i (late_drop_line),
      .fwd_query_valid_i(fwd_query_valid),
      .fwd_query_sb_i   (fwd_query_sb),
      .fwd_query_line_i (fwd_query_line),
      .fwd_query_mask_i (fwd_query_mask),
      .fwd_wait_o       (fwd_wait),
      .fwd_hit_o        (fwd_hit),
      .fwd_wbb_o        (fwd_wbb),
      .fwd_group_o      (fwd_group),
      .fwd_check_idx_i  (copy_wbb),
      .fwd_filled_o     (copy_filled),
      .near_valid_o     (wbr_valid),
      .near_req_o       (wbr_req),
      .near_ready_i     (wbr_ready),
      .wbb_wr_en_i      (wbb_wr_en),
      .wbb_wr_idx_i     (wbb_wr_idx),
      .wbb_wr_data_i    (wbb_wr_data),
      .far_wr_valid_o   (far_wr_valid),
      .far_wr_o         (far_wr),
      .far_wr_ready_i   (far_wr_ready),
      .wbb_rd_en_i      (wbb_rd_en),
      .wbb_rd_idx_i     (wbb_rd_idx),
      .wbb_rd_fwd_i     (wbb_rd_fwd),
      .wbb_rd_data_o    (wbb_rd_data),
      .far_b_valid_i    (far_b_valid),
      .far_b_idx_i      (far_b_idx),
      .far_b_err_i      (far_b_err),
      .writeback_o      (writeback)
  );

  // Near port
  plc_near_sched u_near_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .hit_valid_i     (hit_valid),
      .hit_req_i       (hit_req),
      .hit_ready_o     (hit_ready),
      .held_valid_i    (held_valid),
      .held_req_i      (held_req),
      .held_ready_o    (held_ready),
      .mov_valid_i     (mov_valid),
      .mov_req_i       (mov_req),
      .mov_ready_o     (mov_ready),
      .wbr_valid_i     (wbr_valid),
      .wbr_req_i       (wbr_req),
      .wbr_ready_o     (wbr_ready),
      .m_near_awid_o   (m_near_awid_o),
      .m_near_awaddr_o (m_near_awaddr_o),
      .m_near_awlen_o  (m_near_awlen_o),
      .m_near_awsize_o (m_near_awsize_o),
      .m_near_awburst_o(m_near_awburst_o),
      .m_near_awvalid_o(m_near_awvalid_o),
      .m_near_awready_i(m_near_awready_i),
      .m_near_wdata_o  (m_near_wdata_o),
      .m_near_wstrb_o  (m_near_wstrb_o),
      .m_near_wlast_o  (m_near_wlast_o),
      .m_near_wvalid_o (m_near_wvalid_o),
      .m_near_wready_i (m_near_wready_i),
      .m_near_bid_i    (m_near_bid_i),
      .m_near_bresp_i  (m_near_bresp_i),
      .m_near_bvalid_i (m_near_bvalid_i),
      .m_near_bready_o (m_near_bready_o),
      .m_near_arid_o   (m_near_arid_o),
      .m_near_araddr_o (m_near_araddr_o),
      .m_near_arlen_o  (m_near_arlen_o),
      .m_near_arsize_o (m_near_arsize_o),
      .m_near_arburst_o(m_near_arburst_o),
      .m_near_arvalid_o(m_near_arvalid_o),
      .m_near_arready_i(m_near_arready_i),
      .m_near_rid_i    (m_near_rid_i),
      .m_near_rdata_i  (m_near_rdata_i),
      .m_near_rresp_i  (m_near_rresp_i),
      .m_near_rlast_i  (m_near_rlast_i),
      .m_near_rvalid_i (m_near_rvalid_i),
      .m_near_rready_o (m_near_rready_o),
      .wdb_rd_en_o     (wdb_rd_en),
      .wdb_rd_idx_o    (wdb_rd_idx),
      .wdb_rd_data_i   (wdb_rd_data),
      .wdb_rd_strb_i   (wdb_rd_strb),
      .frb_rd_en_o     (frb_rd_en),
      .frb_rd_idx_o    (frb_rd_idx),
      .frb_rd_data_i   (frb_rd_data),
      .move_rd_en_o    (move_rd_en),
      .move_rd_idx_o   (move_rd_idx),
      .move_rd_data_i  (move_rd_data),
      .rbuf_wr_en_o    (rbuf_wr_en),
      .rbuf_wr_idx_o   (rbuf_wr_idx),
      .rbuf_wr_data_o  (rbuf_wr_data),
      .rbuf_wr_err_o   (rbuf_wr_err),
      .wbb_wr_en_o     (wbb_wr_en),
      .wbb_wr_idx_o    (wbb_wr_idx),
      .wbb_wr_data_o   (wbb_wr_data),
      .move_wr_en_o    (move_wr_en),
      .move_wr_idx_o   (move_wr_idx),
      .move_wr_data_o  (move_wr_data),
      .wr_ack_valid_o  (wr_ack_valid),
      .wr_ack_idx_o    (wr_ack_idx),
      .wr_ack_err_o    (wr_ack_err),
      .batch_limit_i   (near_batch_limit),
      .row_switch_o    (near_row_switch),
      .raw_wait_o      (raw_wait),
      .rd_err_o        (near_rd_err),
      .wr_err_o        (near_wr_err)
  );

  // Far port
  plc_far_sched u_far_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .m_far_awid_o   (m_far_awid_o),
      .m_far_awaddr_o (m_far_awaddr_o),
      .m_far_awlen_o  (m_far_awlen_o),
      .m_far_awsize_o (m_far_awsize_o),
      .m_far_awburst_o(m_far_awburst_o),
      .m_far_awvalid_o(m_far_awvalid_o),
      .m_far_awready_i(m_far_awready_i),
      .m_far_wdata_o  (m_far_wdata_o),
      .m_far_wstrb_o  (m_far_wstrb_o),
      .m_far_wlast_o  (m_far_wlast_o),
      .m_far_wvalid_o (m_far_wvalid_o),
      .m_far_wready_i (m_far_wready_i),
      .m_far_bid_i    (m_far_bid_i),
      .m_far_bresp_i  (m_far_bresp_i),
      .m_far_bvalid_i (m_far_bvalid_i),
      .m_far_bready_o (m_far_bready_o),
      .m_far_arid_o   (m_far_arid_o),
      .m_far_araddr_o (m_far_araddr_o),
      .m_far_arlen_o  (m_far_arlen_o),
      .m_far_arsize_o (m_far_arsize_o),
      .m_far_arburst_o(m_far_arburst_o),
      .m_far_arvalid_o(m_far_arvalid_o),
      .m_far_arready_i(m_far_arready_i),
      .m_far_rid_i    (m_far_rid_i),
      .m_far_rdata_i  (m_far_rdata_i),
      .m_far_rresp_i  (m_far_rresp_i),
      .m_far_rlast_i  (m_far_rlast_i),
      .m_far_rvalid_i (m_far_rvalid_i),
      .m_far_rready_o (m_far_rready_o),
      .rd_valid_i     (far_rd_valid),
      .rd_req_i       (far_rd),
      .rd_fwd_i       (far_rd_fwd),
      .rd_wbb_i       (far_rd_wbb),
      .rd_ready_o     (far_rd_ready),
      .frb_free_o     (frb_free),
      .fill_valid_o   (far_fill_valid),
      .fill_o         (far_fill),
      .frb_rd_en_i    (frb_rd_en),
      .frb_rd_idx_i   (frb_rd_idx),
      .frb_rd_data_o  (frb_rd_data),
      .pin_valid_i    (pin_valid),
      .pin_idx_i      (pin_idx),
      .unpin_valid_i  (unpin_valid),
      .unpin_idx_i    (unpin_idx),
      .attach_rd_en_i (attach_rd_en),
      .attach_rd_idx_i(attach_rd_idx),
      .wr_valid_i     (far_wr_valid),
      .wr_req_i       (far_wr),
      .wr_ready_o     (far_wr_ready),
      .wbb_rd_en_o    (wbb_rd_en),
      .wbb_rd_idx_o   (wbb_rd_idx),
      .wbb_rd_fwd_o   (wbb_rd_fwd),
      .wbb_rd_data_i  (wbb_rd_data),
      .fwd_wbb_o      (copy_wbb),
      .fwd_filled_i   (copy_filled),
      .b_valid_o      (far_b_valid),
      .b_idx_o        (far_b_idx),
      .b_err_o        (far_b_err),
      .rd_err_o       (far_rd_err),
      .wr_err_o       (far_wr_err)
  );

  // Upstream responses
  plc_resp_sched #(
      .FAIL_PORTS(3)
  ) u_resp_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axi_bid_o     (s_axi_bid_o),
      .s_axi_bresp_o   (s_axi_bresp_o),
      .s_axi_bvalid_o  (s_axi_bvalid_o),
      .s_axi_bready_i  (s_axi_bready_i),
      .s_axi_rid_o     (s_axi_rid_o),
      .s_axi_rdata_o   (s_axi_rdata_o),
      .s_axi_rresp_o   (s_axi_rresp_o),
      .s_axi_rlast_o   (s_axi_rlast_o),
      .s_axi_rvalid_o  (s_axi_rvalid_o),
      .s_axi_rready_i  (s_axi_rready_i),
      .rd_alloc_valid_i(rd_alloc_valid),
      .rd_alloc_idx_i  (rd_alloc_idx),
      .rd_alloc_id_i   (rd_alloc_id),
      .rd_alloc_err_i  (rd_alloc_err),
      .rd_alloc_len_i  (rd_alloc_len),
      .rd_free_valid_o (rd_free_valid),
      .rd_free_idx_o   (rd_free_idx),
      .wr_alloc_valid_i(wr_alloc_valid),
      .wr_alloc_idx_i  (wr_alloc_idx),
      .wr_alloc_id_i   (wr_alloc_id),
      .wr_alloc_err_i  (wr_alloc_err),
      .wr_drained_i    (wr_drained),
      .wr_drained_idx_i(wr_drained_idx),
      .wr_free_valid_o (wr_free_valid),
      .wr_free_idx_o   (wr_free_idx),
      .rbuf_wr_en_i    (rbuf_wr_en),
      .rbuf_wr_idx_i   (rbuf_wr_idx),
      .rbuf_wr_data_i  (rbuf_wr_data),
      .rbuf_wr_err_i   (rbuf_wr_err),
      .copy_wr_en_i    (copy_wr_en),
      .copy_wr_idx_i   (copy_wr_idx),
      .copy_wr_data_i  (copy_wr_data),
      .wr_ack_valid_i  (wr_ack_valid),
      .wr_ack_idx_i    (wr_ack_idx),
      .wr_ack_err_i    (wr_ack_err),
      .fail_valid_i    ({attach_fail_valid, held_fail_valid, s4_fail_valid}),
      .fail_i          ({attach_fail, held_fail, s4_fail})
  );

  // Registers
  plc_csr u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_pprot_i       (apb_pprot_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .irq_o             (irq_o),
      .csr_req_valid_o   (csr_req_valid),
      .csr_req_o         (csr_req),
      .csr_req_ready_i   (csr_req_ready),
      .maint_lo_o        (maint_lo),
      .maint_hi_o        (maint_hi),
      .maint_last_i      (maint_last),
      .grp_live_i        (grp_live),
      .events_i          (events),
      .writeback_i       (writeback),
      .far_forward_i     (far_forward),
      .raw_wait_i        (raw_wait),
      .near_rd_err_i     (near_rd_err),
      .near_wr_err_i     (near_wr_err),
      .far_rd_err_i      (far_rd_err),
      .far_wr_err_i      (far_wr_err),
      .dbg_valid_i       (dbg_valid),
      .dbg_data_i        (dbg_data),
      .near_batch_limit_o(near_batch_limit),
      .near_row_switch_i (near_row_switch),
      .repair_i          (repair_done)
  );

  // Checks
  `PLC_ASSERT(a_group_with_set, chain_grp_alloc && chain_mshr_alloc |-> group.set == chain_mshr_set)
  `PLC_ASSERT(a_trace_known, trace_valid_o |-> !$isunknown(trace_o))

endmodule
