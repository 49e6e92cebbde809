// Upstream response scheduler

`include "plc_assert.svh"

module plc_resp_sched
  import plc_pkg::*;
#(
    parameter int unsigned FAIL_PORTS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [ID_W-1:0] s_axi_bid_o,
    output logic [     1:0] s_axi_bresp_o,
    output logic            s_axi_bvalid_o,
    input  logic            s_axi_bready_i,

    output logic [  ID_W-1:0] s_axi_rid_o,
    output logic [DATA_W-1:0] s_axi_rdata_o,
    output logic [       1:0] s_axi_rresp_o,
    output logic              s_axi_rlast_o,
    output logic              s_axi_rvalid_o,
    input  logic              s_axi_rready_i,

    input  logic                  rd_alloc_valid_i,
    input  logic [RBUF_IDX_W-1:0] rd_alloc_idx_i,
    input  logic [      ID_W-1:0] rd_alloc_id_i,
    input  logic                  rd_alloc_err_i,
    input  logic [           7:0] rd_alloc_len_i,
    output logic                  rd_free_valid_o,
    output logic [RBUF_IDX_W-1:0] rd_free_idx_o,

    input  logic                 wr_alloc_valid_i,
    input  logic [WDB_IDX_W-1:0] wr_alloc_idx_i,
    input  logic [     ID_W-1:0] wr_alloc_id_i,
    input  logic                 wr_alloc_err_i,
    input  logic                 wr_drained_i,
    input  logic [WDB_IDX_W-1:0] wr_drained_idx_i,
    output logic                 wr_free_valid_o,
    output logic [WDB_IDX_W-1:0] wr_free_idx_o,

    input logic                  rbuf_wr_en_i,
    input logic [RBUF_IDX_W-1:0] rbuf_wr_idx_i,
    input logic [    DATA_W-1:0] rbuf_wr_data_i,
    input logic                  rbuf_wr_err_i,

    // Lines copied to attached reads, in cycles without near R data
    input logic                  copy_wr_en_i,
    input logic [RBUF_IDX_W-1:0] copy_wr_idx_i,
    input logic [    DATA_W-1:0] copy_wr_data_i,

    input logic                 wr_ack_valid_i,
    input logic [WDB_IDX_W-1:0] wr_ack_idx_i,
    input logic                 wr_ack_err_i,

    // Requests to failed lines, answered SLVERR without a near access
    input logic       [FAIL_PORTS-1:0] fail_valid_i,
    input fail_resp_t [FAIL_PORTS-1:0] fail_i
);

  localparam int unsigned R_SLOTS = 3;
  localparam int unsigned OCC_W = $clog2(R_SLOTS + 1);

  typedef struct packed {
    logic [RBUF_IDX_W-1:0] idx;
    logic [ID_W-1:0]       id;
    logic [DATA_W-1:0]     data;
    logic [1:0]            resp;
    logic                  last;
  } r_beat_t;

  // Decode the two writers of the response buffer
  // The near write index arrives late, so it is used only in decoded form. The copy
  // port, whose timing is early, selects the RAM write address and data.
  logic [RBUF_ENTRIES-1:0] near_wr;
  logic [RBUF_ENTRIES-1:0] copy_wr;
  logic                    rbuf_wr_en;
  logic [  RBUF_IDX_W-1:0] rbuf_wr_idx;
  logic [      DATA_W-1:0] rbuf_wr_data;

  plc_decode #(
      .ENTRIES(RBUF_ENTRIES),
      .IDX_W  (RBUF_IDX_W)
  ) u_near_decode (
      .valid_i (rbuf_wr_en_i),
      .index_i (rbuf_wr_idx_i),
      .onehot_o(near_wr)
  );

  plc_decode #(
      .ENTRIES(RBUF_ENTRIES),
      .IDX_W  (RBUF_IDX_W)
  ) u_copy_decode (
      .valid_i (copy_wr_en_i),
      .index_i (copy_wr_idx_i),
      .onehot_o(copy_wr)
  );

  assign rbuf_wr_en   = rbuf_wr_en_i || copy_wr_en_i;
  assign rbuf_wr_idx  = copy_wr_en_i ? copy_wr_idx_i : rbuf_wr_idx_i;
  assign rbuf_wr_data = copy_wr_en_i ? copy_wr_data_i : rbuf_wr_data_i;

  // Split failed answers into reads and writes
  logic [RBUF_ENTRIES-1:0] rd_failed;
  logic [ WDB_ENTRIES-1:0] wr_failed;

  always_comb begin
    rd_failed = '0;
    wr_failed = '0;
    for (int p = 0; p < FAIL_PORTS; p++) begin
      if (fail_valid_i[p] && !fail_i[p].write) rd_failed[RBUF_IDX_W'(fail_i[p].index)] = 1'b1;
      if (fail_valid_i[p] && fail_i[p].write) wr_failed[WDB_IDX_W'(fail_i[p].index)] = 1'b1;
    end
  end

  // Read entry attributes. A failed read has no data, like an illegal one.
  logic [RBUF_ENTRIES-1:0]      rd_illegal_q;
  logic [RBUF_ENTRIES-1:0]      rd_error_q;
  logic [RBUF_ENTRIES-1:0]      rd_void_q;
  logic [RBUF_ENTRIES-1:0][7:0] rd_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_illegal_q <= '0;
      rd_error_q <= '0;
      rd_void_q <= '0;
      rd_len_q <= '0;
    end else begin
      if (rd_alloc_valid_i) begin
        rd_illegal_q[rd_alloc_idx_i] <= rd_alloc_err_i;
        rd_error_q[rd_alloc_idx_i] <= rd_alloc_err_i;
        rd_void_q[rd_alloc_idx_i] <= rd_alloc_err_i;
        rd_len_q[rd_alloc_idx_i] <= rd_alloc_len_i;
      end
      for (int i = 0; i < RBUF_ENTRIES; i++) begin
        if (near_wr[i]) rd_error_q[i] <= rbuf_wr_err_i;
        if (copy_wr[i]) rd_error_q[i] <= 1'b0;
        if (rd_failed[i]) begin
          rd_error_q[i] <= 1'b1;
          rd_void_q[i]  <= 1'b1;
        end
      end
    end
  end

  // Read order
  logic [RBUF_ENTRIES-1:0]           rd_set_ready;
  logic                              rd_issue;
  logic [  RBUF_IDX_W-1:0]           rd_issue_idx;
  logic [RBUF_ENTRIES-1:0]           rd_issue_vec;
  logic [RBUF_ENTRIES-1:0]           rd_pick_vec;
  logic [RBUF_ENTRIES-1:0]           rd_head;
  logic                              rd_pick_valid;
  logic [  RBUF_IDX_W-1:0]           rd_pick_idx;
  logic [RBUF_ENTRIES-1:0][ID_W-1:0] rd_entry_id;

  assign rd_set_ready = rd_failed | near_wr | copy_wr;

  plc_resp_order #(
      .ENTRIES(RBUF_ENTRIES),
      .IDX_W  (RBUF_IDX_W)
  ) u_read_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(rd_alloc_valid_i),
      .alloc_idx_i  (rd_alloc_idx_i),
      .alloc_id_i   (rd_alloc_id_i),
      .alloc_ready_i(rd_alloc_err_i),
      .set_ready_i  (rd_set_ready),
      .issue_valid_i(rd_issue),
      .issue_idx_i  (rd_issue_idx),
      .issue_vec_i  (rd_issue_vec),
      .head_o       (rd_head),
      .pick_valid_o (rd_pick_valid),
      .pick_idx_o   (rd_pick_idx),
      .entry_id_o   (rd_entry_id)
  );

  // Output queue state
  r_beat_t [R_SLOTS-1:0] r_slot_q;
  logic    [  OCC_W-1:0] r_occ_q;
  logic                  r_pop;

  assign r_pop = r_occ_q != '0 && s_axi_rready_i;

  // Stage B register and illegal burst state
  logic                    inflight_q;
  logic [  RBUF_IDX_W-1:0] inflight_idx_q;
  logic [        ID_W-1:0] inflight_id_q;
  logic [             1:0] inflight_resp_q;
  logic                    inflight_last_q;
  logic                    inflight_ram_q;
  logic                    burst_q;
  logic [             7:0] burst_left_q;
  logic [  RBUF_IDX_W-1:0] burst_idx_q;
  logic [        ID_W-1:0] burst_id_q;

  // Choose this cycle's beat source
  // A near beat for the head of its ID bypasses the buffer only when nothing else is
  // ready, so the pick and the bypass never coincide and the pick needs no late input.
  // Copied lines never bypass, because the copy port is kept out of this cone.
  logic                    credit;
  logic                    bypass_open;
  logic [RBUF_ENTRIES-1:0] bypass_vec;
  logic                    bypass;
  logic                    burst_beat;
  logic                    pick;
  logic                    pick_illegal;
  logic                    pick_void;
  logic [             7:0] pick_len;

  assign credit = 32'(r_occ_q) + 32'(inflight_q) < R_SLOTS;
  assign bypass_open = !inflight_q && !burst_q && !rd_pick_valid && r_occ_q < OCC_W'(R_SLOTS);
  assign bypass_vec = near_wr & rd_head & {RBUF_ENTRIES{bypass_open}};
  assign bypass = bypass_vec != '0;
  assign burst_beat = burst_q && credit;
  assign pick = !burst_q && rd_pick_valid && credit;
  assign pick_illegal = rd_illegal_q[rd_pick_idx];
  assign pick_void = rd_void_q[rd_pick_idx];
  assign pick_len = rd_len_q[rd_pick_idx];

  assign rd_issue = bypass || pick;
  assign rd_issue_idx = rd_pick_valid ? rd_pick_idx : rbuf_wr_idx_i;
  assign rd_issue_vec = rd_pick_vec | bypass_vec;

  plc_decode #(
      .ENTRIES(RBUF_ENTRIES),
      .IDX_W  (RBUF_IDX_W)
  ) u_pick_decode (
      .valid_i (pick),
      .index_i (rd_pick_idx),
      .onehot_o(rd_pick_vec)
  );

  // Response buffer
  logic [DATA_W-1:0] rbuf_rd_data;

  plc_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RBUF_ENTRIES)
  ) u_rbuf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (rbuf_wr_en),
      .wr_addr_i(rbuf_wr_idx),
      .wr_data_i(rbuf_wr_data),
      .rd_en_i  (pick && !pick_void),
      .rd_addr_i(rd_pick_idx),
      .rd_data_o(rbuf_rd_data)
  );

  // Issue a beat into stage B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
      inflight_idx_q <= '0;
      inflight_id_q <= '0;
      inflight_resp_q <= RESP_OKAY;
      inflight_last_q <= 1'b0;
      inflight_ram_q <= 1'b0;
      burst_q <= 1'b0;
      burst_left_q <= '0;
      burst_idx_q <= '0;
      burst_id_q <= '0;
    end else begin
      inflight_q <= pick || burst_beat;
      if (pick) begin
        inflight_idx_q <= rd_pick_idx;
        inflight_id_q <= rd_entry_id[rd_pick_idx];
        inflight_resp_q <= rd_error_q[rd_pick_idx] ? RESP_SLVERR : RESP_OKAY;
        inflight_last_q <= !pick_illegal || pick_len == 8'd0;
        inflight_ram_q <= !pick_void;
        burst_q <= pick_illegal && pick_len != 8'd0;
        burst_left_q <= pick_len;
        burst_idx_q <= rd_pick_idx;
        burst_id_q <= rd_entry_id[rd_pick_idx];
      end else if (burst_beat) begin
        inflight_idx_q <= burst_idx_q;
        inflight_id_q <= burst_id_q;
        inflight_resp_q <= RESP_SLVERR;
        inflight_last_q <= burst_left_q == 8'd1;
        inflight_ram_q <= 1'b0;
        burst_q <= burst_left_q != 8'd1;
        burst_left_q <= burst_left_q - 8'd1;
      end
    end
  end

  // Shift the output queue and push the new beat
  // The beat is written into the first free slot in every cycle and only the count
  // depends on the bypass. Stage B and the bypass never push together, so the beat
  // source is chosen by inflight_q, and a slot past the count holds no beat.
  logic                  r_push;
  logic    [   ID_W-1:0] bypass_id;
  r_beat_t               r_push_beat;
  r_beat_t [R_SLOTS-1:0] r_slot_d;
  logic    [  OCC_W-1:0] r_free;
  logic    [  OCC_W-1:0] r_occ_d;

  assign r_push = inflight_q || bypass;

  always_comb begin
    bypass_id = '0;
    for (int i = 0; i < RBUF_ENTRIES; i++) bypass_id |= rd_entry_id[i] & {ID_W{near_wr[i]}};
  end

  always_comb begin
    r_push_beat.idx  = rbuf_wr_idx_i;
    r_push_beat.id   = bypass_id;
    r_push_beat.data = rbuf_wr_data_i;
    r_push_beat.resp = rbuf_wr_err_i ? RESP_SLVERR : RESP_OKAY;
    r_push_beat.last = 1'b1;
    if (inflight_q) begin
      r_push_beat.idx  = inflight_idx_q;
      r_push_beat.id   = inflight_id_q;
      r_push_beat.data = inflight_ram_q ? rbuf_rd_data : '0;
      r_push_beat.resp = inflight_resp_q;
      r_push_beat.last = inflight_last_q;
    end
  end

  always_comb begin
    r_slot_d = r_slot_q;
    r_free   = r_occ_q;
    if (r_pop) begin
      for (int i = 0; i < R_SLOTS - 1; i++) r_slot_d[i] = r_slot_q[i+1];
      r_free = r_occ_q - OCC_W'(1);
    end
    if (32'(r_free) < R_SLOTS) r_slot_d[r_free] = r_push_beat;
    r_occ_d = r_free + OCC_W'(r_push);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r_occ_q <= '0;
    else r_occ_q <= r_occ_d;
  end

  // Beat payloads need no reset, only their count does
  always_ff @(posedge clk_i) begin
    r_slot_q <= r_slot_d;
  end

  assign s_axi_rvalid_o = r_occ_q != '0;
  assign s_axi_rid_o = r_slot_q[0].id;
  assign s_axi_rdata_o = r_slot_q[0].data;
  assign s_axi_rresp_o = r_slot_q[0].resp;
  assign s_axi_rlast_o = r_slot_q[0].last;

  // Return the buffer entry after its last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_free_valid_o <= 1'b0;
      rd_free_idx_o   <= '0;
    end else begin
      rd_free_valid_o <= r_pop && r_slot_q[0].last;
      rd_free_idx_o   <= r_slot_q[0].idx;
    end
  end

  // Write completion events
  logic                             wr_ready_at_alloc;
  logic [WDB_ENTRIES-1:0]           wr_set_ready;
  logic [WDB_ENTRIES-1:0]           wr_error_q;
  logic                             b_load;
  logic [WDB_ENTRIES-1:0]           wr_head;
  logic                             wr_pick_valid;
  logic [  WDB_IDX_W-1:0]           wr_pick_idx;
  logic [WDB_ENTRIES-1:0][ID_W-1:0] wr_entry_id;
  logic [WDB_ENTRIES-1:0]           wr_issue_vec;

  assign wr_ready_at_alloc = wr_alloc_valid_i && wr_alloc_err_i && wr_drained_i &&
                             wr_drained_idx_i == wr_alloc_idx_i;

  always_comb begin
    wr_set_ready = wr_failed;
    if (wr_ack_valid_i) wr_set_ready[wr_ack_idx_i] = 1'b1;
    if (wr_drained_i && !wr_ready_at_alloc) wr_set_ready[wr_drained_idx_i] = 1'b1;
  end

  plc_decode #(
      .ENTRIES(WDB_ENTRIES),
      .IDX_W  (WDB_IDX_W)
  ) u_b_decode (
      .valid_i (b_load),
      .index_i (wr_pick_idx),
      .onehot_o(wr_issue_vec)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_error_q <= '0;
    end else begin
      if (wr_alloc_valid_i) wr_error_q[wr_alloc_idx_i] <= wr_alloc_err_i;
      if (wr_ack_valid_i && wr_ack_err_i) wr_error_q[wr_ack_idx_i] <= 1'b1;
      for (int i = 0; i < WDB_ENTRIES; i++) begin
        if (wr_failed[i]) wr_error_q[i] <= 1'b1;
      end
    end
  end

  plc_resp_order #(
      .ENTRIES(WDB_ENTRIES),
      .IDX_W  (WDB_IDX_W)
  ) u_write_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(wr_alloc_valid_i),
      .alloc_idx_i  (wr_alloc_idx_i),
      .alloc_id_i   (wr_alloc_id_i),
      .alloc_ready_i(wr_ready_at_alloc),
      .set_ready_i  (wr_set_ready),
      .issue_valid_i(b_load),
      .issue_idx_i  (wr_pick_idx),
      .issue_vec_i  (wr_issue_vec),
      .head_o       (wr_head),
      .pick_valid_o (wr_pick_valid),
      .pick_idx_o   (wr_pick_idx),
      .entry_id_o   (wr_entry_id)
  );

  // B output register
  logic                 b_valid_q;
  logic [     ID_W-1:0] b_id_q;
  logic [          1:0] b_resp_q;
  logic [WDB_IDX_W-1:0] b_idx_q;
  logic                 b_fire;

  assign b_fire = b_valid_q && s_axi_bready_i;
  assign b_load = wr_pick_valid && (!b_valid_q || s_axi_bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= RESP_OKAY;
      b_idx_q <= '0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_id_q <= wr_entry_id[wr_pick_idx];
      b_resp_q <= wr_error_q[wr_pick_idx] ? RESP_SLVERR : RESP_OKAY;
      b_idx_q <= wr_pick_idx;
    end else if (b_fire) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid_o = b_valid_q;
  assign s_axi_bid_o = b_id_q;
  assign s_axi_bresp_o = b_resp_q;

  // Return the write-data entry after its B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_free_valid_o <= 1'b0;
      wr_free_idx_o   <= '0;
    end else begin
      wr_free_valid_o <= b_fire;
      wr_free_idx_o   <= b_idx_q;
    end
  end

  // Checks
  `PLC_ASSERT(a_r_stable, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable
                          ({s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}))
  `PLC_ASSERT(a_b_stable, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable
                          ({s_axi_bid_o, s_axi_bresp_o}))
  `PLC_ASSERT(a_r_queue_bound, 32'(r_occ_q) <= R_SLOTS)
  `PLC_ASSERT(a_r_queue_overflow, !(r_push && !r_pop && 32'(r_occ_q) == R_SLOTS))
  `PLC_ASSERT(a_r_sources, !(inflight_q && bypass))
  `PLC_ASSERT(a_r_one_issue, !(pick && bypass))
  `PLC_ASSERT(a_rbuf_one_writer, !(rbuf_wr_en_i && copy_wr_en_i))
  `PLC_ASSERT(a_rbuf_legal_only, rbuf_wr_en |-> !rd_illegal_q[rbuf_wr_idx])
  `PLC_ASSERT(a_bypass_head, bypass |-> rd_head[rbuf_wr_idx_i] && rbuf_wr_en_i)
  `PLC_ASSERT(a_ack_legal_only, wr_ack_valid_i |-> !wr_error_q[wr_ack_idx_i])
  `PLC_ASSERT(
      a_failed_apart,
      !(rbuf_wr_en && rd_failed[rbuf_wr_idx]) && !(wr_ack_valid_i && wr_failed[wr_ack_idx_i]))
  `PLC_ASSERT(a_failed_legal, (rd_failed & rd_illegal_q) == '0)
  `PLC_ASSERT(a_drain_illegal_only,
              wr_drained_i && !wr_ready_at_alloc |-> wr_error_q[wr_drained_idx_i])
  `PLC_ASSERT(a_rd_head_known, rd_pick_valid |-> rd_head[rd_pick_idx])
  `PLC_ASSERT(a_wr_head_known, wr_pick_valid |-> wr_head[wr_pick_idx])

endmodule
