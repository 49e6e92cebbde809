// Configuration and status registers

`include "plc_assert.svh"

module plc_csr
  import plc_pkg::*, plc_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    output logic irq_o,

    output logic      csr_req_valid_o,
    output pipe_req_t csr_req_o,
    input  logic      csr_req_ready_i,

    output logic [ADDR_W-1:0] maint_lo_o,
    output logic [ADDR_W-1:0] maint_hi_o,
    input  logic              maint_last_i,
    input  logic [GROUPS-1:0] grp_live_i,

    output logic [REG_NEAR_BATCH_LIMIT_W-1:0] near_batch_limit_o,

    input pipe_events_t       events_i,
    input logic               writeback_i,
    input logic               far_forward_i,
    input logic         [1:0] raw_wait_i,
    input err_event_t         near_rd_err_i,
    input err_event_t         near_wr_err_i,
    input err_event_t         far_rd_err_i,
    input err_event_t         far_wr_err_i,

    input logic [1:0] near_row_switch_i,
    input logic       repair_i,

    input logic      dbg_valid_i,
    input dbg_data_t dbg_data_i
);

  // Register ranges and counter slots
  localparam logic [APB_ADDR_W-1:0] REG_DBG_DATA_LAST =
      REG_DBG_DATA + 12'(4 * (REG_DBG_DATA_COUNT - 1));
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_FIRST = REG_HITS;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_LAST = REG_REPAIRS;

  function automatic int unsigned counter_slot(input logic [APB_ADDR_W-1:0] offset);
    return 32'(offset - REG_COUNTER_FIRST) >> 2;
  endfunction

  localparam int unsigned CNT_HITS = counter_slot(REG_HITS);
  localparam int unsigned CNT_SB_MISSES = counter_slot(REG_SB_MISSES);
  localparam int unsigned CNT_BM_GROW = counter_slot(REG_BM_GROW);
  localparam int unsigned CNT_BM_RELOCATE = counter_slot(REG_BM_RELOCATE);
  localparam int unsigned CNT_BM_EVICT = counter_slot(REG_BM_EVICT);
  localparam int unsigned CNT_PRED_HITS = counter_slot(REG_PRED_HITS);
  localparam int unsigned CNT_PRED_MISSES = counter_slot(REG_PRED_MISSES);
  localparam int unsigned CNT_LINES_FETCHED = counter_slot(REG_LINES_FETCHED);
  localparam int unsigned CNT_LINES_USED = counter_slot(REG_LINES_USED);
  localparam int unsigned CNT_LINES_UNUSED = counter_slot(REG_LINES_UNUSED);
  localparam int unsigned CNT_WRITEBACKS = counter_slot(REG_WRITEBACKS);
  localparam int unsigned CNT_FAR_FORWARDS = counter_slot(REG_FAR_FORWARDS);
  localparam int unsigned CNT_RAW_WAITS = counter_slot(REG_RAW_WAITS);
  localparam int unsigned CNT_ERR_NEAR_RD = counter_slot(REG_ERR_NEAR_RD);
  localparam int unsigned CNT_ERR_NEAR_WR = counter_slot(REG_ERR_NEAR_WR);
  localparam int unsigned CNT_ERR_FAR_RD = counter_slot(REG_ERR_FAR_RD);
  localparam int unsigned CNT_ERR_FAR_WR = counter_slot(REG_ERR_FAR_WR);
  localparam int unsigned CNT_HOLE_SLOTS = counter_slot(REG_HOLE_SLOTS);
  localparam int unsigned CNT_ROW_SW_RD = counter_slot(REG_ROW_SW_RD);
  localparam int unsigned CNT_ROW_SW_WR = counter_slot(REG_ROW_SW_WR);
  localparam int unsigned CNT_REPAIRS = counter_slot(REG_REPAIRS);
  localparam int unsigned COUNTERS = counter_slot(REG_COUNTER_LAST) + 1;

  localparam int unsigned LIVE_WINDOW = 3;
  localparam int unsigned BATCH_W = REG_NEAR_BATCH_LIMIT_W;

  // Reject a geometry outside the supported range
  if (SETS < 64 || SETS > 2048 || (SETS & (SETS - 1)) != 0) begin : g_bad_sets
    $fatal(1, "SETS is %0d, it must be a power of two from 64 to 2048", SETS);
  end
  if (TAGS != 8 && TAGS != 16) begin : g_bad_tags
    $fatal(1, "TAGS is %0d, it must be 8 or 16", TAGS);
  end
  if (SB_LINES != 32 && SB_LINES != 64) begin : g_bad_sb_lines
    $fatal(1, "SB_LINES is %0d, it must be 32 or 64", SB_LINES);
  end

  logic unused_apb;
  assign unused_apb = ^{apb_pstrb_i, apb_pprot_i};

  // Register state
  logic      [           1:0]       policy_q;
  logic      [          23:0]       thresh_q;
  logic      [          31:0]       fp_lo_q;
  logic      [          31:0]       fp_hi_q;
  logic      [   BATCH_W-1:0]       near_batch_q;
  logic      [    ADDR_W-1:0]       maint_lo_q;
  logic      [    ADDR_W-1:0]       maint_hi_q;
  logic      [           1:0]       irq_enable_q;
  logic      [           1:0]       irq_status_q;
  logic                             err_valid_q;
  err_kind_e                        err_kind_q;
  logic      [    ADDR_W-1:0]       err_addr_q;
  logic                             dbg_done_q;
  dbg_data_t                        dbg_data_q;
  logic      [  COUNTERS-1:0][31:0] counter_q;
  logic                             busy_q;

  // Decode the current APB address
  logic                             setup;
  logic                             access;
  logic                             reg_mapped;
  logic                             reg_writable;
  logic                             reg_marker;
  logic                             bad_value;
  logic      [APB_DATA_W-1:0]       read_value;
  logic                             cmd_flush;
  logic                             cmd_invalidate;
  logic                             cmd_ok;

  // Capture late when the setup phase fell inside reset, so no transfer completes unseen
  logic captured_q;

  assign setup = apb_psel_i && (!apb_penable_i || !captured_q);
  assign access = apb_psel_i && apb_penable_i && captured_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) captured_q <= 1'b0;
    else if (apb_pready_o) captured_q <= 1'b0;
    else if (setup) captured_q <= 1'b1;
  end
  assign cmd_flush = apb_pwdata_i[REG_MAINT_CMD_FLUSH_LSB];
  assign cmd_invalidate = apb_pwdata_i[REG_MAINT_CMD_INVALIDATE_LSB];
  assign cmd_ok = cmd_flush ^ cmd_invalidate;

  function automatic logic [31:0] dbg_word(input dbg_data_t data, input int unsigned word);
    logic [127:0] state;
    state = 128'(data.entry.state);
    case (word)
      0: return {24'd0, 4'(data.rank), data.entry.level, 1'b0, data.entry.valid};
      REG_DBG_DATA_TAG: return 32'(data.entry.tag);
      REG_DBG_DATA_START: return 32'(data.entry.start);
      REG_DBG_DATA_KEY: return 32'(data.entry.key);
      REG_DBG_DATA_STATE0, REG_DBG_DATA_STATE0 + 1, REG_DBG_DATA_STATE0 + 2,
          REG_DBG_DATA_STATE0 + 3:
      return state[32*(word-REG_DBG_DATA_STATE0)+:32];
      default: return '0;
    endcase
  endfunction

  always_comb begin
    reg_mapped = 1'b1;
    reg_writable = 1'b0;
    reg_marker = 1'b0;
    bad_value = 1'b0;
    read_value = '0;
    case (apb_paddr_i)
      REG_ID: read_value = REG_ID_RESET;
      REG_GEOMETRY: read_value = {9'd0, 7'(SB_LINES), 3'd0, 5'(TAGS), 3'd0, 5'(SET_W)};
      REG_POLICY: begin
        read_value = 32'(policy_q);
        reg_writable = 1'b1;
        reg_marker = 1'b1;
        bad_value = apb_pwdata_i[1:0] == 2'd3;
      end
      REG_THRESH: begin
        read_value   = 32'(thresh_q);
        reg_writable = 1'b1;
        reg_marker   = 1'b1;
      end
      REG_DEFAULT_FP_LO: begin
        read_value   = fp_lo_q;
        reg_writable = 1'b1;
        reg_marker   = 1'b1;
      end
      REG_DEFAULT_FP_HI: begin
        read_value   = fp_hi_q;
        reg_writable = 1'b1;
        reg_marker   = 1'b1;
      end
      REG_NEAR_BATCH: begin
        read_value   = 32'(near_batch_q);
        reg_writable = 1'b1;
      end
      REG_MAINT_LO_L: begin
        read_value   = maint_lo_q[31:0];
        reg_writable = 1'b1;
      end
      REG_MAINT_LO_H: begin
        read_value   = 32'(maint_lo_q[ADDR_W-1:32]);
        reg_writable = 1'b1;
      end
      REG_MAINT_HI_L: begin
        read_value   = maint_hi_q[31:0];
        reg_writable = 1'b1;
      end
      REG_MAINT_HI_H: begin
        read_value   = 32'(maint_hi_q[ADDR_W-1:32]);
        reg_writable = 1'b1;
      end
      REG_MAINT_CMD: begin
        reg_writable = 1'b1;
        bad_value = !cmd_ok;
      end
      REG_MAINT_STATUS: read_value = 32'(busy_q);
      REG_IRQ_ENABLE: begin
        read_value   = 32'(irq_enable_q);
        reg_writable = 1'b1;
      end
      REG_IRQ_STATUS: begin
        read_value   = 32'(irq_status_q);
        reg_writable = 1'b1;
      end
      REG_ERR_ADDR_L: read_value = err_addr_q[31:0];
      REG_ERR_ADDR_H: read_value = 32'(err_addr_q[ADDR_W-1:32]);
      REG_ERR_INFO: read_value = {28'd0, err_kind_q, err_valid_q};
      REG_DBG_CTRL: begin
        reg_writable = 1'b1;
        reg_marker   = 1'b1;
      end
      REG_DBG_STATUS: read_value = 32'(dbg_done_q);
      default: begin
        reg_mapped = 1'b0;
        if (apb_paddr_i >= REG_DBG_DATA && apb_paddr_i <= REG_DBG_DATA_LAST &&
            apb_paddr_i[1:0] == 2'd0) begin
          reg_mapped = 1'b1;
          read_value = dbg_word(dbg_data_q, 32'(apb_paddr_i[7:2] - REG_DBG_DATA[7:2]));
        end
        if (apb_paddr_i >= REG_COUNTER_FIRST && apb_paddr_i <= REG_COUNTER_LAST &&
            apb_paddr_i[1:0] == 2'd0) begin
          reg_mapped = 1'b1;
          read_value = counter_q[(apb_paddr_i-REG_COUNTER_FIRST)>>2];
        end
      end
    endcase
  end

  // Capture the transfer at its setup phase
  logic                  xfer_error_q;
  logic                  xfer_marker_q;
  logic                  xfer_cmd_q;
  logic [APB_DATA_W-1:0] xfer_rdata_q;
  logic                  setup_error;

  assign setup_error = !reg_mapped || (apb_pwrite_i && (!reg_writable || bad_value));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_error_q <= 1'b0;
      xfer_marker_q <= 1'b0;
      xfer_cmd_q <= 1'b0;
      xfer_rdata_q <= '0;
    end else if (setup) begin
      xfer_error_q <= setup_error;
      xfer_marker_q <= apb_pwrite_i && reg_marker && !setup_error;
      xfer_cmd_q <= apb_pwrite_i && apb_paddr_i == REG_MAINT_CMD;
      xfer_rdata_q <= apb_pwrite_i ? '0 : read_value;
    end
  end

  // Request register shared by markers and walker steps
  logic                  req_valid_q;
  pipe_req_t             req_q;
  logic                  req_is_marker_q;
  logic                  req_fire;
  logic                  req_load;
  logic                  marker_sent_q;
  logic                  marker_want;
  logic                  marker_taken;
  pipe_req_t             marker_req;

  logic                  walking_q;
  logic      [SET_W-1:0] walk_set_q;
  logic                  walk_flush_q;
  logic                  walk_load;
  pipe_req_t             walk_req;

  assign req_fire = req_valid_q && csr_req_ready_i;
  assign req_load = !req_valid_q || csr_req_ready_i;
  assign marker_want = apb_psel_i && apb_pwrite_i && reg_marker && !setup_error && !marker_sent_q;
  assign walk_load = req_load && walking_q && !marker_want;
  assign marker_taken = req_fire && req_is_marker_q;

  // Build the marker or debug request from the written value
  always_comb begin
    marker_req = '0;
    marker_req.kind = REQ_MARKER;
    marker_req.data = apb_pwdata_i;
    case (apb_paddr_i)
      REG_POLICY: begin
        marker_req.marker = MARK_POLICY;
        marker_req.data   = 32'(apb_pwdata_i[1:0]);
      end
      REG_THRESH: begin
        marker_req.marker = MARK_THRESH;
        marker_req.data   = 32'(apb_pwdata_i[23:0]);
      end
      REG_DEFAULT_FP_LO: marker_req.marker = MARK_FP_LO;
      REG_DEFAULT_FP_HI: marker_req.marker = MARK_FP_HI;
      default: begin
        marker_req.kind = REQ_DEBUG;
        marker_req.set = apb_pwdata_i[SET_W-1:0];
        marker_req.dbg_way = apb_pwdata_i[REG_DBG_CTRL_WAY_LSB+:WAY_W];
      end
    endcase
  end

  always_comb begin
    walk_req = '0;
    walk_req.kind = REQ_MAINT;
    walk_req.set = walk_set_q;
    walk_req.maint_flush = walk_flush_q;
    walk_req.maint_last = walk_set_q == SET_W'(SETS - 1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      req_is_marker_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= marker_want || walking_q;
      req_is_marker_q <= marker_want;
      if (marker_want) req_q <= marker_req;
      else if (walking_q) req_q <= walk_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) marker_sent_q <= 1'b0;
    else if (marker_taken) marker_sent_q <= 1'b0;
    else if (req_load && marker_want) marker_sent_q <= 1'b1;
  end

  assign csr_req_valid_o = req_valid_q;
  assign csr_req_o = req_q;

  // Complete the transfer, holding a marker write until it has entered
  logic write_done;

  assign apb_pready_o = access && (!xfer_marker_q || marker_taken);
  assign apb_pslverr_o = access && (xfer_error_q || (xfer_cmd_q && busy_q));
  assign apb_prdata_o = access ? xfer_rdata_q : '0;
  assign write_done = apb_pready_o && !apb_pslverr_o && apb_pwrite_i;

  // Configuration copies and plain registers
  logic maint_start;

  assign maint_start = write_done && apb_paddr_i == REG_MAINT_CMD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_q <= REG_POLICY_RESET[1:0];
      thresh_q <= REG_THRESH_RESET[23:0];
      fp_lo_q <= REG_DEFAULT_FP_LO_RESET;
      fp_hi_q <= REG_DEFAULT_FP_HI_RESET;
      near_batch_q <= REG_NEAR_BATCH_RESET[BATCH_W-1:0];
      maint_lo_q <= '0;
      maint_hi_q <= '0;
      irq_enable_q <= REG_IRQ_RESET[1:0];
    end else if (write_done) begin
      case (apb_paddr_i)
        REG_POLICY: policy_q <= apb_pwdata_i[1:0];
        REG_THRESH: thresh_q <= apb_pwdata_i[23:0];
        REG_DEFAULT_FP_LO: fp_lo_q <= apb_pwdata_i;
        REG_DEFAULT_FP_HI: fp_hi_q <= apb_pwdata_i;
        REG_NEAR_BATCH: near_batch_q <= apb_pwdata_i[REG_NEAR_BATCH_LIMIT_LSB+:BATCH_W];
        REG_MAINT_LO_L: maint_lo_q[31:0] <= apb_pwdata_i;
        REG_MAINT_LO_H: maint_lo_q[ADDR_W-1:32] <= apb_pwdata_i[ADDR_W-33:0];
        REG_MAINT_HI_L: maint_hi_q[31:0] <= apb_pwdata_i;
        REG_MAINT_HI_H: maint_hi_q[ADDR_W-1:32] <= apb_pwdata_i[ADDR_W-33:0];
        REG_IRQ_ENABLE: irq_enable_q <= apb_pwdata_i[1:0];
        default: ;
      endcase
    end
  end

  // Maintenance walker
  logic [ADDR_W-1:0] range_lo_q;
  logic [ADDR_W-1:0] range_hi_q;
  logic              last_seen_q;
  logic [       1:0] window_q;
  logic [GROUPS-1:0] wait_mask_q;
  logic              capture_live;
  logic              maint_done;

  // Groups handed with the last step may show as live a cycle or two after maint_last_i,
  // so the live set is sampled over a short window and only then allowed to drain.
  assign capture_live = maint_last_i || window_q != '0;
  assign maint_done   = busy_q && last_seen_q && !capture_live && wait_mask_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      walking_q <= 1'b0;
      walk_set_q <= '0;
      walk_flush_q <= 1'b0;
      range_lo_q <= '0;
      range_hi_q <= '0;
      last_seen_q <= 1'b0;
      window_q <= '0;
      wait_mask_q <= '0;
    end else begin
      if (maint_start) begin
        busy_q <= 1'b1;
        walking_q <= 1'b1;
        walk_set_q <= '0;
        walk_flush_q <= apb_pwdata_i[0];
        range_lo_q <= maint_lo_q;
        range_hi_q <= maint_hi_q;
        last_seen_q <= 1'b0;
      end
      if (walk_load) begin
        walk_set_q <= walk_set_q + SET_W'(1);
        if (walk_req.maint_last) walking_q <= 1'b0;
      end

      // Track the groups live when the last step was decided
      if (maint_last_i) begin
        last_seen_q <= 1'b1;
        window_q <= 2'(LIVE_WINDOW - 1);
      end else if (window_q != '0) begin
        window_q <= window_q - 2'd1;
      end
      wait_mask_q <= (wait_mask_q & grp_live_i) | (capture_live ? grp_live_i : '0);

      if (maint_done) busy_q <= 1'b0;
    end
  end

  assign maint_lo_o = range_lo_q;
  assign maint_hi_o = range_hi_q;
  assign near_batch_limit_o = near_batch_q;

  // Interrupts and error capture
  logic                   err_event;
  err_kind_e              err_first_kind;
  logic      [ADDR_W-1:0] err_first_addr;
  logic                   err_clear;

  // Capture the first of the errors of one cycle in port order
  err_event_t [3:0] errors;

  assign errors = {far_wr_err_i, far_rd_err_i, near_wr_err_i, near_rd_err_i};

  always_comb begin
    err_event = 1'b0;
    err_first_kind = ERR_NONE;
    err_first_addr = '0;
    for (int e = 3; e >= 0; e--) begin
      if (errors[e].valid) begin
        err_event = 1'b1;
        err_first_kind = errors[e].kind;
        err_first_addr = errors[e].addr;
      end
    end
  end

  assign err_clear = write_done && apb_paddr_i == REG_IRQ_STATUS && apb_pwdata_i[REG_IRQ_ERROR_LSB];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= REG_IRQ_RESET[1:0];
      err_valid_q  <= 1'b0;
      err_kind_q   <= ERR_NONE;
      err_addr_q   <= '0;
    end else begin
      if (write_done && apb_paddr_i == REG_IRQ_STATUS) begin
        irq_status_q <= irq_status_q & ~apb_pwdata_i[1:0];
      end
      if (maint_done) irq_status_q[REG_IRQ_MAINT_LSB] <= 1'b1;
      if (err_event) irq_status_q[REG_IRQ_ERROR_LSB] <= 1'b1;

      if (err_clear) begin
        err_valid_q <= 1'b0;
        err_kind_q  <= ERR_NONE;
      end
      if (err_event && (!err_valid_q || err_clear)) begin
        err_valid_q <= 1'b1;
        err_kind_q  <= err_first_kind;
        err_addr_q  <= err_first_addr;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Tag-debug readout
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_done_q <= 1'b0;
      dbg_data_q <= '0;
    end else begin
      if (dbg_valid_i) begin
        dbg_done_q <= 1'b1;
        dbg_data_q <= dbg_data_i;
      end
      if (marker_taken && req_q.kind == REQ_DEBUG) dbg_done_q <= 1'b0;
    end
  end

  // Event counters
  logic [COUNTERS-1:0][31:0] counter_step;

  function automatic logic [31:0] error_count(input err_kind_e kind);
    logic [31:0] count;
    count = '0;
    for (int e = 0; e < 4; e++) count = count + 32'(errors[e].valid && errors[e].kind == kind);
    return count;
  endfunction

  always_comb begin
    counter_step = '0;
    counter_step[CNT_HITS] = 32'(events_i.hit);
    counter_step[CNT_SB_MISSES] = 32'(events_i.sb_miss);
    counter_step[CNT_BM_GROW] = 32'(events_i.bm_grow);
    counter_step[CNT_BM_RELOCATE] = 32'(events_i.bm_relocate);
    counter_step[CNT_BM_EVICT] = 32'(events_i.bm_evict);
    counter_step[CNT_PRED_HITS] = 32'(events_i.pred_hit);
    counter_step[CNT_PRED_MISSES] = 32'(events_i.pred_miss);
    counter_step[CNT_LINES_FETCHED] = 32'(events_i.lines_fetched);
    counter_step[CNT_LINES_USED] = 32'(events_i.lines_used);
    counter_step[CNT_LINES_UNUSED] = 32'(events_i.lines_unused);
    counter_step[CNT_WRITEBACKS] = 32'(writeback_i);
    counter_step[CNT_FAR_FORWARDS] = 32'(far_forward_i);
    counter_step[CNT_RAW_WAITS] = 32'(raw_wait_i[0]) + 32'(raw_wait_i[1]);
    counter_step[CNT_ERR_NEAR_RD] = error_count(ERR_NEAR_RD);
    counter_step[CNT_ERR_NEAR_WR] = error_count(ERR_NEAR_WR);
    counter_step[CNT_ERR_FAR_RD] = error_count(ERR_FAR_RD);
    counter_step[CNT_ERR_FAR_WR] = error_count(ERR_FAR_WR);
    counter_step[CNT_HOLE_SLOTS] = 32'(signed'(events_i.hole_delta));
    counter_step[CNT_ROW_SW_RD] = 32'(near_row_switch_i[0]);
    counter_step[CNT_ROW_SW_WR] = 32'(near_row_switch_i[1]);
    counter_step[CNT_REPAIRS] = 32'(repair_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= {COUNTERS{REG_COUNTER_RESET}};
      counter_q[CNT_HOLE_SLOTS] <= REG_HOLE_SLOTS_RESET;
    end else begin
      for (int i = 0; i < COUNTERS; i++) counter_q[i] <= counter_q[i] + counter_step[i];
    end
  end

  // Checks
  `PLC_ASSERT(a_req_stable, csr_req_valid_o && !csr_req_ready_i |=> csr_req_valid_o && $stable
                            (csr_req_o))
  `PLC_ASSERT(a_range_stable, busy_q && !maint_start |=> $stable({maint_lo_o, maint_hi_o}))
  `PLC_ASSERT(a_last_in_walk, maint_last_i |-> busy_q && !walking_q)
  `PLC_ASSERT(a_marker_in_access, marker_taken |-> access && xfer_marker_q)
  `PLC_ASSERT(a_penable_after_setup, access |-> $past(apb_psel_i))
  `PLC_ASSERT_KNOWN(a_pready_known, apb_pready_o)

endmodule
