// Request front end

`include "plc_assert.svh"

module plc_front_end
  import plc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  ID_W-1:0] s_axi_awid_i,
    input  logic [ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [       7:0] s_axi_awlen_i,
    input  logic [       2:0] s_axi_awsize_i,
    input  logic [       1:0] s_axi_awburst_i,
    input  logic              s_axi_awlock_i,
    input  logic [       3:0] s_axi_awcache_i,
    input  logic [       2:0] s_axi_awprot_i,
    input  logic [USER_W-1:0] s_axi_awuser_i,
    input  logic              s_axi_awvalid_i,
    output logic              s_axi_awready_o,

    input  logic [DATA_W-1:0] s_axi_wdata_i,
    input  logic [STRB_W-1:0] s_axi_wstrb_i,
    input  logic              s_axi_wlast_i,
    input  logic              s_axi_wvalid_i,
    output logic              s_axi_wready_o,

    input  logic [  ID_W-1:0] s_axi_arid_i,
    input  logic [ADDR_W-1:0] s_axi_araddr_i,
    input  logic [       7:0] s_axi_arlen_i,
    input  logic [       2:0] s_axi_arsize_i,
    input  logic [       1:0] s_axi_arburst_i,
    input  logic              s_axi_arlock_i,
    input  logic [       3:0] s_axi_arcache_i,
    input  logic [       2:0] s_axi_arprot_i,
    input  logic [USER_W-1:0] s_axi_aruser_i,
    input  logic              s_axi_arvalid_i,
    output logic              s_axi_arready_o,

    input logic init_done_i,

    input  logic        repair_valid_i,
    input  repair_req_t repair_i,
    output logic        repair_ready_o,

    input  logic      csr_req_valid_i,
    input  pipe_req_t csr_req_i,
    output logic      csr_req_ready_o,

    output logic      pipe_valid_o,
    output pipe_req_t pipe_req_o,
    input  logic      pipe_ready_i,

    output logic                  rd_alloc_valid_o,
    output logic [RBUF_IDX_W-1:0] rd_alloc_idx_o,
    output logic [      ID_W-1:0] rd_alloc_id_o,
    output logic                  rd_alloc_err_o,
    output logic [           7:0] rd_alloc_len_o,
    input  logic                  rd_free_valid_i,
    input  logic [RBUF_IDX_W-1:0] rd_free_idx_i,

    output logic                 wr_alloc_valid_o,
    output logic [WDB_IDX_W-1:0] wr_alloc_idx_o,
    output logic [     ID_W-1:0] wr_alloc_id_o,
    output logic                 wr_alloc_err_o,
    output logic                 wr_drained_o,
    output logic [WDB_IDX_W-1:0] wr_drained_idx_o,
    input  logic                 wr_free_valid_i,
    input  logic [WDB_IDX_W-1:0] wr_free_idx_i,

    input  logic                 wdb_rd_en_i,
    input  logic [WDB_IDX_W-1:0] wdb_rd_idx_i,
    output logic [   DATA_W-1:0] wdb_rd_data_o,
    output logic [   STRB_W-1:0] wdb_rd_strb_o
);

  localparam int unsigned WDB_W = DATA_W + STRB_W;

  localparam int unsigned SET_LSB = OFFSET_W + LINE_W + SLICE_W;
  localparam int unsigned TAG_LSB = SET_LSB + SET_W;

  // Drop the slice select and the attributes the slice ignores
  logic unused_attr;
  assign unused_attr = ^{s_axi_awburst_i, s_axi_awlock_i, s_axi_awcache_i, s_axi_awprot_i,
                         s_axi_arburst_i, s_axi_arlock_i, s_axi_arcache_i, s_axi_arprot_i,
                         s_axi_awaddr_i[OFFSET_W+LINE_W+:SLICE_W],
                         s_axi_araddr_i[OFFSET_W+LINE_W+:SLICE_W]};

  function automatic logic legal_request(input logic [7:0] len, input logic [2:0] size,
                                         input logic [OFFSET_W-1:0] offset);
    return len == 8'd0 && size == 3'd6 && offset == '0;
  endfunction

  function automatic pipe_req_t upstream_request(
      input req_kind_e kind, input logic [TAG_W-1:0] tag, input logic [SET_W-1:0] set,
      input logic [LINE_W-1:0] line, input logic [USER_W-1:0] hint);
    pipe_req_t req;
    req = '0;
    req.kind = kind;
    req.tag = tag;
    req.set = set;
    req.line = line;
    req.hint = hint;
    return req;
  endfunction

  // Buffer free lists
  logic [RBUF_ENTRIES-1:0] rbuf_free_q;
  logic [RBUF_ENTRIES-1:0] rbuf_free_d;
  logic [ WDB_ENTRIES-1:0] wdb_free_q;
  logic [ WDB_ENTRIES-1:0] wdb_free_d;
  logic                    rbuf_available;
  logic                    wdb_available;
  logic [  RBUF_IDX_W-1:0] rbuf_next;
  logic [   WDB_IDX_W-1:0] wdb_next;

  // Pick the next free entries a cycle ahead
  // The picks are registered from the next free lists, so an accepted request's buffer
  // index leaves a flop instead of a 256-entry search.
  logic                    rbuf_found;
  logic [  RBUF_IDX_W-1:0] rbuf_first;
  logic                    wdb_found;
  logic [   WDB_IDX_W-1:0] wdb_first;

  plc_find_first #(
      .ENTRIES(RBUF_ENTRIES)
  ) u_rbuf_first (
      .vec_i  (rbuf_free_d),
      .found_o(rbuf_found),
      .index_o(rbuf_first)
  );

  plc_find_first #(
      .ENTRIES(WDB_ENTRIES)
  ) u_wdb_first (
      .vec_i  (wdb_free_d),
      .found_o(wdb_found),
      .index_o(wdb_first)
  );

  // Output register and skid entry
  logic      out_valid_q;
  pipe_req_t out_req_q;
  logic      skid_valid_q;
  pipe_req_t skid_req_q;
  logic      slot_free;
  logic      out_advance;

  assign slot_free   = !skid_valid_q;
  assign out_advance = !out_valid_q || pipe_ready_i;

  // Gate upstream acceptance on a registered copy of init_done_i
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else open_q <= init_done_i;
  end

  // Illegal write drain
  logic                 drain_q;
  logic [WDB_IDX_W-1:0] drain_idx_q;

  // Arbitration
  logic                 upstream_slot;
  logic                 read_waiting;
  logic                 write_waiting;
  logic                 prefer_read_q;
  logic                 upstream_turn_q;
  logic                 upstream_first;
  logic                 take_repair;
  logic                 take_csr;
  logic                 take_read;
  logic                 take_write;

  // Repair steps go first, because a failed MSHR may be waiting for one to free its record.
  // CSR entries and upstream requests take turns, so that a maintenance walk, which offers a
  // step every cycle, does not shut the upstream ports for its whole length.
  assign read_waiting = s_axi_arvalid_i && rbuf_available;
  assign write_waiting = s_axi_awvalid_i && s_axi_wvalid_i && !drain_q && wdb_available;
  assign upstream_first = upstream_turn_q && open_q && (read_waiting || write_waiting);
  assign upstream_slot = open_q && slot_free && !repair_valid_i &&
                         (!csr_req_valid_i || upstream_first);

  assign repair_ready_o = slot_free;
  assign csr_req_ready_o = slot_free && !repair_valid_i && !upstream_first;
  assign s_axi_arready_o = upstream_slot && rbuf_available && (!write_waiting || prefer_read_q);
  assign s_axi_awready_o = upstream_slot && write_waiting && (!read_waiting || !prefer_read_q);
  assign s_axi_wready_o = drain_q || s_axi_awready_o;

  assign take_repair = repair_valid_i && repair_ready_o;
  assign take_csr = csr_req_valid_i && csr_req_ready_o;
  assign take_read = s_axi_arvalid_i && s_axi_arready_o;
  assign take_write = s_axi_awvalid_i && s_axi_awready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prefer_read_q <= 1'b1;
    else if (take_read) prefer_read_q <= 1'b0;
    else if (take_write) prefer_read_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) upstream_turn_q <= 1'b0;
    else if (take_csr) upstream_turn_q <= 1'b1;
    else if (take_read || take_write) upstream_turn_q <= 1'b0;
  end

  // Classify and build the entry
  logic      read_legal;
  logic      write_legal;
  logic      write_full;
  logic      in_valid;
  pipe_req_t in_req;

  assign read_legal = legal_request(s_axi_arlen_i, s_axi_arsize_i, s_axi_araddr_i[OFFSET_W-1:0]);
  assign write_legal = legal_request(s_axi_awlen_i, s_axi_awsize_i, s_axi_awaddr_i[OFFSET_W-1:0]);
  assign write_full = &s_axi_wstrb_i;
  assign in_valid = take_repair || take_csr || take_read || take_write;

  always_comb begin
    in_req = csr_req_i;
    if (take_repair) begin
      in_req = '0;
      in_req.kind = REQ_REPAIR;
      in_req.tag = repair_i.tag;
      in_req.set = repair_i.set;
      in_req.record = repair_i.record;
    end else if (take_read) begin
      in_req = upstream_request(
        read_legal ? REQ_READ : REQ_ILLEGAL,
        s_axi_araddr_i[TAG_LSB+:TAG_W],
        s_axi_araddr_i[SET_LSB+:SET_W],
        s_axi_araddr_i[OFFSET_W+:LINE_W],
        s_axi_aruser_i
      );
      in_req.rbuf = rbuf_next;
    end else if (take_write) begin
      in_req = upstream_request(
        write_legal ? REQ_WRITE : REQ_ILLEGAL,
        s_axi_awaddr_i[TAG_LSB+:TAG_W],
        s_axi_awaddr_i[SET_LSB+:SET_W],
        s_axi_awaddr_i[OFFSET_W+:LINE_W],
        s_axi_awuser_i
      );
      in_req.wdb = wdb_next;
      in_req.full = write_full;
    end
  end

  // Advance the output register and skid entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_req_q <= '0;
      skid_valid_q <= 1'b0;
      skid_req_q <= '0;
    end else if (out_advance) begin
      out_valid_q <= skid_valid_q || in_valid;
      if (skid_valid_q) out_req_q <= skid_req_q;
      else if (in_valid) out_req_q <= in_req;
      skid_valid_q <= 1'b0;
    end else if (in_valid) begin
      skid_valid_q <= 1'b1;
      skid_req_q   <= in_req;
    end
  end

  assign pipe_valid_o = out_valid_q;
  assign pipe_req_o = out_req_q;

  // Response bookkeeping
  assign rd_alloc_valid_o = take_read;
  assign rd_alloc_idx_o = rbuf_next;
  assign rd_alloc_id_o = s_axi_arid_i;
  assign rd_alloc_err_o = !read_legal;
  assign rd_alloc_len_o = s_axi_arlen_i;

  assign wr_alloc_valid_o = take_write;
  assign wr_alloc_idx_o = wdb_next;
  assign wr_alloc_id_o = s_axi_awid_i;
  assign wr_alloc_err_o = !write_legal;

  // Drop the remaining beats of an illegal write
  logic drain_beat;

  assign drain_beat = drain_q && s_axi_wvalid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      drain_idx_q <= '0;
    end else if (take_write && !write_legal && !s_axi_wlast_i) begin
      drain_q <= 1'b1;
      drain_idx_q <= wdb_next;
    end else if (drain_beat && s_axi_wlast_i) begin
      drain_q <= 1'b0;
    end
  end

  always_comb begin
    wr_drained_o = 1'b0;
    wr_drained_idx_o = drain_idx_q;
    if (take_write && !write_legal && s_axi_wlast_i) begin
      wr_drained_o = 1'b1;
      wr_drained_idx_o = wdb_next;
    end else if (drain_beat && s_axi_wlast_i) begin
      wr_drained_o = 1'b1;
    end
  end

  // Update the free lists
  always_comb begin
    rbuf_free_d = rbuf_free_q;
    if (take_read) rbuf_free_d[rbuf_next] = 1'b0;
    if (rd_free_valid_i) rbuf_free_d[rd_free_idx_i] = 1'b1;
    wdb_free_d = wdb_free_q;
    if (take_write) wdb_free_d[wdb_next] = 1'b0;
    if (wr_free_valid_i) wdb_free_d[wr_free_idx_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbuf_free_q    <= '1;
      wdb_free_q     <= '1;
      rbuf_available <= 1'b1;
      wdb_available  <= 1'b1;
      rbuf_next      <= '0;
      wdb_next       <= '0;
    end else begin
      rbuf_free_q    <= rbuf_free_d;
      wdb_free_q     <= wdb_free_d;
      rbuf_available <= rbuf_found;
      wdb_available  <= wdb_found;
      rbuf_next      <= rbuf_first;
      wdb_next       <= wdb_first;
    end
  end

  // Write-data buffer
  logic [WDB_W-1:0] wdb_rd_word;

  plc_ram_1r1w #(
      .WIDTH(WDB_W),
      .DEPTH(WDB_ENTRIES)
  ) u_wdb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (take_write && write_legal),
      .wr_addr_i(wdb_next),
      .wr_data_i({s_axi_wstrb_i, s_axi_wdata_i}),
      .rd_en_i  (wdb_rd_en_i),
      .rd_addr_i(wdb_rd_idx_i),
      .rd_data_o(wdb_rd_word)
  );

  assign wdb_rd_data_o = wdb_rd_word[DATA_W-1:0];
  assign wdb_rd_strb_o = wdb_rd_word[DATA_W+:STRB_W];

  // Checks
  `PLC_ASSERT(a_pipe_stable, pipe_valid_o && !pipe_ready_i |=> pipe_valid_o && $stable(pipe_req_o))
  `PLC_ASSERT(a_one_entry, $onehot0({take_repair, take_csr, take_read, take_write}))
  `PLC_ASSERT(a_skid_no_overflow, skid_valid_q |-> !in_valid)
  `PLC_ASSERT(a_write_together, take_write |-> s_axi_wvalid_i && s_axi_wready_o)
  `PLC_ASSERT(a_closed_until_init, !open_q |-> !s_axi_arready_o && !s_axi_awready_o && !drain_q)
  `PLC_ASSERT(a_legal_write_last, take_write && write_legal |-> s_axi_wlast_i)
  `PLC_ASSERT(a_rbuf_next_free, rbuf_available |-> rbuf_free_q[rbuf_next])
  `PLC_ASSERT(a_wdb_next_free, wdb_available |-> wdb_free_q[wdb_next])
  `PLC_ASSERT(a_rbuf_free_owned, rd_free_valid_i |-> !rbuf_free_q[rd_free_idx_i])
  `PLC_ASSERT(a_wdb_free_owned, wr_free_valid_i |-> !wdb_free_q[wr_free_idx_i])
  `PLC_ASSERT(a_wdb_read_owned, wdb_rd_en_i |-> !wdb_free_q[wdb_rd_idx_i])

endmodule
