// Front end testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0003;
  localparam int unsigned RANDOM_CYCLES = 30000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Upstream channels
  logic      [      ID_W-1:0] awid = '0;
  logic      [    ADDR_W-1:0] awaddr = '0;
  logic      [           7:0] awlen = '0;
  logic      [           2:0] awsize = '0;
  logic      [    USER_W-1:0] awuser = '0;
  logic                       awvalid = 1'b0;
  logic                       awready;
  logic      [    DATA_W-1:0] wdata = '0;
  logic      [    STRB_W-1:0] wstrb = '0;
  logic                       wlast = 1'b0;
  logic                       wvalid = 1'b0;
  logic                       wready;
  logic      [      ID_W-1:0] arid = '0;
  logic      [    ADDR_W-1:0] araddr = '0;
  logic      [           7:0] arlen = '0;
  logic      [           2:0] arsize = '0;
  logic      [    USER_W-1:0] aruser = '0;
  logic                       arvalid = 1'b0;
  logic                       arready;

  // Internal sides
  logic                       init_done = 1'b0;
  logic                       csr_valid = 1'b0;
  pipe_req_t                  csr_req = '0;
  logic                       csr_ready;
  logic                       pipe_valid;
  pipe_req_t                  pipe_req;
  logic                       pipe_ready = 1'b1;
  logic                       rd_alloc_valid;
  logic      [RBUF_IDX_W-1:0] rd_alloc_idx;
  logic      [      ID_W-1:0] rd_alloc_id;
  logic                       rd_alloc_err;
  logic      [           7:0] rd_alloc_len;
  logic                       rd_free_valid = 1'b0;
  logic      [RBUF_IDX_W-1:0] rd_free_idx = '0;
  logic                       wr_alloc_valid;
  logic      [ WDB_IDX_W-1:0] wr_alloc_idx;
  logic      [      ID_W-1:0] wr_alloc_id;
  logic                       wr_alloc_err;
  logic                       wr_drained;
  logic      [ WDB_IDX_W-1:0] wr_drained_idx;
  logic                       wr_free_valid = 1'b0;
  logic      [ WDB_IDX_W-1:0] wr_free_idx = '0;
  logic                       wdb_rd_en = 1'b0;
  logic      [ WDB_IDX_W-1:0] wdb_rd_idx = '0;
  logic      [    DATA_W-1:0] wdb_rd_data;
  logic      [    STRB_W-1:0] wdb_rd_strb;

  plc_front_end dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axi_awid_i    (awid),
      .s_axi_awaddr_i  (awaddr),
      .s_axi_awlen_i   (awlen),
      .s_axi_awsize_i  (awsize),
      .s_axi_awburst_i (2'b01),
      .s_axi_awlock_i  (1'b0),
      .s_axi_awcache_i (4'd0),
      .s_axi_awprot_i  (3'd0),
      .s_axi_awuser_i  (awuser),
      .s_axi_awvalid_i (awvalid),
      .s_axi_awready_o (awready),
      .s_axi_wdata_i   (wdata),
      .s_axi_wstrb_i   (wstrb),
      .s_axi_wlast_i   (wlast),
      .s_axi_wvalid_i  (wvalid),
      .s_axi_wready_o  (wready),
      .s_axi_arid_i    (arid),
      .s_axi_araddr_i  (araddr),
      .s_axi_arlen_i   (arlen),
      .s_axi_arsize_i  (arsize),
      .s_axi_arburst_i (2'b01),
      .s_axi_arlock_i  (1'b1),
      .s_axi_arcache_i (4'd0),
      .s_axi_arprot_i  (3'd0),
      .s_axi_aruser_i  (aruser),
      .s_axi_arvalid_i (arvalid),
      .s_axi_arready_o (arready),
      .init_done_i     (init_done),
      .csr_req_valid_i (csr_valid),
      .csr_req_i       (csr_req),
      .csr_req_ready_o (csr_ready),
      .repair_valid_i  (1'b0),
      .repair_i        ('0),
      .repair_ready_o  (),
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

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic bit legal(input logic [7:0] len, input logic [2:0] size,
                               input logic [ADDR_W-1:0] addr);
    return len == 0 && size == 3'd6 && addr[5:0] == 0;
  endfunction

  function automatic pipe_req_t expected_upstream(
      input req_kind_e kind, input logic [ADDR_W-1:0] addr, input logic [USER_W-1:0] hint);
    pipe_req_t req = '0;
    req.kind = kind;
    req.line = addr[6+:LINE_W];
    req.set  = addr[9+LINE_W+:SET_W];
    req.tag  = addr[9+LINE_W+SET_W+:TAG_W];
    req.hint = hint;
    return req;
  endfunction

  // Acceptance order as seen at the ports
  pipe_req_t              order              [           $];
  int                     rbuf_owner         [RBUF_ENTRIES];
  int                     wdb_owner          [ WDB_ENTRIES];
  bit        [DATA_W-1:0] wdb_data           [ WDB_ENTRIES];
  bit        [STRB_W-1:0] wdb_strb           [ WDB_ENTRIES];
  int                     drain_pending = -1;
  int                     reads = 0;
  int                     writes = 0;
  int                     grant_switches = 0;
  int                     last_grant = 0;
  int                     entries_out = 0;
  int                     rd_free_queue      [           $];
  int                     wr_free_queue      [           $];
  int                     wdb_check_queue    [           $];

  bit                     ar_fired = 0;
  bit                     aw_fired = 0;
  bit                     w_fired = 0;
  bit                     csr_fired = 0;

  always @(posedge clk) begin
    ar_fired  = rst_n && arvalid && arready;
    aw_fired  = rst_n && awvalid && awready;
    w_fired   = rst_n && wvalid && wready;
    csr_fired = rst_n && csr_valid && csr_ready;
    if (rst_n) begin
      automatic int events = 0;
      if (csr_valid && csr_ready) begin
        order.push_back(csr_req);
        events++;
      end
      if (arvalid && arready) begin
        automatic bit ok = legal(arlen, arsize, araddr);
        automatic pipe_req_t req = expected_upstream(ok ? REQ_READ : REQ_ILLEGAL, araddr, aruser);
        req.rbuf = rd_alloc_idx;
        order.push_back(req);
        events++;
        reads++;
        check(rd_alloc_valid && rd_alloc_id == arid && rd_alloc_err == !ok && rd_alloc_len == arlen,
              "read allocation matches the AR");
        check(rbuf_owner[rd_alloc_idx] == 0, $sformatf("RBUF %0d allocated twice", rd_alloc_idx));
        rbuf_owner[rd_alloc_idx] = 1;
        rd_free_queue.push_back(int'(rd_alloc_idx));
        if (last_grant == 2) grant_switches++;
        last_grant = 1;
      end else begin
        check(!rd_alloc_valid, "read allocation without AR handshake");
      end
      if (awvalid && awready) begin
        automatic bit ok = legal(awlen, awsize, awaddr);
        automatic pipe_req_t req = expected_upstream(ok ? REQ_WRITE : REQ_ILLEGAL, awaddr, awuser);
        req.wdb  = wr_alloc_idx;
        req.full = &wstrb;
        order.push_back(req);
        events++;
        writes++;
        check(wvalid && wready, "AW accepted with its first W beat");
        check(wr_alloc_valid && wr_alloc_id == awid && wr_alloc_err == !ok,
              "write allocation matches the AW");
        check(wdb_owner[wr_alloc_idx] == 0, $sformatf("WDB %0d allocated twice", wr_alloc_idx));
        wdb_owner[wr_alloc_idx] = 1;
        wdb_data[wr_alloc_idx]  = wdata;
        wdb_strb[wr_alloc_idx]  = wstrb;
        if (ok) wdb_check_queue.push_back(int'(wr_alloc_idx));
        if (!ok && !wlast) drain_pending = int'(wr_alloc_idx);
        if (!ok && wlast) begin
          check(wr_drained && wr_drained_idx == wr_alloc_idx, "single-beat illegal write drained");
          wr_free_queue.push_back(int'(wr_alloc_idx));
        end
        if (ok) wr_free_queue.push_back(int'(wr_alloc_idx));
        if (last_grant == 1) grant_switches++;
        last_grant = 2;
      end else if (wvalid && wready) begin
        check(drain_pending >= 0, "W beat taken without AW outside a drain");
        if (wlast) begin
          check(wr_drained && wr_drained_idx == WDB_IDX_W'(drain_pending),
                "illegal write drained at WLAST");
          wr_free_queue.push_back(drain_pending);
          drain_pending = -1;
        end else begin
          check(!wr_drained, "drained only at WLAST");
        end
      end
      check(events <= 1, "one entry per cycle");
      if (!init_done) check(!arready && !awready && !wready, "closed before init");
    end
  end

  // Compare what the pipeline receives with the acceptance order
  always @(posedge clk) begin
    if (rst_n && pipe_valid && pipe_ready) begin
      entries_out++;
      if (order.size() == 0) check(0, "pipeline entry with nothing accepted");
      else check(pipe_req == order.pop_front(), $sformatf("entry %0d in order", entries_out));
    end
  end

  // AXI masters, valid held until the handshake
  bit traffic = 0;
  int unsigned ar_pct = 50;
  int unsigned aw_pct = 50;
  int w_beats_left = 0;

  function automatic logic [ADDR_W-1:0] random_addr(input bit aligned);
    logic [ADDR_W-1:0] addr = ADDR_W'({$urandom(), $urandom()});
    if (aligned) addr[5:0] = '0;
    return addr;
  endfunction

  always @(negedge clk) begin
    if (ar_fired) arvalid <= 1'b0;
    if (traffic && (!arvalid || ar_fired) && $urandom_range(99) < ar_pct) begin
      automatic bit bad = $urandom_range(99) < 10;
      arvalid <= 1'b1;
      arid <= ID_W'($urandom_range(15));
      araddr <= random_addr(!bad || $urandom_range(1) == 1);
      arlen <= bad ? 8'($urandom_range(3)) : 8'd0;
      arsize <= bad && $urandom_range(1) == 1 ? 3'd5 : 3'd6;
      aruser <= USER_W'($urandom());
    end
  end

  // Each write drives its AW and first W together, then any further beats
  always @(negedge clk) begin
    automatic bit aw_idle = !awvalid || aw_fired;
    automatic bit w_idle = !wvalid || (w_fired && w_beats_left == 0);
    if (aw_fired) awvalid <= 1'b0;
    if (w_fired) begin
      if (w_beats_left > 0) begin
        w_beats_left <= w_beats_left - 1;
        wdata <= {16{$urandom()}};
        wlast <= w_beats_left == 1;
      end else begin
        wvalid <= 1'b0;
      end
    end
    if (traffic && aw_idle && w_idle && $urandom_range(99) < aw_pct) begin
      automatic bit bad = $urandom_range(99) < 12;
      automatic int len = bad ? $urandom_range(3) : 0;
      awvalid <= 1'b1;
      awid <= ID_W'($urandom_range(15));
      awaddr <= random_addr(!bad || $urandom_range(1) == 1);
      awlen <= 8'(len);
      awsize <= bad && $urandom_range(1) == 1 ? 3'd4 : 3'd6;
      awuser <= USER_W'($urandom());
      wvalid <= 1'b1;
      wdata <= {16{$urandom()}};
      wstrb <= $urandom_range(1) == 1 ? '1 : {2{$urandom()}};
      wlast <= len == 0;
      w_beats_left <= len;
    end
  end

  // CSR entries, pipeline backpressure and buffer returns
  int unsigned csr_pct = 5;
  int unsigned pipe_pct = 80;

  always @(negedge clk) begin
    if (csr_fired) csr_valid <= 1'b0;
    if (traffic && (!csr_valid || csr_fired) && $urandom_range(99) < csr_pct) begin
      automatic pipe_req_t req = '0;
      req.kind = $urandom_range(1) == 1 ? REQ_MARKER : REQ_MAINT;
      req.data = $urandom();
      req.set  = SET_W'($urandom());
      csr_valid <= 1'b1;
      csr_req   <= req;
    end
    pipe_ready <= $urandom_range(99) < pipe_pct;
  end

  always @(negedge clk) begin
    rd_free_valid <= 1'b0;
    wr_free_valid <= 1'b0;
    wdb_rd_en <= 1'b0;
    if (rd_free_queue.size() > 8 && $urandom_range(99) < 70) begin
      automatic int pick = $urandom_range(rd_free_queue.size() - 1);
      rd_free_valid <= 1'b1;
      rd_free_idx   <= RBUF_IDX_W'(rd_free_queue[pick]);
      rbuf_owner[rd_free_queue[pick]] = 0;
      rd_free_queue.delete(pick);
    end
    if (wdb_check_queue.size() > 0) begin
      wdb_rd_en  <= 1'b1;
      wdb_rd_idx <= WDB_IDX_W'(wdb_check_queue[0]);
    end else if (wr_free_queue.size() > 4 && $urandom_range(99) < 50) begin
      automatic int pick = $urandom_range(wr_free_queue.size() - 1);
      wr_free_valid <= 1'b1;
      wr_free_idx   <= WDB_IDX_W'(wr_free_queue[pick]);
      wdb_owner[wr_free_queue[pick]] = 0;
      wr_free_queue.delete(pick);
    end
  end

  // Check write data read back by the near scheduler port
  logic                 wdb_read_q = 1'b0;
  logic [WDB_IDX_W-1:0] wdb_read_idx_q;

  always @(posedge clk) begin
    if (wdb_read_q) begin
      check(wdb_rd_data == wdb_data[wdb_read_idx_q] && wdb_rd_strb == wdb_strb[wdb_read_idx_q],
            $sformatf("WDB %0d data and strobes", wdb_read_idx_q));
    end
    wdb_read_q <= wdb_rd_en;
    wdb_read_idx_q <= wdb_rd_idx;
    if (wdb_rd_en) void'(wdb_check_queue.pop_front());
  end

  // Entry reaches the pipeline one cycle after its AR handshake
  task automatic test_latency();
    $display("latency: AR handshake to pipeline entry");
    pipe_pct = 100;
    @(negedge clk);
    arvalid = 1'b1;
    arid = 8'd1;
    araddr = 48'h1234_5678_9AC0;
    arlen = 8'd0;
    arsize = 3'd6;
    @(posedge clk);
    check(arready, "AR ready on an idle front end");
    @(negedge clk);
    arvalid = 1'b0;
    check(pipe_valid && pipe_req.kind == REQ_READ, "pipeline entry the cycle after AR");
    repeat (3) @(negedge clk);
  endtask

  // AR and AW alternate when both wait
  task automatic test_alternation();
    int start_switches;
    int start_reads;
    int start_writes;
    $display("alternation: AR and AW both waiting");
    pipe_pct = 100;
    csr_pct = 0;
    ar_pct = 100;
    aw_pct = 100;
    start_switches = grant_switches;
    start_reads = reads;
    start_writes = writes;
    traffic = 1;
    repeat (200) @(negedge clk);
    traffic = 0;
    repeat (20) @(negedge clk);
    check(reads - start_reads > 60 && writes - start_writes > 60, $sformatf(
          "both channels served (%0d reads, %0d writes)", reads - start_reads, writes - start_writes
          ));
    check(grant_switches - start_switches > 100, "grants alternate");
  endtask

  task automatic test_random();
    $display("random: %0d cycles with backpressure", RANDOM_CYCLES);
    for (int phase = 0; phase < 6; phase++) begin
      ar_pct   = 20 + 15 * phase;
      aw_pct   = 90 - 12 * phase;
      csr_pct  = phase % 2 == 0 ? 5 : 30;
      pipe_pct = phase % 3 == 0 ? 40 : 85;
      traffic  = 1;
      repeat (RANDOM_CYCLES / 6) @(negedge clk);
      $display("  phase %0d: %0d reads, %0d writes, %0d entries out", phase, reads, writes,
               entries_out);
    end
    traffic  = 0;
    pipe_pct = 100;
    repeat (200) @(negedge clk);
    check(order.size() == 0, "every accepted entry reached the pipeline");
  endtask

  initial begin
    void'($urandom(SEED));
    foreach (rbuf_owner[i]) rbuf_owner[i] = 0;
    foreach (wdb_owner[i]) wdb_owner[i] = 0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;

    // Requests wait for the array walk
    arvalid = 1'b1;
    araddr  = '0;
    arsize  = 3'd6;
    repeat (20) @(negedge clk);
    check(order.size() == 0, "nothing accepted before init");
    arvalid   = 1'b0;
    init_done = 1'b1;
    repeat (3) @(negedge clk);

    test_latency();
    test_alternation();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "front end unit test failed");
    $finish;
  end

  initial begin
    #50ms;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
