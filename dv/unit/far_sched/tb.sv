// Far scheduler unit testbench

`timescale 1ns / 1ps

module tb;
  import plc_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0f5a;
  localparam int unsigned REPORT_WAIT = 4;
  localparam int unsigned AR_PAYLOAD_W = FAR_ID_W + ADDR_W + 13;
  localparam int unsigned W_PAYLOAD_W = DATA_W + STRB_W + 1;
  // The top WBB entries serve as forward sources and never hold a far write
  localparam int unsigned FWD_SOURCES = 16;
  localparam int unsigned WR_ENTRIES = WBB_ENTRIES - FWD_SOURCES;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // Far AXI
  logic [FAR_ID_W-1:0] awid, arid, bid, rid;
  logic [ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready;
  logic rvalid, rready, rlast;
  logic [DATA_W-1:0] wdata, rdata;
  logic [STRB_W-1:0] wstrb;

  // Producer and buffer ports
  logic rd_valid, rd_ready;
  far_rd_req_t rd_req;
  logic rd_fwd;
  logic [WBB_IDX_W-1:0] rd_wbb;
  logic [FRB_IDX_W:0] frb_free;
  logic fill_valid;
  far_fill_t fill;
  logic frb_rd_en;
  logic [FRB_IDX_W-1:0] frb_rd_idx;
  logic [DATA_W-1:0] frb_rd_data;
  logic pin_valid;
  logic [FRB_IDX_W-1:0] pin_idx;
  logic unpin_valid;
  logic [FRB_IDX_W-1:0] unpin_idx;
  logic attach_rd_en;
  logic [FRB_IDX_W-1:0] attach_rd_idx;
  logic wr_valid, wr_ready;
  far_wr_req_t wr_req;
  logic wbb_rd_en;
  logic [WBB_IDX_W-1:0] wbb_rd_idx;
  logic wbb_rd_fwd;
  logic [DATA_W-1:0] wbb_rd_data;
  logic [WBB_IDX_W-1:0] fwd_wbb;
  logic fwd_filled;
  logic b_valid, b_err;
  logic [WBB_IDX_W-1:0] b_idx;
  err_event_t rd_err;
  err_event_t wr_err;

  plc_far_sched u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_far_awid_o   (awid),
      .m_far_awaddr_o (awaddr),
      .m_far_awlen_o  (awlen),
      .m_far_awsize_o (awsize),
      .m_far_awburst_o(awburst),
      .m_far_awvalid_o(awvalid),
      .m_far_awready_i(awready),
      .m_far_wdata_o  (wdata),
      .m_far_wstrb_o  (wstrb),
      .m_far_wlast_o  (wlast),
      .m_far_wvalid_o (wvalid),
      .m_far_wready_i (wready),
      .m_far_bid_i    (bid),
      .m_far_bresp_i  (bresp),
      .m_far_bvalid_i (bvalid),
      .m_far_bready_o (bready),
      .m_far_arid_o   (arid),
      .m_far_araddr_o (araddr),
      .m_far_arlen_o  (arlen),
      .m_far_arsize_o (arsize),
      .m_far_arburst_o(arburst),
      .m_far_arvalid_o(arvalid),
      .m_far_arready_i(arready),
      .m_far_rid_i    (rid),
      .m_far_rdata_i  (rdata),
      .m_far_rresp_i  (rresp),
      .m_far_rlast_i  (rlast),
      .m_far_rvalid_i (rvalid),
      .m_far_rready_o (rready),
      .rd_valid_i     (rd_valid),
      .rd_req_i       (rd_req),
      .rd_fwd_i       (rd_fwd),
      .rd_wbb_i       (rd_wbb),
      .rd_ready_o     (rd_ready),
      .frb_free_o     (frb_free),
      .fill_valid_o   (fill_valid),
      .fill_o         (fill),
      .frb_rd_en_i    (frb_rd_en),
      .frb_rd_idx_i   (frb_rd_idx),
      .frb_rd_data_o  (frb_rd_data),
      .pin_valid_i    (pin_valid),
      .pin_idx_i      (pin_idx),
      .unpin_valid_i  (unpin_valid),
      .unpin_idx_i    (unpin_idx),
      .attach_rd_en_i (attach_rd_en),
      .attach_rd_idx_i(attach_rd_idx),
      .wr_valid_i     (wr_valid),
      .wr_req_i       (wr_req),
      .wr_ready_o     (wr_ready),
      .wbb_rd_en_o    (wbb_rd_en),
      .wbb_rd_idx_o   (wbb_rd_idx),
      .wbb_rd_fwd_o   (wbb_rd_fwd),
      .wbb_rd_data_i  (wbb_rd_data),
      .fwd_wbb_o      (fwd_wbb),
      .fwd_filled_i   (fwd_filled),
      .b_valid_o      (b_valid),
      .b_idx_o        (b_idx),
      .b_err_o        (b_err),
      .rd_err_o       (rd_err),
      .wr_err_o       (wr_err)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // Test knobs, changed per phase
  int read_percent = 50;
  int write_percent = 40;
  int release_percent = 40;
  int ready_percent = 70;
  int latency_min = 1;
  int latency_max = 30;
  int r_err_percent = 0;
  int fwd_percent = 0;
  int fill_delay_max = 20;
  int b_err_percent = 0;
  bit gen_enable = 1'b0;
  bit release_enable = 1'b1;
  bit hold_responses = 1'b0;

  // FRB model, by entry
  typedef enum int {
    FRB_IDLE,
    FRB_WAIT,
    FRB_FILLING,
    FRB_FILLED
  } frb_state_e;

  frb_state_e frb_state[FRB_ENTRIES];
  far_rd_req_t frb_req[FRB_ENTRIES];
  logic [DATA_W-1:0] frb_data[FRB_ENTRIES];
  int frb_answer_at[FRB_ENTRIES];
  far_rd_req_t rd_accepted[$];
  int reads_open[$];
  int frb_filled[$];
  int in_use = 0;
  int in_use_max = 0;
  int ar_outstanding = 0;
  int ar_outstanding_max = 0;
  bit frb_read_pending = 1'b0;
  int frb_read_id = 0;

  // Pins of attached reads: a pinned entry is freed by the later of its near read and unpin
  int pin_percent = 25;
  bit frb_pinned[FRB_ENTRIES];
  bit frb_near_done[FRB_ENTRIES];
  int pinned_list[$];
  int pins = 0;
  int unpins_after_near = 0;
  int attach_reads = 0;
  bit near_next;

  // WBB model, by entry
  bit wbb_busy[WBB_ENTRIES];
  logic [DATA_W-1:0] wbb_mem[WBB_ENTRIES];
  logic [LINE_ADDR_W-1:0] wbb_line[WBB_ENTRIES];
  int wbb_answer_at[WBB_ENTRIES];
  bit wbb_issued[WBB_ENTRIES];
  far_wr_req_t aw_expect[$];
  int w_expect[$];
  int aw_unpaired[$];
  int w_unpaired = 0;
  int writes_open[$];

  // Forward sources, by WBB entry, and forwards in flight in order
  typedef struct {
    far_rd_req_t req;
    int wbb;
    logic [DATA_W-1:0] data;
  } forward_t;

  int wbb_pins[WBB_ENTRIES];
  int wbb_filled_at[WBB_ENTRIES];
  forward_t fwd_pending[$];
  forward_t fwd_copied[$];

  // Expected reports
  typedef struct {
    far_fill_t fill;
    int cycle;
  } fill_expect_t;

  typedef struct {
    int index;
    bit error;
    int cycle;
  } b_expect_t;

  fill_expect_t fill_expect[$];
  b_expect_t b_expect[$];
  logic [ADDR_W-1:0] rd_err_expect[$];
  logic [ADDR_W-1:0] wr_err_expect[$];

  // Counters
  int reads_accepted = 0;
  int fills_checked = 0;
  int frb_reads_checked = 0;
  int writes_accepted = 0;
  int w_checked = 0;
  int b_checked = 0;
  int r_reordered = 0;
  int b_reordered = 0;
  int rd_err_injected = 0;
  int wr_err_injected = 0;
  int rd_err_reported = 0;
  int wr_err_reported = 0;
  int rd_err_injected_base = 0;
  int wr_err_injected_base = 0;
  int rd_err_reported_base = 0;
  int wr_err_reported_base = 0;
  int fill_errors = 0;
  int b_errors = 0;
  int error_pairs = 0;
  int ar_stalls = 0;
  int aw_stalls = 0;
  int w_stalls = 0;
  int full_offers = 0;
  int fwd_accepted = 0;
  int fwd_filled_count = 0;
  int fwd_early = 0;
  int fwd_held = 0;
  int fwd_beside_r = 0;
  bit fwd_read_prev = 1'b0;

  // Response script for directed error cycles
  typedef enum int {
    SEND_NONE,
    SEND_OKAY,
    SEND_ERROR
  } send_e;

  send_e script_r[$];
  send_e script_b[$];

  // Channel stability state
  logic [AR_PAYLOAD_W-1:0] ar_payload, ar_held;
  logic [AR_PAYLOAD_W-1:0] aw_payload, aw_held;
  logic [W_PAYLOAD_W-1:0] w_payload, w_held;
  bit ar_stall, aw_stall, w_stall;

  assign ar_payload = {arid, araddr, arlen, arsize, arburst};
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst};
  assign w_payload  = {wdata, wstrb, wlast};

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] random_line();
    return LINE_ADDR_W'({$urandom, $urandom});
  endfunction

  function automatic int latency();
    return cycle + $urandom_range(latency_min, latency_max);
  endfunction

  // Remove one matching address from an expected-error list
  function automatic bit take_error(ref logic [ADDR_W-1:0] list[$], input logic [ADDR_W-1:0] addr);
    foreach (list[i]) begin
      if (list[i] == addr) begin
        list.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Take a random open ID, counting picks that overtake an older one
  function automatic int take_random(ref int list[$], input bit due_only, input bit read);
    int due  [$];
    int pick;
    int id;
    foreach (list[i]) begin
      int at;
      at = read ? frb_answer_at[list[i]] : wbb_answer_at[list[i]];
      if (!due_only || at <= cycle) due.push_back(i);
    end
    if (due.size() == 0) return -1;
    pick = due[$urandom_range(0, due.size()-1)];
    if (pick != 0 && read) r_reordered++;
    if (pick != 0 && !read) b_reordered++;
    id = list[pick];
    list.delete(pick);
    return id;
  endfunction

  function automatic int free_wbb();
    int start;
    start = $urandom_range(0, WR_ENTRIES - 1);
    for (int i = 0; i < WR_ENTRIES; i++) begin
      int index;
      index = (start + i) % WR_ENTRIES;
      if (!wbb_busy[index]) return index;
    end
    return -1;
  endfunction

  function automatic void clear_models();
    foreach (frb_state[i]) frb_state[i] = FRB_IDLE;
    foreach (frb_pinned[i]) begin
      frb_pinned[i] = 1'b0;
      frb_near_done[i] = 1'b0;
    end
    pinned_list.delete();
    foreach (wbb_busy[i]) begin
      wbb_busy[i]   = 1'b0;
      wbb_issued[i] = 1'b0;
      wbb_pins[i] = 0;
      wbb_filled_at[i] = 0;
    end
    fwd_pending.delete();
    fwd_copied.delete();
    fwd_read_prev = 1'b0;
    rd_accepted.delete();
    reads_open.delete();
    frb_filled.delete();
    aw_expect.delete();
    w_expect.delete();
    aw_unpaired.delete();
    writes_open.delete();
    fill_expect.delete();
    b_expect.delete();
    rd_err_expect.delete();
    wr_err_expect.delete();
    script_r.delete();
    script_b.delete();
    w_unpaired = 0;
    in_use = 0;
    ar_outstanding = 0;
    frb_read_pending = 1'b0;
    ar_stall = 1'b0;
    aw_stall = 1'b0;
    w_stall = 1'b0;
  endfunction

  // A forward source counts as filled once its read-out time has passed
  assign fwd_filled = wbb_filled_at[fwd_wbb] <= cycle;

  // Registered WBB read port
  // Junk is driven between reads to catch WBB data taken in the wrong cycle.
  always @(posedge clk_i) begin
    if (wbb_rd_en) begin
      wbb_rd_data <= wbb_mem[wbb_rd_idx];
    end else begin
      wbb_rd_data <= random_data();
    end
  end

  // Monitor, far memory and producers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid <= 1'b0;
      wr_valid <= 1'b0;
      frb_rd_en <= 1'b0;
      pin_valid <= 1'b0;
      pin_idx <= '0;
      unpin_valid <= 1'b0;
      unpin_idx <= '0;
      attach_rd_en <= 1'b0;
      attach_rd_idx <= '0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rd_req <= '0;
      rd_fwd <= 1'b0;
      rd_wbb <= '0;
      wr_req <= '0;
      frb_rd_idx <= '0;
      rid <= '0;
      bid <= '0;
      rdata <= '0;
      rresp <= '0;
      bresp <= '0;
      rlast <= 1'b1;
    end else begin
      cycle++;

      // Check the FRB count and depth
      check(32'(frb_free) == FRB_ENTRIES - in_use, $sformatf(
            "frb_free_o %0d, expected %0d", frb_free, FRB_ENTRIES - in_use));
      if (rd_valid && in_use >= FRB_ENTRIES) full_offers++;

      // Check channel stability
      if (ar_stall) begin
        check(arvalid && ar_payload == ar_held, "AR dropped or changed while stalled");
      end
      if (aw_stall) begin
        check(awvalid && aw_payload == aw_held, "AW dropped or changed while stalled");
      end
      if (w_stall) begin
        check(wvalid && w_payload == w_held, "W dropped or changed while stalled");
      end
      ar_stall = arvalid && !arready;
      aw_stall = awvalid && !awready;
      w_stall  = wvalid && !wready;
      ar_held  = ar_payload;
      aw_held  = aw_payload;
      w_held   = w_payload;
      if (ar_stall) ar_stalls++;
      if (aw_stall) aw_stalls++;
      if (w_stall) w_stalls++;

      // Check FRB read data
      if (frb_read_pending) begin
        check(frb_rd_data == frb_data[frb_read_id], $sformatf(
              "FRB entry %0d read back wrong data", frb_read_id));
        frb_reads_checked++;
        frb_read_pending = 1'b0;
      end

      // Pin an entry, then retire it at the later of its near read and its unpin
      if (pin_valid) begin
        frb_pinned[pin_idx] = 1'b1;
        pinned_list.push_back(int'(pin_idx));
        pins++;
      end
      if (frb_rd_en) begin
        check(frb_state[frb_rd_idx] == FRB_FILLED, "released FRB entry was not filled");
        frb_read_pending = 1'b1;
        frb_read_id = int'(frb_rd_idx);
        if (frb_pinned[frb_rd_idx] && !(unpin_valid && unpin_idx == frb_rd_idx)) begin
          frb_near_done[frb_rd_idx] = 1'b1;
        end else begin
          frb_state[frb_rd_idx] = FRB_IDLE;
          in_use--;
        end
      end
      if (attach_rd_en) begin
        check(frb_pinned[attach_rd_idx] && frb_state[attach_rd_idx] == FRB_FILLED,
              $sformatf("attached-read copy of FRB entry %0d that is not pinned", attach_rd_idx));
        frb_read_pending = 1'b1;
        frb_read_id = int'(attach_rd_idx);
        attach_reads++;
      end
      if (unpin_valid) begin
        frb_pinned[unpin_idx] = 1'b0;
        if (frb_near_done[unpin_idx]) begin
          frb_near_done[unpin_idx] = 1'b0;
          frb_state[unpin_idx] = FRB_IDLE;
          in_use--;
          unpins_after_near++;
        end
      end

      // Check fill reports
      // An R beat reports in the next cycle; any other report is a forwarded copy.
      if (fill_valid && !(fill_expect.size() > 0 && fill_expect[0].cycle == cycle - 1)) begin
        if (fwd_copied.size() == 0) begin
          check(1'b0, $sformatf("fill of FRB entry %0d without an R beat or a copy", fill.frb));
        end else begin
          forward_t copied;
          copied = fwd_copied.pop_front();
          check(fill.mshr == copied.req.mshr && fill.line == copied.req.line && !fill.error,
                $sformatf("forwarded fill (mshr %0d, line %0d, error %0d), expected (%0d, %0d, 0)",
                          fill.mshr, fill.line, fill.error, copied.req.mshr, copied.req.line));
          check(int'(fill.frb) < FRB_ENTRIES && frb_state[fill.frb] == FRB_IDLE, $sformatf(
                "forwarded fill into FRB entry %0d in use", fill.frb));
          frb_state[fill.frb] = FRB_FILLED;
          frb_data[fill.frb] = copied.data;
          frb_filled.push_back(int'(fill.frb));
          fills_checked++;
          fwd_filled_count++;
        end
      end else if (fill_valid) begin
        if (fill_expect.size() == 0) begin
          check(1'b0, $sformatf("fill of FRB entry %0d without an R beat", fill.frb));
        end else begin
          fill_expect_t expect_fill;
          expect_fill = fill_expect.pop_front();
          check(fill == expect_fill.fill, $sformatf(
                "fill (mshr %0d, line %0d, frb %0d, error %0d), expected (%0d, %0d, %0d, %0d)",
                fill.mshr,
                fill.line,
                fill.frb,
                fill.error,
                expect_fill.fill.mshr,
                expect_fill.fill.line,
                expect_fill.fill.frb,
                expect_fill.fill.error
                ));
          frb_state[expect_fill.fill.frb] = FRB_FILLED;
          frb_filled.push_back(int'(expect_fill.fill.frb));
          fills_checked++;
          if (fill.error) fill_errors++;
        end
      end
      if (fill_expect.size() > 0 && cycle - fill_expect[0].cycle > REPORT_WAIT) begin
        check(1'b0, $sformatf("no fill for FRB entry %0d", fill_expect[0].fill.frb));
        frb_state[fill_expect[0].fill.frb] = FRB_FILLED;
        frb_filled.push_back(int'(fill_expect[0].fill.frb));
        void'(fill_expect.pop_front());
      end

      // Check write responses
      if (b_valid) begin
        if (b_expect.size() == 0) begin
          check(1'b0, $sformatf("b_o for WBB entry %0d without a B", b_idx));
        end else begin
          b_expect_t expect_b;
          expect_b = b_expect.pop_front();
          check(int'(b_idx) == expect_b.index && b_err == expect_b.error, $sformatf(
                "b_o entry %0d err %0d, expected %0d err %0d",
                b_idx,
                b_err,
                expect_b.index,
                expect_b.error
                ));
          wbb_busy[expect_b.index] = 1'b0;
          b_checked++;
          if (b_err) b_errors++;
        end
      end
      if (b_expect.size() > 0 && cycle - b_expect[0].cycle > REPORT_WAIT) begin
        check(1'b0, $sformatf("no b_o for WBB entry %0d", b_expect[0].index));
        wbb_busy[b_expect[0].index] = 1'b0;
        void'(b_expect.pop_front());
      end

      // Check forwarded copies
      // A copy reads its source in order, only once filled and never beside far write data.
      if (fwd_read_prev && rvalid && rready) fwd_beside_r++;
      fwd_read_prev = wbb_rd_en && wbb_rd_fwd;
      if (wbb_rd_en && wbb_rd_fwd) begin
        if (fwd_pending.size() == 0) begin
          check(1'b0, $sformatf("WBB copy of entry %0d without a forward", wbb_rd_idx));
        end else begin
          forward_t head;
          head = fwd_pending.pop_front();
          check(int'(wbb_rd_idx) == head.wbb, $sformatf(
                "WBB copy of entry %0d, expected %0d", wbb_rd_idx, head.wbb));
          check(wbb_filled_at[head.wbb] <= cycle, $sformatf(
                "WBB entry %0d copied before it was filled", head.wbb));
          check(!(wr_valid && wr_ready), "WBB copy in a cycle with far write data");
          wbb_pins[head.wbb]--;
          fwd_copied.push_back(head);
        end
      end
      if (rvalid) check(rready, "R not accepted");

      // Match error events to injected errors
      if (rd_err.valid) begin
        check(rd_err.kind == ERR_FAR_RD, $sformatf("read error port kind %0d", rd_err.kind));
        check(take_error(rd_err_expect, rd_err.addr), $sformatf(
              "far read error at %h not injected or reported twice", rd_err.addr));
        rd_err_reported++;
      end
      if (wr_err.valid) begin
        check(wr_err.kind == ERR_FAR_WR, $sformatf("write error port kind %0d", wr_err.kind));
        check(take_error(wr_err_expect, wr_err.addr), $sformatf(
              "far write error at %h not injected or reported twice", wr_err.addr));
        wr_err_reported++;
      end

      // Take the AR
      if (arvalid && arready) begin
        if (rd_accepted.size() == 0) begin
          check(1'b0, "AR without an accepted read");
        end else begin
          far_rd_req_t req;
          req = rd_accepted.pop_front();
          check(araddr == {req.line_addr, OFFSET_W'(0)}, $sformatf(
                "AR address %h, expected line %h", araddr, req.line_addr));
          check(arlen == 8'd0 && arsize == 3'd6 && arburst == 2'b01, "AR burst fields");
          check(int'(arid) < FRB_ENTRIES, $sformatf("AR ID %0d is not an FRB index", arid));
          if (int'(arid) < FRB_ENTRIES) begin
            check(frb_state[arid] == FRB_IDLE, $sformatf("AR ID %0d already in use", arid));
            frb_state[arid] = FRB_WAIT;
            frb_req[arid] = req;
            frb_answer_at[arid] = latency();
            reads_open.push_back(int'(arid));
            ar_outstanding++;
            if (ar_outstanding > ar_outstanding_max) ar_outstanding_max = ar_outstanding;
            check(ar_outstanding <= FRB_ENTRIES, "more far reads outstanding than FRB entries");
          end
        end
      end

      // Accept a far read
      if (rd_valid && rd_ready) begin
        check(in_use < FRB_ENTRIES, "far read accepted with every FRB entry in use");
        if (rd_fwd) begin
          forward_t forward;
          forward.req = rd_req;
          forward.wbb = int'(rd_wbb);
          forward.data = wbb_mem[rd_wbb];
          fwd_pending.push_back(forward);
          fwd_accepted++;
          if (wbb_filled_at[rd_wbb] > cycle) fwd_early++;
        end else begin
          rd_accepted.push_back(rd_req);
        end
        in_use++;
        if (in_use > in_use_max) in_use_max = in_use;
        reads_accepted++;
      end

      // Take the R beat
      if (rvalid && rready) begin
        fill_expect_t expect_fill;
        check(rlast, "R without RLAST");
        frb_data[rid] = rdata;
        frb_state[rid] = FRB_FILLING;
        expect_fill.fill = '{
            mshr: frb_req[rid].mshr,
            line: frb_req[rid].line,
            frb: FRB_IDX_W'(rid),
            error: rresp == RESP_SLVERR
        };
        expect_fill.cycle = cycle;
        fill_expect.push_back(expect_fill);
        ar_outstanding--;
        if (rresp == RESP_SLVERR) begin
          rd_err_expect.push_back({frb_req[rid].line_addr, OFFSET_W'(0)});
          rd_err_injected++;
        end
      end

      // Take AW and W
      if (awvalid && awready) begin
        if (aw_expect.size() == 0) begin
          check(1'b0, "AW without an accepted write");
        end else begin
          far_wr_req_t req;
          req = aw_expect.pop_front();
          check(int'(awid) == int'(req.wbb), $sformatf(
                "AW ID %0d, expected WBB entry %0d", awid, req.wbb));
          check(awaddr == {req.line_addr, OFFSET_W'(0)}, $sformatf(
                "AW address %h, expected line %h", awaddr, req.line_addr));
          check(awlen == 8'd0 && awsize == 3'd6 && awburst == 2'b01, "AW burst fields");
          aw_unpaired.push_back(int'(req.wbb));
        end
      end
      if (wvalid && wready) begin
        if (w_expect.size() == 0) begin
          check(1'b0, "W without an accepted write");
        end else begin
          int index;
          index = w_expect.pop_front();
          check(wdata == wbb_mem[index], $sformatf("W data differs from WBB entry %0d", index));
          check(wstrb == '1 && wlast, "W strobes or WLAST");
          w_checked++;
          w_unpaired++;
        end
      end

      // Pair AW with W
      while (aw_unpaired.size() > 0 && w_unpaired > 0) begin
        int index;
        index = aw_unpaired.pop_front();
        w_unpaired--;
        wbb_issued[index] = 1'b1;
        wbb_answer_at[index] = latency();
        writes_open.push_back(index);
      end

      // Accept a far write
      if (wr_valid && wr_ready) begin
        aw_expect.push_back(wr_req);
        w_expect.push_back(int'(wr_req.wbb));
        writes_accepted++;
      end

      // Take the B
      if (bvalid && bready) begin
        b_expect_t expect_b;
        check(int'(bid) < WBB_ENTRIES && wbb_issued[bid], $sformatf("B for unknown ID %0d", bid));
        wbb_issued[bid] = 1'b0;
        expect_b.index  = int'(bid);
        expect_b.error  = bresp == RESP_SLVERR;
        expect_b.cycle  = cycle;
        b_expect.push_back(expect_b);
        if (bresp == RESP_SLVERR) begin
          wr_err_expect.push_back({wbb_line[bid], OFFSET_W'(0)});
          wr_err_injected++;
        end
      end
      if (rvalid && rready && bvalid && bready && rresp == RESP_SLVERR && bresp == RESP_SLVERR) begin
        error_pairs++;
      end

      // Offer the next far read
      if (!(rd_valid && !rd_ready)) begin
        far_rd_req_t req;
        rd_valid <= 1'b0;
        if (gen_enable && $urandom_range(0, 99) < read_percent) begin
          req.line_addr = random_line();
          req.mshr = MSHR_W'($urandom);
          req.line = LINE_W'($urandom);
          rd_valid <= 1'b1;
          rd_req   <= req;
          rd_fwd   <= 1'b0;
          if ($urandom_range(0, 99) < fwd_percent) begin
            int source;
            // An unpinned source may be read out afresh
            source = WR_ENTRIES + $urandom_range(0, FWD_SOURCES - 1);
            if (wbb_pins[source] == 0 && $urandom_range(0, 1) == 1) begin
              wbb_mem[source] <= random_data();
              wbb_filled_at[source] = cycle + $urandom_range(0, fill_delay_max);
            end
            wbb_pins[source]++;
            rd_fwd <= 1'b1;
            rd_wbb <= WBB_IDX_W'(source);
          end
        end
      end

      // Offer the next far write
      if (!(wr_valid && !wr_ready)) begin
        int index;
        wr_valid <= 1'b0;
        index = free_wbb();
        if (gen_enable && index >= 0 && $urandom_range(0, 99) < write_percent) begin
          wbb_busy[index] = 1'b1;
          wbb_mem[index]  = random_data();
          wbb_line[index] = random_line();
          wr_valid <= 1'b1;
          wr_req   <= '{line_addr: wbb_line[index], wbb: WBB_IDX_W'(index)};
        end
      end

      // Release one filled FRB entry
      frb_rd_en <= 1'b0;
      near_next = 1'b0;
      if (release_enable && frb_filled.size() > 0 && $urandom_range(0, 99) < release_percent) begin
        int pick;
        pick = $urandom_range(0, frb_filled.size() - 1);
        near_next = 1'b1;
        frb_rd_en  <= 1'b1;
        frb_rd_idx <= FRB_IDX_W'(frb_filled[pick]);
        frb_filled.delete(pick);
      end

      // Pin a filled entry that awaits its near read, as a line with attached reads
      pin_valid <= 1'b0;
      if (frb_filled.size() > 0 && $urandom_range(0, 99) < pin_percent) begin
        int pick;
        pick = frb_filled[$urandom_range(0, frb_filled.size() - 1)];
        if (!frb_pinned[pick] && !(pin_valid && pin_idx == FRB_IDX_W'(pick))) begin
          pin_valid <= 1'b1;
          pin_idx   <= FRB_IDX_W'(pick);
        end
      end

      // Copy from a pinned entry in a cycle without a near read, or unpin it
      attach_rd_en <= 1'b0;
      unpin_valid  <= 1'b0;
      if (pinned_list.size() > 0 && $urandom_range(0, 99) < 40) begin
        int pick;
        pick = $urandom_range(0, pinned_list.size() - 1);
        if ($urandom_range(0, 99) < 40) begin
          unpin_valid <= 1'b1;
          unpin_idx   <= FRB_IDX_W'(pinned_list[pick]);
          pinned_list.delete(pick);
        end else if (!near_next) begin
          attach_rd_en  <= 1'b1;
          attach_rd_idx <= FRB_IDX_W'(pinned_list[pick]);
        end
      end

      // Draw ready
      arready <= $urandom_range(0, 99) < ready_percent;
      awready <= $urandom_range(0, 99) < ready_percent;
      wready  <= $urandom_range(0, 99) < ready_percent;

      // Choose the next R and B
      if (!(rvalid && !rready) && !(bvalid && !bready)) begin
        send_e send_r, send_b;
        int read_id, write_id;
        send_r   = SEND_NONE;
        send_b   = SEND_NONE;
        read_id  = -1;
        write_id = -1;
        if (script_r.size() > 0) begin
          if ((script_r[0] == SEND_NONE || reads_open.size() > 0) &&
              (script_b[0] == SEND_NONE || writes_open.size() > 0) && rready && bready) begin
            send_r = script_r.pop_front();
            send_b = script_b.pop_front();
            if (send_r != SEND_NONE) read_id = take_random(reads_open, 1'b0, 1'b1);
            if (send_b != SEND_NONE) write_id = take_random(writes_open, 1'b0, 1'b0);
          end
        end else if (!hold_responses) begin
          if (rready) read_id = take_random(reads_open, 1'b1, 1'b1);
          if (bready) write_id = take_random(writes_open, 1'b1, 1'b0);
          send_r = $urandom_range(0, 99) < r_err_percent ? SEND_ERROR : SEND_OKAY;
          send_b = $urandom_range(0, 99) < b_err_percent ? SEND_ERROR : SEND_OKAY;
        end
        rvalid <= read_id >= 0;
        bvalid <= write_id >= 0;
        if (read_id >= 0) begin
          rid   <= FAR_ID_W'(read_id);
          rdata <= random_data();
          rresp <= send_r == SEND_ERROR ? RESP_SLVERR : RESP_OKAY;
          rlast <= 1'b1;
        end
        if (write_id >= 0) begin
          bid   <= FAR_ID_W'(write_id);
          bresp <= send_b == SEND_ERROR ? RESP_SLVERR : RESP_OKAY;
        end
      end
    end
  end

  // Phase steps
  task automatic run(input int cycles);
    gen_enable = 1'b1;
    repeat (cycles) @(posedge clk_i);
  endtask

  function automatic bit busy();
    bit wbb_any;
    wbb_any = 1'b0;
    foreach (wbb_busy[i]) wbb_any |= wbb_busy[i];
    return rd_valid || wr_valid || in_use != 0 || wbb_any || script_r.size() != 0 ||
        fill_expect.size() != 0 || b_expect.size() != 0 || fwd_pending.size() != 0 ||
        fwd_copied.size() != 0;
  endfunction

  task automatic drain(input int limit);
    int start;
    gen_enable = 1'b0;
    release_enable = 1'b1;
    hold_responses = 1'b0;
    start = cycle;
    while (busy() && cycle - start < limit) @(posedge clk_i);
    check(cycle - start < limit, "traffic drained in time");
    repeat (16) @(posedge clk_i);
  endtask

  // Judge errors since the last call, then forget the unreported ones
  function automatic void check_errors(input string where);
    $display(
        "  %s: read errors %0d injected, %0d reported; write errors %0d injected, %0d reported",
        where, rd_err_injected - rd_err_injected_base, rd_err_reported - rd_err_reported_base,
        wr_err_injected - wr_err_injected_base, wr_err_reported - wr_err_reported_base);
    check(rd_err_expect.size() == 0, $sformatf(
          "%s: %0d far read errors never reported", where, rd_err_expect.size()));
    check(wr_err_expect.size() == 0, $sformatf(
          "%s: %0d far write errors never reported", where, wr_err_expect.size()));
    rd_err_expect.delete();
    wr_err_expect.delete();
    rd_err_injected_base = rd_err_injected;
    wr_err_injected_base = wr_err_injected;
    rd_err_reported_base = rd_err_reported;
    wr_err_reported_base = wr_err_reported;
  endfunction

  function automatic send_e send_code(input byte code);
    if (code == "E") return SEND_ERROR;
    if (code == "O") return SEND_OKAY;
    return SEND_NONE;
  endfunction

  // Send a response pattern, two characters per cycle (R then B)
  // E sends SLVERR, O sends OKAY and - sends nothing on that channel.
  task automatic send_script(input string pattern, input int repeats);
    for (int n = 0; n < repeats; n++) begin
      for (int i = 0; i + 1 < pattern.len(); i += 2) begin
        script_r.push_back(send_code(pattern[i]));
        script_b.push_back(send_code(pattern[i+1]));
      end
    end
    while (script_r.size() > 0) @(posedge clk_i);
    repeat (24) @(posedge clk_i);
    check_errors(pattern);
  endtask

  task automatic preload(input int reads, input int writes);
    int start;
    hold_responses = 1'b1;
    gen_enable = 1'b1;
    start = cycle;
    while ((reads_open.size() < reads || writes_open.size() < writes) && cycle - start < 2000) begin
      @(posedge clk_i);
    end
    gen_enable = 1'b0;
    start = cycle;
    while ((rd_valid || wr_valid || rd_accepted.size() != 0 || aw_expect.size() != 0 ||
            w_expect.size() != 0) && cycle - start < 200) begin
      @(posedge clk_i);
    end
    check(reads_open.size() >= reads && writes_open.size() >= writes, $sformatf(
          "preloaded %0d reads and %0d writes", reads_open.size(), writes_open.size()));
  endtask

  initial begin
    int count_start;
    process::self().srandom(SEED);
    clear_models();
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    $display("phase 1: random reads, forwards and writes");
    fwd_percent = 25;
    run(20000);
    drain(5000);
    $display("  %0d reads, %0d fills, %0d FRB reads; %0d writes, %0d W beats, %0d B reports",
             reads_accepted, fills_checked, frb_reads_checked, writes_accepted, w_checked,
             b_checked);
    $display("  %0d R and %0d B out of order, peak %0d FRB entries in use", r_reordered,
             b_reordered, in_use_max);
    check(fills_checked > 3000 && fills_checked == reads_accepted, "every read filled");
    check(frb_reads_checked == fills_checked + attach_reads, "every fill read back");
    check(b_checked > 3000 && b_checked == writes_accepted, "every write answered");
    check(r_reordered > 500 && b_reordered > 500, "R and B returned out of order");
    check(rd_err_reported == 0 && wr_err_reported == 0, "no error events without errors");
    $display("  %0d forwards, %0d copied into the FRB", fwd_accepted, fwd_filled_count);
    check(fwd_accepted > 1000 && fwd_filled_count == fwd_accepted, "every forward copied");
    $display("  %0d entries pinned, %0d copies read from them, %0d freed by the unpin", pins,
             attach_reads, unpins_after_near);
    check(pins > 1000 && attach_reads > 1000 && unpins_after_near > 100,
          "pinned entries copied and freed by either event");

    $display("phase 2: heavy backpressure");
    ready_percent = 15;
    latency_min = 1;
    latency_max = 4;
    read_percent = 70;
    write_percent = 70;
    release_percent = 70;
    run(8000);
    drain(5000);
    $display("  %0d AR, %0d AW and %0d W stall cycles", ar_stalls, aw_stalls, w_stalls);
    check(ar_stalls > 1000 && aw_stalls > 1000 && w_stalls > 1000, "channels stalled");

    $display("phase 3: every FRB entry in use");
    fwd_percent = 0;
    ready_percent = 100;
    read_percent = 100;
    write_percent = 0;
    latency_min = 200;
    latency_max = 220;
    release_enable = 1'b0;
    in_use_max = 0;
    ar_outstanding_max = 0;
    full_offers = 0;
    gen_enable = 1'b1;
    repeat (500) @(posedge clk_i);
    $display("  peak %0d entries in use, %0d reads on the AR channel, %0d offers while full",
             in_use_max, ar_outstanding_max, full_offers);
    check(in_use_max == FRB_ENTRIES, "FRB filled to its depth");
    check(ar_outstanding_max == FRB_ENTRIES, "one far read outstanding per FRB entry");
    check(frb_free == 0, "frb_free_o reads zero when full");
    check(full_offers > 200, "reads offered while full");
    release_enable = 1'b1;
    release_percent = 30;
    latency_min = 1;
    latency_max = 30;
    run(2000);
    drain(5000);
    check(frb_free == (FRB_IDX_W + 1)'(FRB_ENTRIES), "every FRB entry free after drain");

    $display("phase 4: random SLVERR on R and B");
    ready_percent = 90;
    latency_min = 1;
    latency_max = 6;
    read_percent = 60;
    write_percent = 60;
    release_percent = 60;
    r_err_percent = 15;
    b_err_percent = 15;
    fwd_percent = 20;
    run(10000);
    drain(5000);
    $display("  %0d fills and %0d B reports flagged, %0d cycles with R and B errors together",
             fill_errors, b_errors, error_pairs);
    check(rd_err_injected > 300 && wr_err_injected > 300, "errors injected");
    check(fill_errors == rd_err_injected, "fill_o.error on every erroring read");
    check(b_errors == wr_err_injected, "b_err_o on every erroring write");
    check(error_pairs > 10, "R and B errors met in one cycle");
    check_errors("random");

    $display("phase 5: R and B errors in the same cycle");
    fwd_percent = 0;
    r_err_percent = 0;
    b_err_percent = 0;
    read_percent = 100;
    write_percent = 100;
    release_percent = 50;
    ready_percent = 100;
    latency_min = 1;
    latency_max = 4;
    count_start = error_pairs;
    preload(60, 60);
    send_script("EE------", 4);
    send_script("OEEO----", 2);
    send_script("EEEE--------", 3);
    send_script("EEEEEEEE----------", 2);
    send_script("EEE-EE-EEE----------", 2);
    send_script("EEOE-EE-EOEE--------", 1);
    drain(2000);
    $display("  %0d cycles with R and B errors together", error_pairs - count_start);
    check(error_pairs - count_start == 26, "directed error pairs sent");
    check_errors("after drain");

    $display("phase 6: forwards beside R beats and far write data");
    read_percent = 100;
    write_percent = 100;
    release_percent = 90;
    ready_percent = 100;
    latency_min = 1;
    latency_max = 3;
    fwd_percent = 50;
    fill_delay_max = 40;
    count_start = fwd_filled_count;
    fwd_early = 0;
    fwd_beside_r = 0;
    run(6000);
    drain(5000);
    $display("  %0d forwards copied, %0d taken before their line was filled, %0d held by an R beat",
             fwd_filled_count - count_start, fwd_early, fwd_beside_r);
    check(fwd_filled_count - count_start > 1000, "forwards copied under full R traffic");
    check(fwd_early > 100, "forwards waited for their line");
    check(fwd_beside_r > 100, "copies held while R beats took the FRB write port");
    check(fwd_filled_count == fwd_accepted, "every forward copied");

    $display("phase 7: reset under traffic");
    fwd_percent = 20;
    r_err_percent = 10;
    b_err_percent = 10;
    read_percent  = 60;
    write_percent = 60;
    ready_percent = 70;
    latency_min   = 1;
    latency_max   = 20;
    run(1000);
    @(negedge clk_i);
    rst_ni = 1'b0;
    gen_enable = 1'b0;
    @(negedge clk_i);
    check(!arvalid && !awvalid && !wvalid && !fill_valid && !b_valid && !rd_err.valid && !wr_err.valid,
          "outputs idle in reset");
    check(frb_free == (FRB_IDX_W + 1)'(FRB_ENTRIES), "frb_free_o reset to the FRB depth");
    clear_models();
    rd_err_injected_base = rd_err_injected;
    wr_err_injected_base = wr_err_injected;
    rd_err_reported_base = rd_err_reported;
    wr_err_reported_base = wr_err_reported;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    count_start = reads_accepted;
    run(4000);
    drain(5000);
    check(reads_accepted - count_start > 1000, "reads flow after reset");
    check_errors("after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "far scheduler test failed");
    $finish;
  end

  initial begin
    #400000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "far scheduler test timed out");
  end

endmodule
