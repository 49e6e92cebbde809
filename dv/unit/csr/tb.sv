// CSR block testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0002;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite = 1'b0;
  logic         [APB_ADDR_W-1:0] paddr = '0;
  logic         [APB_DATA_W-1:0] pwdata = '0;
  logic         [APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          req_valid;
  pipe_req_t                     req;
  logic                          req_ready = 1'b1;
  logic         [    ADDR_W-1:0] maint_lo;
  logic         [    ADDR_W-1:0] maint_hi;
  logic                          maint_last = 1'b0;
  logic         [    GROUPS-1:0] grp_live = '0;
  pipe_events_t                  events = '0;
  logic                          writeback = 1'b0;
  logic                          far_forward = 1'b0;
  logic                          raw_wait = 1'b0;
  err_event_t                    near_err = '0;
  err_event_t                    far_err = '0;
  logic                          dbg_valid = 1'b0;
  dbg_data_t                     dbg_data = '0;
  logic         [           7:0] near_batch_limit;
  logic         [           1:0] near_row_switch = '0;
  logic                          repair = 1'b0;

  plc_csr dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_psel_i        (psel),
      .apb_penable_i     (penable),
      .apb_pwrite_i      (pwrite),
      .apb_paddr_i       (paddr),
      .apb_pwdata_i      (pwdata),
      .apb_pstrb_i       (4'hF),
      .apb_pprot_i       (3'd0),
      .apb_prdata_o      (prdata),
      .apb_pready_o      (pready),
      .apb_pslverr_o     (pslverr),
      .irq_o             (irq),
      .csr_req_valid_o   (req_valid),
      .csr_req_o         (req),
      .csr_req_ready_i   (req_ready),
      .maint_lo_o        (maint_lo),
      .maint_hi_o        (maint_hi),
      .maint_last_i      (maint_last),
      .grp_live_i        (grp_live),
      .events_i          (events),
      .writeback_i       (writeback),
      .far_forward_i     (far_forward),
      .raw_wait_i        (raw_wait),
      .near_rd_err_i     (near_err.kind == ERR_NEAR_RD ? near_err : '0),
      .near_wr_err_i     (near_err.kind == ERR_NEAR_WR ? near_err : '0),
      .far_rd_err_i      (far_err.kind == ERR_FAR_RD ? far_err : '0),
      .far_wr_err_i      (far_err.kind == ERR_FAR_WR ? far_err : '0),
      .dbg_valid_i       (dbg_valid),
      .dbg_data_i        (dbg_data),
      .near_batch_limit_o(near_batch_limit),
      .near_row_switch_i (near_row_switch),
      .repair_i          (repair)
  );

  // Scoreboard
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // Requests accepted by the fake front end
  pipe_req_t accepted[$];
  int unsigned req_ready_pct = 100;

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      accepted.push_back(req);
      if (req.kind inside {REQ_MARKER, REQ_DEBUG}) begin
        check(psel && penable && pready, "marker enters on the cycle its transfer completes");
      end
    end
  end

  always @(negedge clk) req_ready <= $urandom_range(99) < req_ready_pct;

  // APB master
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error, output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error);
    logic [31:0] rdata;
    logic error;
    int waits;
    apb(1'b1, addr, data, rdata, error, waits);
    check(error == expect_error, $sformatf("write 0x%03h PSLVERR %0d", addr, error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value,
                          input logic expect_error);
    logic error;
    int   waits;
    apb(1'b0, addr, '0, value, error, waits);
    check(error == expect_error, $sformatf("read 0x%03h PSLVERR %0d", addr, error));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] value;
    read_reg(addr, value, 1'b0);
    check(value == expected, $sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  // Register map as software sees it
  localparam int unsigned COUNTERS = 21;
  localparam int unsigned HOLE_SLOT = 17;
  localparam logic [31:0] GEOMETRY = {9'd0, 7'(SB_LINES), 3'd0, 5'(TAGS), 3'd0, 5'(SET_W)};

  typedef struct {
    logic [11:0] addr;
    string       name;
    logic [31:0] reset;
    logic [31:0] rw_mask;
  } reg_t;

  reg_t regs[$] = '{
      '{12'h000, "ID", 32'h504C4301, 32'h0},
      '{12'h004, "GEOMETRY", GEOMETRY, 32'h0},
      '{12'h008, "POLICY", 32'h0, 32'h3},
      '{12'h00C, "THRESH", 32'h00302010, 32'h00FFFFFF},
      '{12'h010, "DEFAULT_FP_LO", 32'h0000FFFF, 32'hFFFFFFFF},
      '{12'h014, "DEFAULT_FP_HI", 32'h0, 32'hFFFFFFFF},
      '{12'h018, "NEAR_BATCH", 32'h8, 32'h000000FF},
      '{12'h020, "MAINT_LO_L", 32'h0, 32'hFFFFFFFF},
      '{12'h024, "MAINT_LO_H", 32'h0, 32'h0000FFFF},
      '{12'h028, "MAINT_HI_L", 32'h0, 32'hFFFFFFFF},
      '{12'h02C, "MAINT_HI_H", 32'h0, 32'h0000FFFF},
      '{12'h034, "MAINT_STATUS", 32'h0, 32'h0},
      '{12'h040, "IRQ_ENABLE", 32'h0, 32'h3},
      '{12'h044, "IRQ_STATUS", 32'h0, 32'h0},
      '{12'h048, "ERR_ADDR_L", 32'h0, 32'h0},
      '{12'h04C, "ERR_ADDR_H", 32'h0, 32'h0},
      '{12'h050, "ERR_INFO", 32'h0, 32'h0},
      '{12'h064, "DBG_STATUS", 32'h0, 32'h0}
  };

  logic [11:0] unmapped[14] = '{
      12'h01A,
      12'h01C,
      12'h038,
      12'h03C,
      12'h054,
      12'h05C,
      12'h0A8,
      12'h0FC,
      12'h154,
      12'h158,
      12'h200,
      12'hFFC,
      12'h002,
      12'h101
  };

  // Reset values and access types
  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] pattern;
    $display("registers: reset values and access");
    foreach (regs[i]) expect_reg(regs[i].addr, regs[i].reset, regs[i].name);
    for (int i = 0; i < 16; i++) expect_reg(12'h068 + 12'(4 * i), '0, $sformatf("DBG_DATA%0d", i));
    for (int i = 0; i < COUNTERS; i++) begin
      if (i == HOLE_SLOT) expect_reg(12'h144, 32'(SETS * 256), "HOLE_SLOTS");
      else expect_reg(12'h100 + 12'(4 * i), '0, $sformatf("counter 0x%03h", 32'h100 + 4 * i));
    end
    check(near_batch_limit == 8'd8, "batch limit output at reset");

    // Write-only registers read as zero
    expect_reg(12'h030, '0, "MAINT_CMD");
    expect_reg(12'h060, '0, "DBG_CTRL");

    // Writable fields keep what was written, read-only ones refuse
    foreach (regs[i]) begin
      if (regs[i].addr == 12'h044) continue;
      pattern = regs[i].addr == 12'h008 ? 32'hFFFF_FFFE : 32'hA5C3_96E1 ^ 32'(i);
      if (regs[i].rw_mask != 0) begin
        write_reg(regs[i].addr, pattern, 1'b0);
        expect_reg(regs[i].addr, pattern & regs[i].rw_mask, {regs[i].name, " after write"});
      end else begin
        write_reg(regs[i].addr, pattern, 1'b1);
        expect_reg(regs[i].addr, regs[i].reset, {regs[i].name, " after refused write"});
      end
    end
    for (int i = 0; i < 16; i++) write_reg(12'h068 + 12'(4 * i), '1, 1'b1);
    for (int i = 0; i < COUNTERS; i++) write_reg(12'h100 + 12'(4 * i), '1, 1'b1);
    expect_reg(12'h100, '0, "HITS after refused write");
    expect_reg(12'h148, '0, "ROW_SW_RD after refused write");
    expect_reg(12'h150, '0, "REPAIRS after refused write");

    // Unmapped and unaligned addresses
    foreach (unmapped[i]) begin
      read_reg(unmapped[i], value, 1'b1);
      write_reg(unmapped[i], '1, 1'b1);
    end

    // The batch limit drives its output at once and sends no marker
    accepted.delete();
    write_reg(12'h018, 32'hFFFF_FF03, 1'b0);
    check(near_batch_limit == 8'h03, $sformatf(
          "batch limit output %0d after write", near_batch_limit));
    write_reg(12'h018, 32'h0000_0000, 1'b0);
    check(near_batch_limit == 8'h00, "batch limit output 0 after write");
    expect_reg(12'h018, 32'h0, "NEAR_BATCH after writing 0");
    write_reg(12'h018, 32'h0000_0008, 1'b0);
    repeat (3) @(negedge clk);
    check(accepted.size() == 0, "no marker for NEAR_BATCH writes");

    // Reserved policy value
    write_reg(12'h008, 32'h1, 1'b0);
    write_reg(12'h008, 32'h3, 1'b1);
    expect_reg(12'h008, 32'h1, "POLICY after reserved value");
  endtask

  // Markers wait for the front end
  task automatic test_markers();
    logic [31:0] rdata;
    logic error;
    int waits;
    int start_count;
    $display("markers: payload and hold until accepted");
    accepted.delete();

    // Payload of each marker kind
    write_reg(12'h008, 32'h2, 1'b0);
    write_reg(12'h00C, 32'hFF05_0403, 1'b0);
    write_reg(12'h010, 32'h1234_5678, 1'b0);
    write_reg(12'h014, 32'h9ABC_DEF0, 1'b0);
    check(accepted.size() == 4, $sformatf("%0d markers for 4 writes", accepted.size()));
    if (accepted.size() == 4) begin
      check(
          accepted[0].kind == REQ_MARKER && accepted[0].marker == MARK_POLICY &&
            accepted[0].data == 32'h2,
          "POLICY marker");
      check(
          accepted[1].kind == REQ_MARKER && accepted[1].marker == MARK_THRESH &&
            accepted[1].data == 32'h0005_0403,
          "THRESH marker");
      check(accepted[2].marker == MARK_FP_LO && accepted[2].data == 32'h1234_5678,
            "DEFAULT_FP_LO marker");
      check(accepted[3].marker == MARK_FP_HI && accepted[3].data == 32'h9ABC_DEF0,
            "DEFAULT_FP_HI marker");
    end

    // A refused value sends nothing
    start_count = accepted.size();
    write_reg(12'h008, 32'h3, 1'b1);
    repeat (3) @(negedge clk);
    check(accepted.size() == start_count, "no marker for a refused POLICY write");

    // Hold the front end off and count wait states
    req_ready_pct = 0;
    fork
      begin
        repeat (12) @(negedge clk);
        req_ready_pct = 100;
      end
      apb(1'b1, 12'h00C, 32'h0040_3020, rdata, error, waits);
    join
    check(!error && waits >= 10, $sformatf("THRESH write held for %0d wait states", waits));
    check(accepted.size() == start_count + 1 && accepted[$].data == 32'h0040_3020,
          "held marker entered once");
    expect_reg(12'h00C, 32'h0040_3020, "THRESH after held write");

    // Random backpressure on a burst of markers
    req_ready_pct = 30;
    start_count   = accepted.size();
    for (int i = 0; i < 40; i++) write_reg(12'h010, 32'(i), 1'b0);
    check(accepted.size() == start_count + 40, "every marker entered once under backpressure");
    for (int i = 0; i < 40 && start_count + i < accepted.size(); i++) begin
      check(accepted[start_count+i].data == 32'(i), $sformatf("marker %0d in order", i));
    end
    req_ready_pct = 100;
  endtask

  // Maintenance walk with a fake tag pipeline and write-back engine
  task automatic test_walker();
    logic [31:0] value;
    int steps;
    int markers;
    int last_at;
    $display("walker: %0d steps, busy and interrupt", SETS);
    write_reg(12'h040, 32'h1, 1'b0);
    write_reg(12'h020, 32'h8765_4000, 1'b0);
    write_reg(12'h024, 32'h0000_1234, 1'b0);
    write_reg(12'h028, 32'hFFFF_FFC0, 1'b0);
    write_reg(12'h02C, 32'h0000_5678, 1'b0);
    write_reg(12'h030, 32'h0, 1'b1);
    write_reg(12'h030, 32'h3, 1'b1);
    accepted.delete();
    req_ready_pct = 70;
    write_reg(12'h030, 32'h1, 1'b0);
    check(maint_lo == 48'h1234_8765_4000 && maint_hi == 48'h5678_FFFF_FFC0,
          "range latched at the command");
    expect_reg(12'h034, 32'h1, "MAINT_STATUS busy");
    write_reg(12'h030, 32'h1, 1'b1);

    // Range registers may change while the walk keeps its copy
    write_reg(12'h020, 32'h0, 1'b0);
    write_reg(12'h010, 32'hCAFE, 1'b0);
    check(maint_lo == 48'h1234_8765_4000, "walk range stable after a register write");

    // Wait for the last step, with groups live around it
    last_at = -1;
    for (int cycle = 0; cycle < 20 * SETS && last_at < 0; cycle++) begin
      @(negedge clk);
      foreach (accepted[i])
      if (accepted[i].kind == REQ_MAINT && accepted[i].maint_last) last_at = cycle;
    end
    req_ready_pct = 100;
    steps = 0;
    markers = 0;
    foreach (accepted[i]) begin
      if (accepted[i].kind == REQ_MAINT) begin
        check(
            accepted[i].set == SET_W'(steps) && accepted[i].maint_flush &&
              accepted[i].maint_last == (steps == SETS - 1),
            $sformatf("step %0d payload", steps));
        steps++;
      end else begin
        markers++;
      end
    end
    check(steps == SETS, $sformatf("%0d steps for %0d sets", steps, SETS));
    check(markers == 1, "marker interleaved with the walk");

    // Groups 3 and 5 live at the decision, 7 handed with the last step, 9 much younger
    @(negedge clk);
    grp_live   = 16'h0028;
    maint_last = 1'b1;
    @(negedge clk);
    maint_last = 1'b0;
    grp_live   = 16'h00A8;
    repeat (10) @(negedge clk);
    grp_live = 16'h02A8;
    repeat (10) @(negedge clk);
    grp_live = 16'h02A0;
    repeat (5) @(negedge clk);
    check(!irq, "no interrupt while groups drain");
    expect_reg(12'h034, 32'h1, "busy with groups 5 and 7 live");
    repeat (10) @(negedge clk);
    grp_live = 16'h0280;
    repeat (5) @(negedge clk);
    expect_reg(12'h034, 32'h1, "busy with group 7 of the last step live");
    repeat (10) @(negedge clk);
    grp_live = 16'h0200;
    repeat (3) @(negedge clk);
    expect_reg(12'h034, 32'h0, "idle once the older groups retired");
    expect_reg(12'h044, 32'h1, "IRQ_STATUS.maint");
    check(irq, "interrupt raised when enabled");
    write_reg(12'h040, 32'h0, 1'b0);
    check(!irq, "interrupt masked");
    write_reg(12'h040, 32'h1, 1'b0);
    write_reg(12'h044, 32'h1, 1'b0);
    expect_reg(12'h044, 32'h0, "IRQ_STATUS cleared by writing one");
    check(!irq, "interrupt low after clear");
    grp_live = '0;

    // Invalidate walk with nothing live
    accepted.delete();
    write_reg(12'h030, 32'h2, 1'b0);
    last_at = -1;
    for (int cycle = 0; cycle < 4 * SETS && last_at < 0; cycle++) begin
      @(negedge clk);
      foreach (accepted[i])
      if (accepted[i].kind == REQ_MAINT && accepted[i].maint_last) last_at = cycle;
    end
    check(accepted.size() == SETS && !accepted[0].maint_flush, "invalidate steps");
    repeat (4) @(negedge clk);
    expect_reg(12'h034, 32'h1, "busy until the last step is decided");
    maint_last = 1'b1;
    @(negedge clk);
    maint_last = 1'b0;
    repeat (5) @(negedge clk);
    expect_reg(12'h034, 32'h0, "idle after the last step");
    expect_reg(12'h044, 32'h1, "IRQ_STATUS.maint again");
    write_reg(12'h044, 32'h1, 1'b0);
  endtask

  // Error capture
  task automatic test_errors();
    $display("errors: first capture and interrupt");
    write_reg(12'h040, 32'h2, 1'b0);
    @(negedge clk);
    near_err = '{valid: 1'b1, kind: ERR_NEAR_WR, addr: 48'hABCD_1234_5678};
    far_err  = '{valid: 1'b1, kind: ERR_FAR_RD, addr: 48'h1111_2222_3333};
    @(negedge clk);
    near_err = '0;
    far_err  = '{valid: 1'b1, kind: ERR_FAR_WR, addr: 48'h4444_5555_6666};
    @(negedge clk);
    far_err = '0;
    expect_reg(12'h048, 32'h1234_5678, "ERR_ADDR_L of the first error");
    expect_reg(12'h04C, 32'h0000_ABCD, "ERR_ADDR_H of the first error");
    expect_reg(12'h050, {28'd0, 3'(ERR_NEAR_WR), 1'b1}, "ERR_INFO of the first error");
    expect_reg(12'h044, 32'h2, "IRQ_STATUS.error");
    check(irq, "error interrupt");
    expect_reg(12'h138, 32'd1, "ERR_NEAR_WR");
    expect_reg(12'h13C, 32'd1, "ERR_FAR_RD");
    expect_reg(12'h140, 32'd1, "ERR_FAR_WR");
    write_reg(12'h044, 32'h2, 1'b0);
    expect_reg(12'h050, 32'h0, "ERR_INFO cleared with IRQ_STATUS.error");
    check(!irq, "error interrupt cleared");
    @(negedge clk);
    near_err = '{valid: 1'b1, kind: ERR_NEAR_RD, addr: 48'h0000_0000_0040};
    @(negedge clk);
    near_err = '0;
    expect_reg(12'h050, {28'd0, 3'(ERR_NEAR_RD), 1'b1}, "ERR_INFO captures again");
    expect_reg(12'h048, 32'h40, "ERR_ADDR_L captures again");
    write_reg(12'h044, 32'h2, 1'b0);
    write_reg(12'h040, 32'h0, 1'b0);
  endtask

  // Counters against a running model
  logic [31:0] model         [COUNTERS];
  bit          events_on = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model[i]) model[i] = '0;
      model[HOLE_SLOT] = 32'(SETS * 256);
    end else begin
      model[0] += 32'(events.hit);
      model[1] += 32'(events.sb_miss);
      model[2] += 32'(events.bm_grow);
      model[3] += 32'(events.bm_relocate);
      model[4] += 32'(events.bm_evict);
      model[5] += 32'(events.pred_hit);
      model[6] += 32'(events.pred_miss);
      model[7] += 32'(events.lines_fetched);
      model[8] += 32'(events.lines_used);
      model[9] += 32'(events.lines_unused);
      model[10] += 32'(writeback);
      model[11] += 32'(far_forward);
      model[12] += 32'(raw_wait);
      model[13] += 32'(near_err.valid && near_err.kind == ERR_NEAR_RD);
      model[14] += 32'(near_err.valid && near_err.kind == ERR_NEAR_WR);
      model[15] += 32'(far_err.valid && far_err.kind == ERR_FAR_RD);
      model[16] += 32'(far_err.valid && far_err.kind == ERR_FAR_WR);
      model[17] += 32'(int'(events.hole_delta));
      model[18] += 32'(near_row_switch[0]);
      model[19] += 32'(near_row_switch[1]);
      model[20] += 32'(repair);
    end
  end

  always @(negedge clk) begin
    if (events_on) begin
      events.hit <= 1'($urandom());
      events.sb_miss <= 1'($urandom());
      events.bm_grow <= 1'($urandom());
      events.bm_relocate <= 1'($urandom());
      events.bm_evict <= 1'($urandom());
      events.pred_hit <= 1'($urandom());
      events.pred_miss <= 1'($urandom());
      events.lines_fetched <= COUNT_W'($urandom_range(SB_LINES));
      events.lines_used <= 11'($urandom());
      events.lines_unused <= 11'($urandom());
      events.hole_delta <= ($urandom_range(
          1
      ) == 1) ? -$signed(
          14'($urandom_range(1000))
      ) : $signed(
          14'($urandom_range(1000))
      );
      writeback <= 1'($urandom());
      far_forward <= 1'($urandom());
      raw_wait <= 1'($urandom());
      near_row_switch <= 2'($urandom());
      repair <= 1'($urandom());
    end else begin
      events <= '0;
      writeback <= 1'b0;
      far_forward <= 1'b0;
      raw_wait <= 1'b0;
      near_row_switch <= '0;
      repair <= 1'b0;
    end
  end

  task automatic test_counters();
    $display("counters: random increments");
    for (int round = 0; round < 3; round++) begin
      events_on = 1;
      repeat (500 + 300 * round) @(negedge clk);
      events_on = 0;
      repeat (2) @(negedge clk);
      for (int i = 0; i < COUNTERS; i++) begin
        expect_reg(12'h100 + 12'(4 * i), model[i], $sformatf(
                   "counter 0x%03h round %0d", 32'h100 + 4 * i, round));
      end
    end
  endtask

  // Tag-debug read through the order
  task automatic test_debug();
    dbg_data_t entry;
    logic [127:0] state;
    $display("debug: DBG_CTRL request and DBG_DATA layout");
    accepted.delete();
    entry = '0;
    entry.rank = RANK_W'(5);
    entry.entry.valid = 1'b1;
    entry.entry.level = 2'd2;
    entry.entry.tag = TAG_W'(32'h1_2345);
    entry.entry.start = 8'hC7;
    entry.entry.key = 22'h2A_5A5A;
    for (int j = 0; j < SB_LINES; j++) entry.entry.state[j] = line_state_e'(j % 4);
    dbg_valid = 1'b1;
    dbg_data  = entry;
    @(negedge clk);
    dbg_valid = 1'b0;
    expect_reg(12'h064, 32'h1, "DBG_STATUS.done after a readout");
    write_reg(12'h060, 32'h0000_3005 | 32'((SETS - 1) & 32'h7FF), 1'b0);
    check(
        accepted.size() == 1 && accepted[0].kind == REQ_DEBUG &&
          accepted[0].set == SET_W'(SETS - 1) && accepted[0].dbg_way == WAY_W'(3),
        "debug request payload");
    expect_reg(12'h064, 32'h0, "DBG_STATUS.done cleared by DBG_CTRL");
    repeat (4) @(negedge clk);
    dbg_valid = 1'b1;
    dbg_data  = entry;
    @(negedge clk);
    dbg_valid = 1'b0;
    expect_reg(12'h064, 32'h1, "DBG_STATUS.done");
    state = 128'(entry.entry.state);
    expect_reg(12'h068, 32'h59, "DBG_DATA0");
    expect_reg(12'h06C, 32'h1_2345 & ((1 << TAG_W) - 1), "DBG_DATA1 tag");
    expect_reg(12'h070, 32'hC7, "DBG_DATA2 start");
    expect_reg(12'h074, 32'h2A_5A5A, "DBG_DATA3 key");
    for (int i = 0; i < 4; i++) begin
      expect_reg(12'h078 + 12'(4 * i), state[32*i+:32], $sformatf("DBG_DATA%0d", 4 + i));
    end
    for (int i = 8; i < 16; i++) expect_reg(12'h068 + 12'(4 * i), '0, $sformatf("DBG_DATA%0d", i));
  endtask

  initial begin
    void'($urandom(SEED));
    repeat (3) @(negedge clk);

    // Release reset so that the first setup phase falls in the first cycle after it
    @(posedge clk);
    rst_n = 1'b1;
    test_registers();
    test_markers();
    test_walker();
    test_errors();
    test_counters();
    test_debug();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "csr unit test failed");
    $finish;
  end

  initial begin
    #100ms;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
