// Near port scheduler

`include "plc_assert.svh"

module plc_near_sched
  import plc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Producers
    input  logic      hit_valid_i,
    input  near_req_t hit_req_i,
    output logic      hit_ready_o,
    input  logic      held_valid_i,
    input  near_req_t held_req_i,
    output logic      held_ready_o,
    input  logic      mov_valid_i,
    input  near_req_t mov_req_i,
    output logic      mov_ready_o,
    input  logic      wbr_valid_i,
    input  near_req_t wbr_req_i,
    output logic      wbr_ready_o,

    // Near AXI master
    output logic [      NEAR_ID_W-1:0] m_near_awid_o,
    output logic [NEAR_AXI_ADDR_W-1:0] m_near_awaddr_o,
    output logic [                7:0] m_near_awlen_o,
    output logic [                2:0] m_near_awsize_o,
    output logic [                1:0] m_near_awburst_o,
    output logic                       m_near_awvalid_o,
    input  logic                       m_near_awready_i,
    output logic [         DATA_W-1:0] m_near_wdata_o,
    output logic [         STRB_W-1:0] m_near_wstrb_o,
    output logic                       m_near_wlast_o,
    output logic                       m_near_wvalid_o,
    input  logic                       m_near_wready_i,
    // ID bits above the table index and RLAST are only checked by assertions
    // verilator lint_off UNUSEDSIGNAL
    input  logic [      NEAR_ID_W-1:0] m_near_bid_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [                1:0] m_near_bresp_i,
    input  logic                       m_near_bvalid_i,
    output logic                       m_near_bready_o,
    output logic [      NEAR_ID_W-1:0] m_near_arid_o,
    output logic [NEAR_AXI_ADDR_W-1:0] m_near_araddr_o,
    output logic [                7:0] m_near_arlen_o,
    output logic [                2:0] m_near_arsize_o,
    output logic [                1:0] m_near_arburst_o,
    output logic                       m_near_arvalid_o,
    input  logic                       m_near_arready_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [      NEAR_ID_W-1:0] m_near_rid_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [         DATA_W-1:0] m_near_rdata_i,
    input  logic [                1:0] m_near_rresp_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                       m_near_rlast_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       m_near_rvalid_i,
    output logic                       m_near_rready_o,

    // Write data sources
    output logic                  wdb_rd_en_o,
    output logic [ WDB_IDX_W-1:0] wdb_rd_idx_o,
    input  logic [    DATA_W-1:0] wdb_rd_data_i,
    input  logic [    STRB_W-1:0] wdb_rd_strb_i,
    output logic                  frb_rd_en_o,
    output logic [ FRB_IDX_W-1:0] frb_rd_idx_o,
    input  logic [    DATA_W-1:0] frb_rd_data_i,
    output logic                  move_rd_en_o,
    output logic [MOVE_IDX_W-1:0] move_rd_idx_o,
    input  logic [    DATA_W-1:0] move_rd_data_i,

    // Read data destinations
    output logic                  rbuf_wr_en_o,
    output logic [RBUF_IDX_W-1:0] rbuf_wr_idx_o,
    output logic [    DATA_W-1:0] rbuf_wr_data_o,
    output logic                  rbuf_wr_err_o,
    output logic                  wbb_wr_en_o,
    output logic [ WBB_IDX_W-1:0] wbb_wr_idx_o,
    output logic [    DATA_W-1:0] wbb_wr_data_o,
    output logic                  move_wr_en_o,
    output logic [MOVE_IDX_W-1:0] move_wr_idx_o,
    output logic [    DATA_W-1:0] move_wr_data_o,

    // Upstream write acknowledgement
    output logic                 wr_ack_valid_o,
    output logic [WDB_IDX_W-1:0] wr_ack_idx_o,
    output logic                 wr_ack_err_o,

    // Row batching
    input  logic [7:0] batch_limit_i,
    output logic [1:0] row_switch_o,

    output logic [1:0] raw_wait_o,
    output err_event_t rd_err_o,
    output err_event_t wr_err_o
);

  localparam int unsigned PRODUCERS = 4;
  localparam int unsigned PRODUCER_W = $clog2(PRODUCERS);
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned RD_ID_W = $clog2(NEAR_RD_MAX);
  localparam int unsigned WR_ID_W = $clog2(NEAR_WR_MAX);
  localparam int unsigned WDATA_DEPTH = 3;
  localparam int unsigned WDATA_IDX_W = $clog2(WDATA_DEPTH);

  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [SLOT_W-1:0] slot;
    near_buf_e buffer;
    logic [BUF_IDX_W-1:0] index;
  } track_t;

  function automatic logic [NEAR_AXI_ADDR_W-1:0] near_addr(input logic [SET_W-1:0] set,
                                                           input logic [SLOT_W-1:0] slot);
    return NEAR_AXI_ADDR_W'({set, slot, OFFSET_W'(0)});
  endfunction

  // Response ports open one cycle after reset
  logic resp_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) resp_ready_q <= 1'b0;
    else resp_ready_q <= 1'b1;
  end

  assign m_near_rready_o = resp_ready_q;
  assign m_near_bready_o = resp_ready_q;

  // Round-robin producer choice, two grants per cycle
  // The first grant is the older operation when both inputs touch one slot.
  logic [PRODUCERS-1:0] in_valid;
  near_req_t [PRODUCERS-1:0] in_req;
  logic [PRODUCER_W-1:0] rr_q;
  logic [PRODUCER_W-1:0] grant_idx, second_idx;
  logic in_any, in_two;
  logic accept, accept_second;
  logic [PRODUCERS-1:0] in_ready;
  near_req_t in_sel, in_second;

  assign in_valid = {wbr_valid_i, mov_valid_i, held_valid_i, hit_valid_i};
  assign in_req   = {wbr_req_i, mov_req_i, held_req_i, hit_req_i};

  always_comb begin
    in_any = 1'b0;
    in_two = 1'b0;
    grant_idx = rr_q;
    second_idx = rr_q;
    for (int k = 0; k < PRODUCERS; k++) begin
      logic [PRODUCER_W-1:0] candidate;
      candidate = rr_q + PRODUCER_W'(k);
      if (in_valid[candidate] && in_any && !in_two) begin
        in_two = 1'b1;
        second_idx = candidate;
      end
      if (in_valid[candidate] && !in_any) begin
        in_any = 1'b1;
        grant_idx = candidate;
      end
    end
  end

  assign in_sel = in_req[grant_idx];
  assign in_second = in_req[second_idx];

  always_comb begin
    in_ready = '0;
    if (accept) in_ready[grant_idx] = 1'b1;
    if (accept_second) in_ready[second_idx] = 1'b1;
  end

  assign hit_ready_o  = in_ready[0];
  assign held_ready_o = in_ready[1];
  assign mov_ready_o  = in_ready[2];
  assign wbr_ready_o  = in_ready[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rr_q <= '0;
    else if (accept_second) rr_q <= second_idx + 1'b1;
    else if (accept) rr_q <= grant_idx + 1'b1;
  end

  // Hold waiting operations, bypassed when empty
  // An entry may pass older entries, but never one that touches its own slot. Only the
  // first input can bypass, and the second input always takes the second free entry so
  // that its write enables do not wait for the issue decision.
  logic [QUEUE_DEPTH-1:0] q_valid_q;
  logic [QUEUE_DEPTH-1:0] q_write_q;
  track_t [QUEUE_DEPTH-1:0] q_track_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_dep_q;
  logic q_empty;
  logic [QUEUE_IDX_W-1:0] free_idx, second_free_idx;
  logic free_one, free_two;
  logic [QUEUE_DEPTH-1:0] same_slot, second_same_slot;
  logic pair_same_slot;
  logic [QUEUE_DEPTH-1:0] leave;
  logic push, push_second;
  logic issue_rd, issue_wr;
  logic bypass_rd, bypass_wr;
  track_t in_track, second_track;
  track_t cand_rd, cand_wr;

  assign q_empty = q_valid_q == '0;
  assign accept = in_any && free_one;
  assign accept_second = in_two && free_two;

  always_comb begin
    free_idx = '0;
    second_free_idx = '0;
    free_one = 1'b0;
    free_two = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (!q_valid_q[e] && free_one && !free_two) begin
        free_two = 1'b1;
        second_free_idx = QUEUE_IDX_W'(e);
      end
      if (!q_valid_q[e] && !free_one) begin
        free_one = 1'b1;
        free_idx = QUEUE_IDX_W'(e);
      end
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      same_slot[e] = q_valid_q[e] && q_track_q[e].set == in_sel.set &&
          q_track_q[e].slot == in_sel.slot;
      second_same_slot[e] = q_valid_q[e] && q_track_q[e].set == in_second.set &&
          q_track_q[e].slot == in_second.slot;
    end
  end

  assign pair_same_slot = in_sel.set == in_second.set && in_sel.slot == in_second.slot;

  // Outstanding read and write tables
  logic [NEAR_RD_MAX-1:0] rd_busy_q;
  track_t rd_track_q[NEAR_RD_MAX];
  logic [NEAR_WR_MAX-1:0] wr_busy_q;
  track_t wr_track_q[NEAR_WR_MAX];
  logic [RD_ID_W-1:0] rd_pick_q;
  logic rd_pick_ok_q;
  logic [WR_ID_W-1:0] wr_pick_q;
  logic wr_pick_ok_q;

  // Compare both inputs and every waiting operation with everything in flight
  logic in_rd_conflict, in_wr_conflict;
  logic second_wr_conflict;
  logic [QUEUE_DEPTH-1:0] rd_conflict, wr_conflict;
  logic [QUEUE_DEPTH-1:0] rd_ready, wr_ready;

  always_comb begin
    in_rd_conflict = 1'b0;
    in_wr_conflict = 1'b0;
    second_wr_conflict = 1'b0;
    rd_conflict = '0;
    wr_conflict = '0;
    for (int i = 0; i < NEAR_RD_MAX; i++) begin
      if (rd_busy_q[i] && rd_track_q[i].set == in_sel.set && rd_track_q[i].slot == in_sel.slot) begin
        in_rd_conflict = 1'b1;
      end
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (rd_busy_q[i] && rd_track_q[i].set == q_track_q[e].set &&
            rd_track_q[i].slot == q_track_q[e].slot) begin
          rd_conflict[e] = 1'b1;
        end
      end
    end
    for (int i = 0; i < NEAR_WR_MAX; i++) begin
      if (wr_busy_q[i] && wr_track_q[i].set == in_sel.set && wr_track_q[i].slot == in_sel.slot) begin
        in_wr_conflict = 1'b1;
      end
      if (wr_busy_q[i] && wr_track_q[i].set == in_second.set &&
          wr_track_q[i].slot == in_second.slot) begin
        second_wr_conflict = 1'b1;
      end
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (wr_busy_q[i] && wr_track_q[i].set == q_track_q[e].set &&
            wr_track_q[i].slot == q_track_q[e].slot) begin
          wr_conflict[e] = 1'b1;
        end
      end
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      rd_ready[e] = q_valid_q[e] && !q_write_q[e] && q_dep_q[e] == '0 && !wr_conflict[e];
      wr_ready[e] = q_valid_q[e] && q_write_q[e] && q_dep_q[e] == '0 && !wr_conflict[e] &&
          !rd_conflict[e];
    end
  end

  // Mark the entries in the row each channel last issued to
  logic [SET_W-1:0] rd_row_q, wr_row_q;
  logic rd_row_ok_q, wr_row_ok_q;
  logic [7:0] rd_run_q, wr_run_q;
  logic [QUEUE_DEPTH-1:0] rd_in_row, wr_in_row;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      rd_in_row[e] = rd_row_ok_q && q_track_q[e].set == rd_row_q;
      wr_in_row[e] = wr_row_ok_q && q_track_q[e].set == wr_row_q;
    end
  end

  // Choose the pool to pick from
  // A limit of 0 or 1 turns batching off. Otherwise the open row is kept until it has
  // no ready entry, or until the run reaches the limit while another row has one.
  logic batching;
  logic [QUEUE_DEPTH-1:0] rd_row_pool, wr_row_pool;
  logic [QUEUE_DEPTH-1:0] rd_alt_pool, wr_alt_pool;
  logic rd_run_full, wr_run_full;
  logic rd_use_row, wr_use_row;

  assign batching = batch_limit_i > 8'd1;
  assign rd_run_full = batching && rd_run_q >= batch_limit_i;
  assign wr_run_full = batching && wr_run_q >= batch_limit_i;
  assign rd_row_pool = rd_ready & rd_in_row;
  assign wr_row_pool = wr_ready & wr_in_row;
  assign rd_alt_pool = batching ? rd_ready & ~rd_in_row : rd_ready;
  assign wr_alt_pool = batching ? wr_ready & ~wr_in_row : wr_ready;
  assign rd_use_row = batching && rd_row_pool != '0 && !(rd_run_full && rd_alt_pool != '0);
  assign wr_use_row = batching && wr_row_pool != '0 && !(wr_run_full && wr_alt_pool != '0);

  // Pick the oldest entry of each pool
  // Both pools are searched in parallel so that the pool choice only steers a final mux.
  logic [QUEUE_DEPTH-1:0] rd_row_oldest, wr_row_oldest;
  logic [QUEUE_DEPTH-1:0] rd_alt_oldest, wr_alt_oldest;
  logic [QUEUE_DEPTH-1:0] rd_oldest, wr_oldest;
  logic [QUEUE_IDX_W-1:0] rd_entry, wr_entry;

  always_comb begin
    rd_entry = '0;
    wr_entry = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      rd_row_oldest[e] = rd_row_pool[e] && (rd_row_pool & q_older_q[e]) == '0;
      wr_row_oldest[e] = wr_row_pool[e] && (wr_row_pool & q_older_q[e]) == '0;
      rd_alt_oldest[e] = rd_alt_pool[e] && (rd_alt_pool & q_older_q[e]) == '0;
      wr_alt_oldest[e] = wr_alt_pool[e] && (wr_alt_pool & q_older_q[e]) == '0;
    end
    rd_oldest = rd_use_row ? rd_row_oldest : rd_alt_oldest;
    wr_oldest = wr_use_row ? wr_row_oldest : wr_alt_oldest;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (rd_oldest[e]) rd_entry |= QUEUE_IDX_W'(e);
      if (wr_oldest[e]) wr_entry |= QUEUE_IDX_W'(e);
    end
  end

  // Issue at most one read and one write per cycle
  logic ar_valid_q, aw_valid_q;
  logic ar_free, aw_free;
  logic [WDATA_IDX_W:0] wdata_used;
  logic wdata_space;

  assign ar_free = !ar_valid_q || m_near_arready_i;
  assign aw_free = !aw_valid_q || m_near_awready_i;
  assign wdata_space = wdata_used < (WDATA_IDX_W + 1)'(WDATA_DEPTH);

  assign bypass_rd = q_empty && accept && !in_sel.write && !in_wr_conflict;
  assign bypass_wr = q_empty && accept && in_sel.write && !in_wr_conflict && !in_rd_conflict;
  assign issue_rd = (bypass_rd || (|rd_ready)) && rd_pick_ok_q && ar_free;
  assign issue_wr = (bypass_wr || (|wr_ready)) && wr_pick_ok_q && aw_free && wdata_space;
  assign in_track = '{in_sel.set, in_sel.slot, in_sel.buffer, in_sel.index};
  assign second_track = '{in_second.set, in_second.slot, in_second.buffer, in_second.index};
  assign cand_rd = q_empty ? in_track : q_track_q[rd_entry];
  assign cand_wr = q_empty ? in_track : q_track_q[wr_entry];
  assign push = accept && !(bypass_rd && issue_rd) && !(bypass_wr && issue_wr);
  assign push_second = accept_second;

  always_comb begin
    leave = '0;
    if (issue_rd && !q_empty) leave[rd_entry] = 1'b1;
    if (issue_wr && !q_empty) leave[wr_entry] = 1'b1;
  end

  // Track the open row and the run length of each channel
  logic rd_same_row, wr_same_row;
  logic [1:0] row_switch_q;

  assign rd_same_row = q_empty ? rd_row_ok_q && in_sel.set == rd_row_q :
      (rd_oldest & rd_in_row) != '0;
  assign wr_same_row = q_empty ? wr_row_ok_q && in_sel.set == wr_row_q :
      (wr_oldest & wr_in_row) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q <= '0;
      rd_row_ok_q <= 1'b0;
      rd_run_q <= '0;
      wr_row_q <= '0;
      wr_row_ok_q <= 1'b0;
      wr_run_q <= '0;
      row_switch_q <= '0;
    end else begin
      if (issue_rd) begin
        rd_row_q <= cand_rd.set;
        rd_row_ok_q <= 1'b1;
        rd_run_q <= !rd_same_row ? 8'd1 : rd_run_q == '1 ? rd_run_q : rd_run_q + 8'd1;
      end
      if (issue_wr) begin
        wr_row_q <= cand_wr.set;
        wr_row_ok_q <= 1'b1;
        wr_run_q <= !wr_same_row ? 8'd1 : wr_run_q == '1 ? wr_run_q : wr_run_q + 8'd1;
      end
      row_switch_q <= {
        issue_wr && wr_row_ok_q && !wr_same_row, issue_rd && rd_row_ok_q && !rd_same_row
      };
    end
  end

  assign row_switch_o = row_switch_q;

  // Order the second input behind the first when both are queued
  logic [QUEUE_DEPTH-1:0] first_entry;
  logic [QUEUE_DEPTH-1:0] second_older, second_dep;

  assign first_entry  = push ? QUEUE_DEPTH'(1) << free_idx : '0;
  assign second_older = q_valid_q | first_entry;
  assign second_dep   = (second_same_slot & ~leave) | (pair_same_slot ? first_entry : '0);

  // Update entries, ages and slot order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= '0;
      q_older_q <= '0;
      q_dep_q   <= '0;
    end else begin
      q_valid_q <= q_valid_q & ~leave;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        q_dep_q[e] <= q_dep_q[e] & ~leave;
      end
      if (push) begin
        q_valid_q[free_idx] <= 1'b1;
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          q_older_q[e][free_idx] <= 1'b0;
          q_dep_q[e][free_idx]   <= 1'b0;
        end
      end
      if (push_second) begin
        q_valid_q[second_free_idx] <= 1'b1;
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          q_older_q[e][second_free_idx] <= 1'b0;
          q_dep_q[e][second_free_idx]   <= 1'b0;
        end
      end
      if (push) begin
        q_older_q[free_idx] <= q_valid_q;
        q_dep_q[free_idx]   <= same_slot & ~leave;
      end
      if (push_second) begin
        q_older_q[second_free_idx] <= second_older;
        q_dep_q[second_free_idx]   <= second_dep;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      q_write_q[free_idx] <= in_sel.write;
      q_track_q[free_idx] <= in_track;
    end
    if (push_second) begin
      q_write_q[second_free_idx] <= in_second.write;
      q_track_q[second_free_idx] <= second_track;
    end
  end

  // Pick the next free IDs
  logic [NEAR_RD_MAX-1:0] rd_free_keep, rd_free_take;
  logic [NEAR_WR_MAX-1:0] wr_free_keep, wr_free_take;
  logic [RD_ID_W-1:0] rd_keep_id, rd_take_id;
  logic [WR_ID_W-1:0] wr_keep_id, wr_take_id;
  logic rd_keep_ok, rd_take_ok, wr_keep_ok, wr_take_ok;

  assign rd_free_keep = ~rd_busy_q;
  assign rd_free_take = rd_free_keep & ~(NEAR_RD_MAX'(1) << rd_pick_q);
  assign wr_free_keep = ~wr_busy_q;
  assign wr_free_take = wr_free_keep & ~(NEAR_WR_MAX'(1) << wr_pick_q);

  always_comb begin
    rd_keep_ok = 1'b0;
    rd_take_ok = 1'b0;
    rd_keep_id = '0;
    rd_take_id = '0;
    for (int i = NEAR_RD_MAX - 1; i >= 0; i--) begin
      if (rd_free_keep[i]) begin
        rd_keep_ok = 1'b1;
        rd_keep_id = RD_ID_W'(i);
      end
      if (rd_free_take[i]) begin
        rd_take_ok = 1'b1;
        rd_take_id = RD_ID_W'(i);
      end
    end
  end

  always_comb begin
    wr_keep_ok = 1'b0;
    wr_take_ok = 1'b0;
    wr_keep_id = '0;
    wr_take_id = '0;
    for (int i = NEAR_WR_MAX - 1; i >= 0; i--) begin
      if (wr_free_keep[i]) begin
        wr_keep_ok = 1'b1;
        wr_keep_id = WR_ID_W'(i);
      end
      if (wr_free_take[i]) begin
        wr_take_ok = 1'b1;
        wr_take_id = WR_ID_W'(i);
      end
    end
  end

  // Responses
  logic [RD_ID_W-1:0] r_id;
  logic [WR_ID_W-1:0] b_id;
  logic r_take, b_take;
  track_t r_track, b_track;
  logic r_err, b_err;

  assign r_id = m_near_rid_i[RD_ID_W-1:0];
  assign b_id = m_near_bid_i[WR_ID_W-1:0];
  assign r_take = m_near_rvalid_i && resp_ready_q;
  assign b_take = m_near_bvalid_i && resp_ready_q;
  assign r_track = rd_track_q[r_id];
  assign b_track = wr_track_q[b_id];
  assign r_err = m_near_rresp_i inside {2'b10, 2'b11};
  assign b_err = m_near_bresp_i inside {2'b10, 2'b11};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      wr_busy_q <= '0;
      rd_pick_q <= '0;
      rd_pick_ok_q <= 1'b0;
      wr_pick_q <= '0;
      wr_pick_ok_q <= 1'b0;
    end else begin
      rd_pick_q <= issue_rd ? rd_take_id : rd_keep_id;
      rd_pick_ok_q <= issue_rd ? rd_take_ok : rd_keep_ok;
      wr_pick_q <= issue_wr ? wr_take_id : wr_keep_id;
      wr_pick_ok_q <= issue_wr ? wr_take_ok : wr_keep_ok;
      for (int i = 0; i < NEAR_RD_MAX; i++) begin
        if (issue_rd && rd_pick_q == RD_ID_W'(i)) rd_busy_q[i] <= 1'b1;
        else if (r_take && r_id == RD_ID_W'(i)) rd_busy_q[i] <= 1'b0;
      end
      for (int i = 0; i < NEAR_WR_MAX; i++) begin
        if (issue_wr && wr_pick_q == WR_ID_W'(i)) wr_busy_q[i] <= 1'b1;
        else if (b_take && b_id == WR_ID_W'(i)) wr_busy_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_rd) rd_track_q[rd_pick_q] <= cand_rd;
    if (issue_wr) wr_track_q[wr_pick_q] <= cand_wr;
  end

  // Address channels
  logic [RD_ID_W-1:0] ar_id_q;
  logic [WR_ID_W-1:0] aw_id_q;
  logic [NEAR_AXI_ADDR_W-1:0] ar_addr_q, aw_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
    end else begin
      if (issue_rd) ar_valid_q <= 1'b1;
      else if (m_near_arready_i) ar_valid_q <= 1'b0;
      if (issue_wr) aw_valid_q <= 1'b1;
      else if (m_near_awready_i) aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_rd) begin
      ar_id_q   <= rd_pick_q;
      ar_addr_q <= near_addr(cand_rd.set, cand_rd.slot);
    end
    if (issue_wr) begin
      aw_id_q   <= wr_pick_q;
      aw_addr_q <= near_addr(cand_wr.set, cand_wr.slot);
    end
  end

  assign m_near_arvalid_o = ar_valid_q;
  assign m_near_arid_o = NEAR_ID_W'(ar_id_q);
  assign m_near_araddr_o = ar_addr_q;
  assign m_near_arlen_o = 8'd0;
  assign m_near_arsize_o = 3'd6;
  assign m_near_arburst_o = 2'b01;

  assign m_near_awvalid_o = aw_valid_q;
  assign m_near_awid_o = NEAR_ID_W'(aw_id_q);
  assign m_near_awaddr_o = aw_addr_q;
  assign m_near_awlen_o = 8'd0;
  assign m_near_awsize_o = 3'd6;
  assign m_near_awburst_o = 2'b01;

  // Read write data from its source
  logic src_valid_q;
  near_buf_e src_buffer_q;

  assign wdb_rd_en_o   = issue_wr && cand_wr.buffer == NBUF_WDB;
  assign wdb_rd_idx_o  = cand_wr.index[WDB_IDX_W-1:0];
  assign frb_rd_en_o   = issue_wr && cand_wr.buffer == NBUF_FRB;
  assign frb_rd_idx_o  = cand_wr.index[FRB_IDX_W-1:0];
  assign move_rd_en_o  = issue_wr && cand_wr.buffer == NBUF_MOVE;
  assign move_rd_idx_o = cand_wr.index[MOVE_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_valid_q  <= 1'b0;
      src_buffer_q <= NBUF_WDB;
    end else begin
      src_valid_q <= issue_wr;
      if (issue_wr) src_buffer_q <= cand_wr.buffer;
    end
  end

  // Queue write data for the W channel
  logic [DATA_W-1:0] wdata_q[WDATA_DEPTH];
  logic [STRB_W-1:0] wstrb_q[WDATA_DEPTH];
  logic [WDATA_IDX_W-1:0] w_head_q, w_tail_q;
  logic [WDATA_IDX_W:0] w_count_q;
  logic w_pop;
  logic [DATA_W-1:0] src_data;
  logic [STRB_W-1:0] src_strb;

  assign wdata_used = w_count_q + (WDATA_IDX_W + 1)'(src_valid_q);
  assign w_pop = m_near_wvalid_o && m_near_wready_i;

  always_comb begin
    unique case (src_buffer_q)
      NBUF_WDB: begin
        src_data = wdb_rd_data_i;
        src_strb = wdb_rd_strb_i;
      end
      NBUF_FRB: begin
        src_data = frb_rd_data_i;
        src_strb = '1;
      end
      default: begin
        src_data = move_rd_data_i;
        src_strb = '1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_head_q  <= '0;
      w_tail_q  <= '0;
      w_count_q <= '0;
    end else begin
      if (src_valid_q) begin
        w_tail_q <= (w_tail_q == WDATA_IDX_W'(WDATA_DEPTH - 1)) ? '0 : w_tail_q + 1'b1;
      end
      if (w_pop) begin
        w_head_q <= (w_head_q == WDATA_IDX_W'(WDATA_DEPTH - 1)) ? '0 : w_head_q + 1'b1;
      end
      w_count_q <= w_count_q + (WDATA_IDX_W + 1)'(src_valid_q) - (WDATA_IDX_W + 1)'(w_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (src_valid_q) begin
      wdata_q[w_tail_q] <= src_data;
      wstrb_q[w_tail_q] <= src_strb;
    end
  end

  assign m_near_wvalid_o = (w_count_q != '0);
  assign m_near_wdata_o = wdata_q[w_head_q];
  assign m_near_wstrb_o = wstrb_q[w_head_q];
  assign m_near_wlast_o = 1'b1;

  // Deliver read data
  assign rbuf_wr_en_o = r_take && r_track.buffer == NBUF_RBUF;
  assign rbuf_wr_idx_o = RBUF_IDX_W'(r_track.index);
  assign rbuf_wr_data_o = m_near_rdata_i;
  assign rbuf_wr_err_o = r_err;
  assign wbb_wr_en_o = r_take && r_track.buffer == NBUF_WBB;
  assign wbb_wr_idx_o = WBB_IDX_W'(r_track.index);
  assign wbb_wr_data_o = m_near_rdata_i;
  assign move_wr_en_o = r_take && r_track.buffer == NBUF_MOVE;
  assign move_wr_idx_o = MOVE_IDX_W'(r_track.index);
  assign move_wr_data_o = m_near_rdata_i;

  // Acknowledge upstream writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ack_valid_o <= 1'b0;
      wr_ack_idx_o   <= '0;
      wr_ack_err_o   <= 1'b0;
    end else begin
      wr_ack_valid_o <= b_take && b_track.buffer == NBUF_WDB;
      wr_ack_idx_o   <= WDB_IDX_W'(b_track.index);
      wr_ack_err_o   <= b_err;
    end
  end

  // Count reads held behind a write of their slot, one bit per input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_wait_o <= '0;
    end else begin
      raw_wait_o[0] <= accept && !in_sel.write && (in_wr_conflict || (same_slot & q_write_q) != '0);
      raw_wait_o[1] <= accept_second && !in_second.write && (second_wr_conflict ||
          (second_same_slot & q_write_q) != '0 || (pair_same_slot && in_sel.write));
    end
  end

  // Report errors
  // Read and write errors have a port each, so two in one cycle are both counted.
  err_event_t r_event, b_event;

  assign r_event = '{
          valid: r_take && r_err,
          kind: ERR_NEAR_RD,
          addr: ADDR_W'(near_addr(r_track.set, r_track.slot))
      };
  assign b_event = '{
          valid: b_take && b_err,
          kind: ERR_NEAR_WR,
          addr: ADDR_W'(near_addr(b_track.set, b_track.slot))
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_o <= '0;
      wr_err_o <= '0;
    end else begin
      rd_err_o <= r_event;
      wr_err_o <= b_event;
    end
  end

  // Checks
  `PLC_ASSERT(a_hit_stable, hit_valid_i && !hit_ready_o |=> hit_valid_i && $stable(hit_req_i))
  `PLC_ASSERT(a_held_stable, held_valid_i && !held_ready_o |=> held_valid_i && $stable(held_req_i))
  `PLC_ASSERT(a_mov_stable, mov_valid_i && !mov_ready_o |=> mov_valid_i && $stable(mov_req_i))
  `PLC_ASSERT(a_wbr_stable, wbr_valid_i && !wbr_ready_o |=> wbr_valid_i && $stable(wbr_req_i))
  `PLC_ASSERT(a_ar_stable, m_near_arvalid_o && !m_near_arready_i |=> m_near_arvalid_o && $stable
                           ({m_near_arid_o, m_near_araddr_o}))
  `PLC_ASSERT(a_aw_stable, m_near_awvalid_o && !m_near_awready_i |=> m_near_awvalid_o && $stable
                           ({m_near_awid_o, m_near_awaddr_o}))
  `PLC_ASSERT(a_w_stable, m_near_wvalid_o && !m_near_wready_i |=> m_near_wvalid_o && $stable
                          ({m_near_wdata_o, m_near_wstrb_o}))
  `PLC_ASSERT(a_queue_overflow, push |-> !q_valid_q[free_idx])
  `PLC_ASSERT(a_second_overflow,
              push_second |-> !q_valid_q[second_free_idx] && second_free_idx != free_idx)
  `PLC_ASSERT(a_second_after_first, accept_second |-> accept && second_idx != grant_idx)
  `PLC_ASSERT(a_ready_accepted, $countones(in_ready)
              == 32'(accept) + 32'(accept_second) && (in_ready & ~in_valid) == '0)
  `PLC_ASSERT(a_pair_dep, push && push_second && pair_same_slot |=> q_dep_q[$past(second_free_idx)
                          ][$past(free_idx)])
  `PLC_ASSERT(a_pair_older, push && push_second |=> q_older_q[$past(second_free_idx)][$past
                            (free_idx)] && !q_older_q[$past(free_idx)][$past(second_free_idx)])
  `PLC_ASSERT(a_leave_valid, (leave & ~q_valid_q) == '0)
  `PLC_ASSERT(a_dep_older, (q_dep_q[rd_entry] & ~q_older_q[rd_entry]) == '0)
  `PLC_ASSERT(a_one_read_pick, $onehot0(rd_oldest))
  `PLC_ASSERT(a_one_write_pick, $onehot0(wr_oldest))
  `PLC_ASSERT(a_wdata_overflow,
              src_valid_q |-> w_count_q < (WDATA_IDX_W + 1)'(WDATA_DEPTH) || w_pop)
  `PLC_ASSERT(a_r_known_id,
              m_near_rvalid_i |-> rd_busy_q[r_id] && m_near_rid_i < NEAR_ID_W'(NEAR_RD_MAX))
  `PLC_ASSERT(a_b_known_id,
              m_near_bvalid_i |-> wr_busy_q[b_id] && m_near_bid_i < NEAR_ID_W'(NEAR_WR_MAX))
  `PLC_ASSERT(a_r_single_beat, m_near_rvalid_i |-> m_near_rlast_i)
  `PLC_ASSERT(a_pick_free, rd_pick_ok_q |-> !rd_busy_q[rd_pick_q])
  `PLC_ASSERT(a_read_pick_ready,
              (rd_oldest & ~rd_ready) == '0 && (rd_ready != '0) == (rd_oldest != '0))
  `PLC_ASSERT(a_write_pick_ready,
              (wr_oldest & ~wr_ready) == '0 && (wr_ready != '0) == (wr_oldest != '0))
  `PLC_ASSERT(a_read_run_limit,
              issue_rd && !q_empty && rd_run_full && rd_alt_pool != '0 |-> !rd_same_row)
  `PLC_ASSERT(a_write_run_limit,
              issue_wr && !q_empty && wr_run_full && wr_alt_pool != '0 |-> !wr_same_row)

endmodule
