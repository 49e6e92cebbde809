// Far port scheduler

`include "plc_assert.svh"

module plc_far_sched
  import plc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Far AXI master
    output logic [FAR_ID_W-1:0] m_far_awid_o,
    output logic [  ADDR_W-1:0] m_far_awaddr_o,
    output logic [         7:0] m_far_awlen_o,
    output logic [         2:0] m_far_awsize_o,
    output logic [         1:0] m_far_awburst_o,
    output logic                m_far_awvalid_o,
    input  logic                m_far_awready_i,
    output logic [  DATA_W-1:0] m_far_wdata_o,
    output logic [  STRB_W-1:0] m_far_wstrb_o,
    output logic                m_far_wlast_o,
    output logic                m_far_wvalid_o,
    input  logic                m_far_wready_i,
    input  logic [FAR_ID_W-1:0] m_far_bid_i,
    input  logic [         1:0] m_far_bresp_i,
    input  logic                m_far_bvalid_i,
    output logic                m_far_bready_o,
    output logic [FAR_ID_W-1:0] m_far_arid_o,
    output logic [  ADDR_W-1:0] m_far_araddr_o,
    output logic [         7:0] m_far_arlen_o,
    output logic [         2:0] m_far_arsize_o,
    output logic [         1:0] m_far_arburst_o,
    output logic                m_far_arvalid_o,
    input  logic                m_far_arready_i,
    input  logic [FAR_ID_W-1:0] m_far_rid_i,
    input  logic [  DATA_W-1:0] m_far_rdata_i,
    input  logic [         1:0] m_far_rresp_i,
    // RLAST is only checked by an assertion
    // verilator lint_off UNUSEDSIGNAL
    input  logic                m_far_rlast_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                m_far_rvalid_i,
    output logic                m_far_rready_o,

    // Far reads
    input  logic                        rd_valid_i,
    input  far_rd_req_t                 rd_req_i,
    input  logic                        rd_fwd_i,
    input  logic        [WBB_IDX_W-1:0] rd_wbb_i,
    output logic                        rd_ready_o,
    output logic        [  FRB_IDX_W:0] frb_free_o,
    output logic                        fill_valid_o,
    output far_fill_t                   fill_o,
    input  logic                        frb_rd_en_i,
    input  logic        [FRB_IDX_W-1:0] frb_rd_idx_i,
    output logic        [   DATA_W-1:0] frb_rd_data_o,

    // Copies to attached reads
    input logic                 pin_valid_i,
    input logic [FRB_IDX_W-1:0] pin_idx_i,
    input logic                 unpin_valid_i,
    input logic [FRB_IDX_W-1:0] unpin_idx_i,
    input logic                 attach_rd_en_i,
    input logic [FRB_IDX_W-1:0] attach_rd_idx_i,

    // Far writes
    input  logic                        wr_valid_i,
    input  far_wr_req_t                 wr_req_i,
    output logic                        wr_ready_o,
    output logic                        wbb_rd_en_o,
    output logic        [WBB_IDX_W-1:0] wbb_rd_idx_o,
    output logic                        wbb_rd_fwd_o,
    input  logic        [   DATA_W-1:0] wbb_rd_data_i,
    output logic        [WBB_IDX_W-1:0] fwd_wbb_o,
    input  logic                        fwd_filled_i,
    output logic                        b_valid_o,
    output logic        [WBB_IDX_W-1:0] b_idx_o,
    output logic                        b_err_o,

    output err_event_t rd_err_o,
    output err_event_t wr_err_o
);

  localparam int unsigned WDATA_DEPTH = 2;
  localparam int unsigned COPY_DEPTH = 4;
  localparam int unsigned COPY_W = $clog2(COPY_DEPTH);

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] line;
  } rd_info_t;

  typedef struct packed {
    logic [FRB_IDX_W-1:0] frb;
    logic [WBB_IDX_W-1:0] wbb;
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] line;
  } copy_t;

  // Response ports open one cycle after reset
  logic resp_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) resp_ready_q <= 1'b0;
    else resp_ready_q <= 1'b1;
  end

  assign m_far_rready_o = resp_ready_q;
  assign m_far_bready_o = resp_ready_q;

  // Free an entry once the near fill and every copy have read it
  // A pinned entry still has attached reads to answer. Whichever of the near read and the
  // unpin comes second frees it, and both can free different entries in one cycle.
  logic [FRB_ENTRIES-1:0] frb_pin_q;
  logic [FRB_ENTRIES-1:0] frb_near_done_q;
  logic near_pinned;
  logic near_free;
  logic unpin_free;

  assign near_pinned = (frb_pin_q[frb_rd_idx_i] || (pin_valid_i && pin_idx_i == frb_rd_idx_i)) &&
      !(unpin_valid_i && unpin_idx_i == frb_rd_idx_i);
  assign near_free = frb_rd_en_i && !near_pinned;
  assign unpin_free = unpin_valid_i && frb_near_done_q[unpin_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frb_pin_q <= '0;
      frb_near_done_q <= '0;
    end else begin
      if (pin_valid_i) frb_pin_q[pin_idx_i] <= 1'b1;
      if (unpin_valid_i) frb_pin_q[unpin_idx_i] <= 1'b0;
      if (frb_rd_en_i && near_pinned) frb_near_done_q[frb_rd_idx_i] <= 1'b1;
      if (unpin_free) frb_near_done_q[unpin_idx_i] <= 1'b0;
    end
  end

  // FRB free list
  logic [FRB_ENTRIES-1:0] frb_busy_q;
  logic [FRB_ENTRIES-1:0] frb_free_keep, frb_free_take;
  logic [FRB_IDX_W-1:0] pick_q, keep_id, take_id;
  logic pick_ok_q, keep_ok, take_ok;
  logic [FRB_IDX_W:0] free_count_q;
  logic ar_valid_q;
  logic rd_take;
  logic ar_take;
  logic copy_push;
  logic copy_room;

  // A forwarded read takes an FRB entry and a copy slot instead of the AR channel
  assign rd_ready_o = pick_ok_q && (rd_fwd_i ? copy_room : (!ar_valid_q || m_far_arready_i));
  assign rd_take = rd_valid_i && rd_ready_o;
  assign ar_take = rd_take && !rd_fwd_i;
  assign copy_push = rd_take && rd_fwd_i;
  assign frb_free_o = free_count_q;

  assign frb_free_keep = ~frb_busy_q;
  assign frb_free_take = frb_free_keep & ~(FRB_ENTRIES'(1) << pick_q);

  always_comb begin
    keep_ok = 1'b0;
    take_ok = 1'b0;
    keep_id = '0;
    take_id = '0;
    for (int i = FRB_ENTRIES - 1; i >= 0; i--) begin
      if (frb_free_keep[i]) begin
        keep_ok = 1'b1;
        keep_id = FRB_IDX_W'(i);
      end
      if (frb_free_take[i]) begin
        take_ok = 1'b1;
        take_id = FRB_IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frb_busy_q <= '0;
      pick_q <= '0;
      pick_ok_q <= 1'b0;
      free_count_q <= (FRB_IDX_W + 1)'(FRB_ENTRIES);
    end else begin
      pick_q <= rd_take ? take_id : keep_id;
      pick_ok_q <= rd_take ? take_ok : keep_ok;
      free_count_q <= free_count_q - (FRB_IDX_W + 1)'(rd_take) + (FRB_IDX_W + 1)'(near_free) +
          (FRB_IDX_W + 1)'(unpin_free);
      for (int i = 0; i < FRB_ENTRIES; i++) begin
        if (rd_take && pick_q == FRB_IDX_W'(i)) frb_busy_q[i] <= 1'b1;
        else if (near_free && frb_rd_idx_i == FRB_IDX_W'(i)) frb_busy_q[i] <= 1'b0;
        else if (unpin_free && unpin_idx_i == FRB_IDX_W'(i)) frb_busy_q[i] <= 1'b0;
      end
    end
  end

  // Read address channel
  logic [  FRB_IDX_W-1:0] ar_id_q;
  logic [LINE_ADDR_W-1:0] ar_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_valid_q <= 1'b0;
    else if (ar_take) ar_valid_q <= 1'b1;
    else if (m_far_arready_i) ar_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_id_q   <= pick_q;
      ar_line_q <= rd_req_i.line_addr;
    end
  end

  assign m_far_arvalid_o = ar_valid_q;
  assign m_far_arid_o = FAR_ID_W'(ar_id_q);
  assign m_far_araddr_o = {ar_line_q, OFFSET_W'(0)};
  assign m_far_arlen_o = 8'd0;
  assign m_far_arsize_o = 3'd6;
  assign m_far_arburst_o = 2'b01;

  // Remember each read and keep its data
  logic r_take;
  logic [FRB_IDX_W-1:0] r_id;
  logic r_err;
  logic r_take_q;
  logic [FRB_IDX_W-1:0] r_id_q;
  logic r_err_q;
  rd_info_t r_info;

  assign r_take = m_far_rvalid_i && resp_ready_q;
  assign r_id   = FRB_IDX_W'(m_far_rid_i);
  assign r_err  = m_far_rresp_i inside {2'b10, 2'b11};

  plc_ram_1r1w #(
      .WIDTH($bits(rd_info_t)),
      .DEPTH(FRB_ENTRIES)
  ) u_rd_info (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ar_take),
      .wr_addr_i(pick_q),
      .wr_data_i(rd_info_t'{rd_req_i.line_addr, rd_req_i.mshr, rd_req_i.line}),
      .rd_en_i  (r_take),
      .rd_addr_i(r_id),
      .rd_data_o(r_info)
  );

  // Copy forwarded lines from the WBB
  // A copy reads the WBB in a cycle without far write data and writes the FRB in a cycle
  // without far R data. Its data waits in a register while R beats keep the write port.
  copy_t copy_q[COPY_DEPTH];
  logic [COPY_W-1:0] copy_head_q;
  logic [COPY_W-1:0] copy_tail_q;
  logic [COPY_W:0] copy_count_q;
  logic copy_rd;
  logic copy_rd_q;
  logic copy_held_q;
  logic copy_wr;
  logic copy_fill_q;
  far_fill_t copy_cur_q;
  far_fill_t copy_done_q;
  logic [DATA_W-1:0] copy_data_q;
  logic wr_take;
  logic frb_wr_en;
  logic [FRB_IDX_W-1:0] frb_wr_idx;
  logic [DATA_W-1:0] frb_wr_data;

  assign copy_room = copy_count_q < (COPY_W + 1)'(COPY_DEPTH);
  assign fwd_wbb_o = copy_q[copy_head_q].wbb;
  assign copy_rd = copy_count_q != '0 && fwd_filled_i && !wr_take && !copy_held_q &&
      (!copy_rd_q || !r_take);
  assign copy_wr = (copy_rd_q || copy_held_q) && !r_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_head_q  <= '0;
      copy_tail_q  <= '0;
      copy_count_q <= '0;
      copy_rd_q    <= 1'b0;
      copy_held_q  <= 1'b0;
      copy_fill_q  <= 1'b0;
    end else begin
      if (copy_push) copy_tail_q <= copy_tail_q + COPY_W'(1);
      if (copy_rd) copy_head_q <= copy_head_q + COPY_W'(1);
      copy_count_q <= copy_count_q + (COPY_W + 1)'(copy_push) - (COPY_W + 1)'(copy_rd);
      copy_rd_q <= copy_rd;
      if (copy_rd_q && r_take) copy_held_q <= 1'b1;
      else if (copy_wr) copy_held_q <= 1'b0;
      copy_fill_q <= copy_wr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_push) copy_q[copy_tail_q] <= '{pick_q, rd_wbb_i, rd_req_i.mshr, rd_req_i.line};
    if (copy_rd) begin
      copy_cur_q <= '{
          mshr: copy_q[copy_head_q].mshr,
          line: copy_q[copy_head_q].line,
          frb: copy_q[copy_head_q].frb,
          error: 1'b0
      };
    end
    if (copy_rd_q && r_take) copy_data_q <= wbb_rd_data_i;
    if (copy_wr) copy_done_q <= copy_cur_q;
  end

  assign frb_wr_en = r_take || copy_wr;
  assign frb_wr_idx = r_take ? r_id : copy_cur_q.frb;
  assign frb_wr_data = r_take ? m_far_rdata_i : copy_held_q ? copy_data_q : wbb_rd_data_i;

  plc_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(FRB_ENTRIES)
  ) u_frb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (frb_wr_en),
      .wr_addr_i(frb_wr_idx),
      .wr_data_i(frb_wr_data),
      .rd_en_i  (frb_rd_en_i || attach_rd_en_i),
      .rd_addr_i(frb_rd_en_i ? frb_rd_idx_i : attach_rd_idx_i),
      .rd_data_o(frb_rd_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_take_q <= 1'b0;
      r_id_q   <= '0;
      r_err_q  <= 1'b0;
    end else begin
      r_take_q <= r_take;
      r_id_q   <= r_id;
      r_err_q  <= r_err;
    end
  end

  // Report the fill once its data is written
  // A copied line reports like an OKAY R beat.
  assign fill_valid_o = r_take_q || copy_fill_q;
  assign fill_o = r_take_q ?
      far_fill_t'{mshr: r_info.mshr, line: r_info.line, frb: r_id_q, error: r_err_q} : copy_done_q;

  // Write path
  logic aw_valid_q;
  logic src_valid_q;
  logic [DATA_W-1:0] wdata_q[WDATA_DEPTH];
  logic w_head_q, w_tail_q;
  logic [1:0] w_count_q;
  logic [1:0] w_used;
  logic w_pop;
  logic [WBB_IDX_W-1:0] aw_id_q;
  logic [LINE_ADDR_W-1:0] aw_line_q;

  assign w_used = w_count_q + 2'(src_valid_q);
  assign w_pop = m_far_wvalid_o && m_far_wready_i;
  assign wr_ready_o = (!aw_valid_q || m_far_awready_i) && (w_used < 2'(WDATA_DEPTH));
  assign wr_take = wr_valid_i && wr_ready_o;

  assign wbb_rd_en_o = wr_take || copy_rd;
  assign wbb_rd_idx_o = wr_take ? wr_req_i.wbb : fwd_wbb_o;
  assign wbb_rd_fwd_o = copy_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      src_valid_q <= 1'b0;
      w_head_q    <= 1'b0;
      w_tail_q    <= 1'b0;
      w_count_q   <= '0;
    end else begin
      if (wr_take) aw_valid_q <= 1'b1;
      else if (m_far_awready_i) aw_valid_q <= 1'b0;
      src_valid_q <= wr_take;
      if (src_valid_q) w_tail_q <= !w_tail_q;
      if (w_pop) w_head_q <= !w_head_q;
      w_count_q <= w_count_q + 2'(src_valid_q) - 2'(w_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      aw_id_q   <= wr_req_i.wbb;
      aw_line_q <= wr_req_i.line_addr;
    end
    if (src_valid_q) wdata_q[w_tail_q] <= wbb_rd_data_i;
  end

  assign m_far_awvalid_o = aw_valid_q;
  assign m_far_awid_o = FAR_ID_W'(aw_id_q);
  assign m_far_awaddr_o = {aw_line_q, OFFSET_W'(0)};
  assign m_far_awlen_o = 8'd0;
  assign m_far_awsize_o = 3'd6;
  assign m_far_awburst_o = 2'b01;

  assign m_far_wvalid_o = (w_count_q != '0);
  assign m_far_wdata_o = wdata_q[w_head_q];
  assign m_far_wstrb_o = '1;
  assign m_far_wlast_o = 1'b1;

  // Write responses
  logic b_take;
  logic b_err;
  logic [LINE_ADDR_W-1:0] b_line;

  assign b_take = m_far_bvalid_i && resp_ready_q;
  assign b_err  = m_far_bresp_i inside {2'b10, 2'b11};

  plc_ram_1r1w #(
      .WIDTH(LINE_ADDR_W),
      .DEPTH(WBB_ENTRIES)
  ) u_wr_info (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_take),
      .wr_addr_i(wr_req_i.wbb),
      .wr_data_i(wr_req_i.line_addr),
      .rd_en_i  (b_take),
      .rd_addr_i(WBB_IDX_W'(m_far_bid_i)),
      .rd_data_o(b_line)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_o <= 1'b0;
      b_idx_o   <= '0;
      b_err_o   <= 1'b0;
    end else begin
      b_valid_o <= b_take;
      b_idx_o   <= WBB_IDX_W'(m_far_bid_i);
      b_err_o   <= b_err;
    end
  end

  // Report errors
  // Read and write errors have a port each, so two in one cycle are both counted.
  err_event_t r_event, b_event;

  assign r_event = '{
          valid: r_take_q && r_err_q,
          kind: ERR_FAR_RD,
          addr: {r_info.line_addr, OFFSET_W'(0)}
      };
  assign b_event = '{
          valid: b_valid_o && b_err_o,
          kind: ERR_FAR_WR,
          addr: {b_line, OFFSET_W'(0)}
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
  `PLC_ASSERT(a_rd_stable, rd_valid_i && !rd_ready_o |=> rd_valid_i && $stable(rd_req_i))
  `PLC_ASSERT(a_wr_stable, wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(wr_req_i))
  `PLC_ASSERT(a_ar_stable, m_far_arvalid_o && !m_far_arready_i |=> m_far_arvalid_o && $stable
                           ({m_far_arid_o, m_far_araddr_o}))
  `PLC_ASSERT(a_aw_stable, m_far_awvalid_o && !m_far_awready_i |=> m_far_awvalid_o && $stable
                           ({m_far_awid_o, m_far_awaddr_o}))
  `PLC_ASSERT(a_w_stable, m_far_wvalid_o && !m_far_wready_i |=> m_far_wvalid_o && $stable
                          (m_far_wdata_o))
  `PLC_ASSERT(a_r_known_id,
              m_far_rvalid_i |-> m_far_rid_i < FAR_ID_W'(FRB_ENTRIES) && frb_busy_q[r_id])
  `PLC_ASSERT(a_frb_read_busy, frb_rd_en_i |-> frb_busy_q[frb_rd_idx_i])
  `PLC_ASSERT(a_frb_one_reader, !(frb_rd_en_i && attach_rd_en_i))
  `PLC_ASSERT(a_attach_read_pinned,
              attach_rd_en_i |-> frb_busy_q[attach_rd_idx_i] && frb_pin_q[attach_rd_idx_i])
  `PLC_ASSERT(a_unpin_pinned, unpin_valid_i |-> frb_busy_q[unpin_idx_i] && frb_pin_q[unpin_idx_i])
  `PLC_ASSERT(a_frees_apart, !(near_free && unpin_free && frb_rd_idx_i == unpin_idx_i))
  `PLC_ASSERT(
      a_pin_busy,
      pin_valid_i |-> frb_busy_q[pin_idx_i] && !frb_pin_q[pin_idx_i] && !frb_near_done_q[pin_idx_i])
  `PLC_ASSERT(a_near_once, frb_rd_en_i |-> !frb_near_done_q[frb_rd_idx_i])
  `PLC_ASSERT(a_free_count, 32'(free_count_q) == FRB_ENTRIES - $countones(frb_busy_q))
  `PLC_ASSERT(a_r_single_beat, m_far_rvalid_i |-> m_far_rlast_i)
  `PLC_ASSERT(a_wdata_overflow, src_valid_q |-> w_count_q < 2'(WDATA_DEPTH) || w_pop)
  `PLC_ASSERT(a_copy_frb_busy, copy_wr |-> frb_busy_q[copy_cur_q.frb])
  `PLC_ASSERT(a_copy_one_held, !(copy_rd_q && copy_held_q))
  `PLC_ASSERT(a_copy_room, copy_push |-> copy_room)

endmodule
