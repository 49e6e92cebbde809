// Near scheduler unit testbench

`timescale 1ns / 1ps

module tb;
  import plc_pkg::*;

  localparam int unsigned PRODUCERS = 4;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned SEED = 32'h5eed_0001;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // Producer ports
  logic [PRODUCERS-1:0] in_valid;
  near_req_t in_req[PRODUCERS];
  logic [PRODUCERS-1:0] in_ready;

  // Near AXI
  logic [NEAR_ID_W-1:0] awid, arid, bid, rid;
  logic [NEAR_AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready;
  logic rvalid, rready, rlast;
  logic [DATA_W-1:0] wdata, rdata;
  logic [STRB_W-1:0] wstrb;

  // Buffer ports
  logic wdb_rd_en, frb_rd_en, move_rd_en;
  logic [ WDB_IDX_W-1:0] wdb_rd_idx;
  logic [ FRB_IDX_W-1:0] frb_rd_idx;
  logic [MOVE_IDX_W-1:0] move_rd_idx;
  logic [DATA_W-1:0] wdb_rd_data, frb_rd_data, move_rd_data;
  logic [STRB_W-1:0] wdb_rd_strb;
  logic rbuf_wr_en, rbuf_wr_err, wbb_wr_en, move_wr_en;
  logic [RBUF_IDX_W-1:0] rbuf_wr_idx;
  logic [ WBB_IDX_W-1:0] wbb_wr_idx;
  logic [MOVE_IDX_W-1:0] move_wr_idx;
  logic [DATA_W-1:0] rbuf_wr_data, wbb_wr_data, move_wr_data;
  logic wr_ack_valid, wr_ack_err;
  logic [WDB_IDX_W-1:0] wr_ack_idx;
  logic [1:0] raw_wait;
  logic [7:0] batch_limit = 8'd8;
  logic [1:0] row_switch;
  err_event_t rd_err;
  err_event_t wr_err;

  plc_near_sched u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hit_valid_i     (in_valid[0]),
      .hit_req_i       (in_req[0]),
      .hit_ready_o     (in_ready[0]),
      .held_valid_i    (in_valid[1]),
      .held_req_i      (in_req[1]),
      .held_ready_o    (in_ready[1]),
      .mov_valid_i     (in_valid[2]),
      .mov_req_i       (in_req[2]),
      .mov_ready_o     (in_ready[2]),
      .wbr_valid_i     (in_valid[3]),
      .wbr_req_i       (in_req[3]),
      .wbr_ready_o     (in_ready[3]),
      .m_near_awid_o   (awid),
      .m_near_awaddr_o (awaddr),
      .m_near_awlen_o  (awlen),
      .m_near_awsize_o (awsize),
      .m_near_awburst_o(awburst),
      .m_near_awvalid_o(awvalid),
      .m_near_awready_i(awready),
      .m_near_wdata_o  (wdata),
      .m_near_wstrb_o  (wstrb),
      .m_near_wlast_o  (wlast),
      .m_near_wvalid_o (wvalid),
      .m_near_wready_i (wready),
      .m_near_bid_i    (bid),
      .m_near_bresp_i  (bresp),
      .m_near_bvalid_i (bvalid),
      .m_near_bready_o (bready),
      .m_near_arid_o   (arid),
      .m_near_araddr_o (araddr),
      .m_near_arlen_o  (arlen),
      .m_near_arsize_o (arsize),
      .m_near_arburst_o(arburst),
      .m_near_arvalid_o(arvalid),
      .m_near_arready_i(arready),
      .m_near_rid_i    (rid),
      .m_near_rdata_i  (rdata),
      .m_near_rresp_i  (rresp),
      .m_near_rlast_i  (rlast),
      .m_near_rvalid_i (rvalid),
      .m_near_rready_o (rready),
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
      .batch_limit_i   (batch_limit),
      .row_switch_o    (row_switch),
      .raw_wait_o      (raw_wait),
      .rd_err_o        (rd_err),
      .wr_err_o        (wr_err)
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
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // Test knobs, changed per phase
  int gen_percent = 60;  // chance a producer offers a new op
  int write_percent = 40;
  int slot_span = 6;  // slots per set used for traffic
  bit distinct_slots = 1'b0;
  bit reads_only = 1'b0;
  bit writes_only = 1'b0;
  int ready_percent = 80;  // memory AR, AW and W ready
  int lat_min = 2;
  int lat_max = 40;
  int r_err_percent = 0;
  int b_err_percent = 0;
  bit gen_enable = 1'b0;
  int next_slot = 0;
  int row_count = 2;  // rows (sets) used for traffic
  int hot_percent = 0;  // chance an op goes to the first row
  logic [PRODUCERS-1:0] producer_mask = '1;  // producers that offer ops

  // Sets used for traffic
  function automatic logic [SET_W-1:0] pick_set();
    int sel;
    sel = $urandom_range(0, 99) < hot_percent ? 0 : $urandom_range(0, row_count - 1);
    if (sel == 1) return SET_W'(SETS - 1);
    return SET_W'((5 + 3 * sel) % SETS);
  endfunction

  // Buffer pools (1 = free)
  bit rbuf_free[];
  bit wbb_free[];
  bit mdst_free[];
  bit wdb_free[];
  bit frb_free[];
  bit msrc_free[];

  // Source buffer contents
  logic [DATA_W-1:0] wdb_mem[WDB_ENTRIES];
  logic [STRB_W-1:0] wdb_strb[WDB_ENTRIES];
  logic [DATA_W-1:0] frb_mem[FRB_ENTRIES];
  logic [DATA_W-1:0] msrc_mem[MOVE_ENTRIES];

  // Expected read results per destination
  logic [DATA_W-1:0] rbuf_expect[RBUF_ENTRIES];
  logic [DATA_W-1:0] wbb_expect[WBB_ENTRIES];
  logic [DATA_W-1:0] mdst_expect[MOVE_ENTRIES];
  bit rbuf_expect_err[RBUF_ENTRIES];

  // Reference and near memory contents, by slot number
  logic [DATA_W-1:0] ref_mem[int];
  logic [DATA_W-1:0] near_mem[int];

  function automatic logic [DATA_W-1:0] initial_data(input int key);
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = 32'(key) * 32'h9e37_79b9 + 32'(i);
    return value;
  endfunction

  function automatic int slot_key(input logic [SET_W-1:0] set, input logic [SLOT_W-1:0] slot);
    return int'(set) * ROW_SLOTS + int'(slot);
  endfunction

  function automatic logic [DATA_W-1:0] read_ref(input int key);
    if (!ref_mem.exists(key)) ref_mem[key] = initial_data(key);
    return ref_mem[key];
  endfunction

  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] old, input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] value;
    value = old;
    for (int b = 0; b < STRB_W; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int take_free(ref bit pool[], input int size);
    int start;
    start = $urandom_range(0, size - 1);
    for (int i = 0; i < size; i++) begin
      int index;
      index = (start + i) % size;
      if (pool[index]) begin
        pool[index] = 1'b0;
        return index;
      end
    end
    return -1;
  endfunction

  // Build one op for a producer, or return 0 when no buffer is free
  function automatic bit make_op(input int producer, output near_req_t op);
    int index;
    bit write;
    op = '0;
    write = writes_only || (!reads_only && $urandom_range(0, 99) < write_percent);
    if (producer == 3) write = 1'b0;
    if (distinct_slots) begin
      op.set  = SET_W'(next_slot / ROW_SLOTS);
      op.slot = SLOT_W'(next_slot % ROW_SLOTS);
    end else begin
      op.set  = pick_set();
      op.slot = SLOT_W'($urandom_range(0, slot_span - 1));
    end
    op.write = write;
    index = -1;
    if (!write) begin
      unique case (producer)
        0, 1: begin
          op.buffer = NBUF_RBUF;
          index = take_free(rbuf_free, RBUF_ENTRIES);
        end
        2: begin
          op.buffer = NBUF_MOVE;
          index = take_free(mdst_free, MOVE_ENTRIES);
        end
        default: begin
          op.buffer = NBUF_WBB;
          index = take_free(wbb_free, WBB_ENTRIES);
        end
      endcase
    end else if (producer < 2) begin
      op.buffer = NBUF_WDB;
      index = take_free(wdb_free, WDB_ENTRIES);
      if (index >= 0) begin
        wdb_mem[index]  = random_data();
        wdb_strb[index] = $urandom_range(0, 1) ? '1 : {$urandom, $urandom};
      end
    end else if ($urandom_range(0, 1) == 0) begin
      op.buffer = NBUF_FRB;
      index = take_free(frb_free, FRB_ENTRIES);
      if (index >= 0) frb_mem[index] = random_data();
    end else begin
      op.buffer = NBUF_MOVE;
      index = take_free(msrc_free, MOVE_ENTRIES);
      if (index >= 0) msrc_mem[index] = random_data();
    end
    if (index < 0) return 1'b0;
    op.index = BUF_IDX_W'(index);
    if (distinct_slots) next_slot = (next_slot + 1) % (SETS * ROW_SLOTS);
    return 1'b1;
  endfunction

  // Ordering monitor, per slot in acceptance order
  typedef struct {
    int seq;
    bit write;
    bit issued;
    bit done;
    bit picked;
    int waited;
  } order_t;

  order_t slot_ops[int][$];
  int seq_counter = 0;
  int rd_id_seq[NEAR_RD_MAX];
  int rd_id_key[NEAR_RD_MAX];
  int wr_id_seq[NEAR_WR_MAX];
  int wr_id_key[NEAR_WR_MAX];

  // Mark the oldest unissued op of a kind at a slot, checking what it waits for
  function automatic int issue_op(input int key, input bit write);
    bit older_busy;
    older_busy = 1'b0;
    foreach (slot_ops[key][i]) begin
      if (!slot_ops[key][i].issued && slot_ops[key][i].write == write) begin
        slot_ops[key][i].issued = 1'b1;
        check(!older_busy, $sformatf(
              "%s of slot %0d issued before an older conflicting op completed",
              write ? "write" : "read",
              key
              ));
        return slot_ops[key][i].seq;
      end
      if (!slot_ops[key][i].done && (slot_ops[key][i].write || write)) older_busy = 1'b1;
    end
    check(1'b0, $sformatf("no accepted op matches issue at slot %0d", key));
    return -1;
  endfunction

  function automatic void finish_op(input int key, input int seq);
    foreach (slot_ops[key][i]) if (slot_ops[key][i].seq == seq) slot_ops[key][i].done = 1'b1;
    while (slot_ops[key].size() > 0 && slot_ops[key][0].done) void'(slot_ops[key].pop_front());
    if (slot_ops[key].size() == 0) slot_ops.delete(key);
  endfunction

  // Row batching model, per channel (0 read, 1 write)
  // Ops are picked when the scheduler issues them, one cycle before ARVALID or AWVALID.
  typedef struct {
    int key;
    int index;
    int seq;
  } cand_t;

  bit row_valid[2];
  int row_open[2];
  int row_run[2];
  int model_switches[2];
  int switch_pulses[2];
  int preferred_picks = 0;
  int row_choices = 0;
  int forced_switches = 0;
  int picks_checked = 0;
  int wait_worst = 0;
  bit bypass_pending[2];
  int bypass_key[2];

  // An allowed op waits at most this many issues on its channel
  function automatic int wait_bound();
    return QUEUE_DEPTH * (batch_limit > 8'd1 ? int'(batch_limit) : 1) - 1;
  endfunction

  // Ops of one kind that the per-slot ordering rules allow to issue now
  function automatic void allowed_ops(input bit write, ref cand_t list[$]);
    list.delete();
    foreach (slot_ops[key]) begin
      bit older_unpicked;
      bit older_busy;
      bit older_write_busy;
      older_unpicked = 1'b0;
      older_busy = 1'b0;
      older_write_busy = 1'b0;
      foreach (slot_ops[key][i]) begin
        if (!slot_ops[key][i].picked) begin
          if (slot_ops[key][i].write == write && !older_unpicked &&
              !(write ? older_busy : older_write_busy)) begin
            list.push_back('{key, i, slot_ops[key][i].seq});
          end
          older_unpicked = 1'b1;
        end else if (!slot_ops[key][i].done) begin
          older_busy = 1'b1;
          if (slot_ops[key][i].write) older_write_busy = 1'b1;
        end
      end
    end
  endfunction

  function automatic int unpicked_ops();
    int count;
    count = 0;
    foreach (slot_ops[key]) foreach (slot_ops[key][i]) if (!slot_ops[key][i].picked) count++;
    return count;
  endfunction

  // Move the open row of a channel to the row of a picked op
  function automatic void open_row(input bit write, input int key);
    int row;
    row = key / ROW_SLOTS;
    if (row_valid[write] && row == row_open[write]) begin
      row_run[write]++;
    end else begin
      if (row_valid[write]) model_switches[write]++;
      row_run[write] = 1;
    end
    row_valid[write] = 1'b1;
    row_open[write]  = row;
  endfunction

  // Check one issue from the queue against the batching rule
  function automatic void check_pick(input bit write, input int key);
    cand_t list[$];
    int found;
    int oldest;
    int in_row;
    int other;
    int want;
    string kind;
    kind = write ? "write" : "read";
    allowed_ops(write, list);
    found  = -1;
    oldest = -1;
    in_row = -1;
    other  = -1;
    foreach (list[i]) begin
      bit same;
      same = row_valid[write] && list[i].key / ROW_SLOTS == row_open[write];
      if (list[i].key == key) found = i;
      if (oldest < 0 || list[i].seq < list[oldest].seq) oldest = i;
      if (same && (in_row < 0 || list[i].seq < list[in_row].seq)) in_row = i;
      if (!same && (other < 0 || list[i].seq < list[other].seq)) other = i;
    end
    check(found >= 0, $sformatf("%s issued to slot %0d while not allowed", kind, key));
    if (found < 0) return;

    // Expected pick
    if (in_row >= 0 && in_row != oldest) row_choices++;
    if (batch_limit <= 8'd1 || in_row < 0) begin
      want = oldest;
    end else if (row_run[write] >= int'(batch_limit) && other >= 0) begin
      want = other;
      forced_switches++;
    end else begin
      want = in_row;
      if (in_row != oldest) preferred_picks++;
    end
    check(found == want, $sformatf(
          "%s pick: slot %0d issued, slot %0d expected (open row %0d, run %0d, limit %0d)",
          kind,
          key,
          list[want].key,
          row_open[write],
          row_run[write],
          batch_limit
          ));
    picks_checked++;

    // Every other allowed op waited one more issue
    foreach (list[i]) begin
      if (i != found) begin
        int waited;
        slot_ops[list[i].key][list[i].index].waited++;
        waited = slot_ops[list[i].key][list[i].index].waited;
        if (waited > wait_worst) wait_worst = waited;
        check(waited <= wait_bound(), $sformatf(
              "%s of slot %0d waited %0d issues, bound %0d", kind, list[i].key, waited, wait_bound()
              ));
      end
    end
    slot_ops[key][list[found].index].picked = 1'b1;
    open_row(write, key);
  endfunction

  // Mark the op that bypassed the empty queue, once its acceptance is recorded
  function automatic void finish_bypass(input bit write);
    bit marked;
    marked = 1'b0;
    foreach (slot_ops[bypass_key[write]][i]) begin
      if (!marked && !slot_ops[bypass_key[write]][i].picked &&
          slot_ops[bypass_key[write]][i].write == write) begin
        slot_ops[bypass_key[write]][i].picked = 1'b1;
        marked = 1'b1;
      end
    end
    check(marked, $sformatf("bypass issue at slot %0d matches no accepted op", bypass_key[write]));
    open_row(write, bypass_key[write]);
    bypass_pending[write] = 1'b0;
  endfunction

  // Sample the scheduler's issues before this edge changes any state
  function automatic void sample_issues();
    bit issue[2];
    int key  [2];
    issue[0] = u_dut.issue_rd;
    issue[1] = u_dut.issue_wr;
    key[0]   = slot_key(u_dut.cand_rd.set, u_dut.cand_rd.slot);
    key[1]   = slot_key(u_dut.cand_wr.set, u_dut.cand_wr.slot);
    for (int w = 0; w < 2; w++) begin
      if (!issue[w]) continue;
      if (u_dut.q_empty) begin
        check(unpicked_ops() == 0, "bypass issue while ops wait");
        bypass_pending[w] = 1'b1;
        bypass_key[w] = key[w];
      end else begin
        check_pick(w[0], key[w]);
      end
    end
  endfunction

  // Near memory model
  typedef struct {
    int id;
    int key;
    int sample_at;
    int answer_at;
    bit sampled;
    logic [DATA_W-1:0] data;
    bit error;
  } mem_read_t;

  typedef struct {
    int id;
    int key;
    int apply_at;
    int answer_at;
    bit applied;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit error;
  } mem_write_t;

  mem_read_t reads[$];
  mem_write_t writes[$];
  int aw_queue[$];
  int aw_id_queue[$];
  logic [DATA_W-1:0] w_data_queue[$];
  logic [STRB_W-1:0] w_strb_queue[$];
  bit rd_id_busy[NEAR_RD_MAX];
  bit wr_id_busy[NEAR_WR_MAX];
  int rd_outstanding = 0;
  int wr_outstanding = 0;
  int rd_outstanding_max = 0;
  int wr_outstanding_max = 0;

  function automatic int addr_key(input logic [NEAR_AXI_ADDR_W-1:0] addr);
    return int'(addr >> OFFSET_W);
  endfunction

  function automatic logic [DATA_W-1:0] mem_get(input int key);
    if (!near_mem.exists(key)) near_mem[key] = initial_data(key);
    return near_mem[key];
  endfunction

  // Latency and counting state
  bit taken[PRODUCERS];
  int accept_cycle[int];
  int ar_latency_max = 0;
  int aw_latency_max = 0;
  bit measure_latency = 1'b0;
  int accepts = 0;
  int offered_cycles = 0;
  int missed_cycles = 0;
  bit measure_rate = 1'b0;
  int waits[PRODUCERS];
  int wait_max = 0;
  int raw_pulses = 0;
  int rr_model = 0;
  int pair_cycles = 0;
  int pair_missed = 0;
  int dual_accepts = 0;
  int same_slot_pairs = 0;
  int err_events[$];
  logic [ADDR_W-1:0] err_addrs[$];
  int rd_expected_errors = 0;
  int wr_expected_errors = 0;
  int ack_errors = 0;
  int rbuf_errors = 0;
  int reads_checked = 0;
  int acks_seen = 0;
  int writes_wdb = 0;

  // Registered source reads
  always @(posedge clk_i) begin
    if (wdb_rd_en) begin
      wdb_rd_data <= wdb_mem[wdb_rd_idx];
      wdb_rd_strb <= wdb_strb[wdb_rd_idx];
    end
    if (frb_rd_en) frb_rd_data <= frb_mem[frb_rd_idx];
    if (move_rd_en) move_rd_data <= msrc_mem[move_rd_idx];
  end

  // Monitor every handshake at the clock edge
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      sample_issues();

      // Accepted ops update the reference
      if (measure_rate && in_valid != '0) begin
        offered_cycles++;
        if ((in_valid & in_ready) == '0) missed_cycles++;
      end
      if (measure_rate && $countones(in_valid) >= 2) begin
        pair_cycles++;
        if ($countones(in_valid & in_ready) < 2) pair_missed++;
      end

      // Count accepts of others while a producer waits
      for (int p = 0; p < PRODUCERS; p++) begin
        if (in_valid[p] && !in_ready[p] && (in_valid & in_ready) != '0) begin
          waits[p]++;
          if (waits[p] > wait_max) wait_max = waits[p];
        end
      end

      // Check the grants against round-robin order and record them oldest first
      begin
        int granted [$];
        int offered;
        granted.delete();
        offered = 0;
        for (int k = 0; k < PRODUCERS; k++) begin
          int p;
          p = (rr_model + k) % PRODUCERS;
          if (!in_valid[p]) continue;
          check(!in_ready[p] || (offered == granted.size() && granted.size() < 2), $sformatf(
                "producer %0d grant out of round-robin order (pointer %0d)", p, rr_model));
          offered++;
          if (in_ready[p]) granted.push_back(p);
        end
        check((in_ready & ~in_valid) == '0, "ready without valid");
        if (granted.size() > 0) rr_model = (granted[$] + 1) % PRODUCERS;
        if (granted.size() == 2) begin
          dual_accepts++;
          if (in_req[granted[0]].set == in_req[granted[1]].set &&
              in_req[granted[0]].slot == in_req[granted[1]].slot) begin
            same_slot_pairs++;
          end
        end
        foreach (granted[g]) begin
          near_req_t op;
          int key;
          int p;
          p = granted[g];
          op = in_req[p];
          key = slot_key(op.set, op.slot);
          waits[p] = 0;
          taken[p] = 1'b1;
          accepts++;
          accept_cycle[key] = cycle;
          slot_ops[key].push_back('{seq_counter, op.write, 1'b0, 1'b0, 1'b0, 0});
          seq_counter++;
          if (op.write) begin
            unique case (op.buffer)
              NBUF_WDB: begin
                ref_mem[key] = merge(read_ref(key), wdb_mem[op.index], wdb_strb[op.index]);
                writes_wdb++;
              end
              NBUF_FRB: ref_mem[key] = frb_mem[op.index];
              default:  ref_mem[key] = msrc_mem[op.index];
            endcase
          end else begin
            unique case (op.buffer)
              NBUF_RBUF: begin
                rbuf_expect[op.index] = read_ref(key);
                rbuf_expect_err[op.index] = 1'b0;
              end
              NBUF_WBB: wbb_expect[op.index] = read_ref(key);
              default:  mdst_expect[op.index] = read_ref(key);
            endcase
          end
        end
      end

      for (int w = 0; w < 2; w++) if (bypass_pending[w]) finish_bypass(w[0]);
      if (row_switch[0]) switch_pulses[0]++;
      if (row_switch[1]) switch_pulses[1]++;

      // Source reads free FRB and move entries
      if (frb_rd_en) frb_free[frb_rd_idx] = 1'b1;
      if (move_rd_en) msrc_free[move_rd_idx] = 1'b1;

      // Address and data channels
      if (arvalid && arready) begin
        int key;
        int answer;
        key = addr_key(araddr);
        check(arid < NEAR_ID_W'(NEAR_RD_MAX) && !rd_id_busy[arid],
              "AR ID reused while outstanding");
        check(arlen == 0 && arsize == 3'd6 && arburst == 2'b01, "AR burst fields");
        rd_id_busy[arid[5:0]] = 1'b1;
        rd_id_seq[arid[5:0]]  = issue_op(key, 1'b0);
        rd_id_key[arid[5:0]]  = key;
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
        if (measure_latency && accept_cycle.exists(key)) begin
          if (cycle - accept_cycle[key] > ar_latency_max)
            ar_latency_max = cycle - accept_cycle[key];
        end
        answer = cycle + $urandom_range(lat_min, lat_max);
        reads.push_back('{int'(arid), key, cycle + $urandom_range(0, answer - cycle), answer, 1'b0,
                        '0, $urandom_range(0, 99) < r_err_percent});
      end
      if (awvalid && awready) begin
        int key;
        key = addr_key(awaddr);
        check(awid < NEAR_ID_W'(NEAR_WR_MAX) && !wr_id_busy[awid],
              "AW ID reused while outstanding");
        check(awlen == 0 && awsize == 3'd6 && awburst == 2'b01, "AW burst fields");
        wr_id_busy[awid[5:0]] = 1'b1;
        wr_id_seq[awid[5:0]]  = issue_op(key, 1'b1);
        wr_id_key[awid[5:0]]  = key;
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
        if (measure_latency && accept_cycle.exists(key)) begin
          if (cycle - accept_cycle[key] > aw_latency_max)
            aw_latency_max = cycle - accept_cycle[key];
        end
        aw_queue.push_back(key);
        aw_id_queue.push_back(int'(awid));
      end
      if (wvalid && wready) begin
        check(wlast, "WLAST low");
        w_data_queue.push_back(wdata);
        w_strb_queue.push_back(wstrb);
      end
      while (aw_queue.size() > 0 && w_data_queue.size() > 0) begin
        int answer;
        answer = cycle + $urandom_range(lat_min, lat_max);
        writes.push_back('{aw_id_queue.pop_front(), aw_queue.pop_front(),
                         cycle + $urandom_range(0, answer - cycle), answer, 1'b0,
                         w_data_queue.pop_front(), w_strb_queue.pop_front(),
                         $urandom_range(0, 99) < b_err_percent});
      end

      // Apply writes and sample reads when their time comes, in a random mix
      if ($urandom_range(0, 1)) begin
        foreach (writes[i]) begin
          if (!writes[i].applied && writes[i].apply_at <= cycle) begin
            near_mem[writes[i].key] = merge(mem_get(writes[i].key), writes[i].data, writes[i].strb);
            writes[i].applied = 1'b1;
          end
        end
      end
      foreach (reads[i]) begin
        if (!reads[i].sampled && reads[i].sample_at <= cycle) begin
          mem_read_t entry;
          entry = reads[i];
          entry.data = mem_get(entry.key);
          entry.sampled = 1'b1;
          reads[i] = entry;
        end
      end
      foreach (writes[i]) begin
        if (!writes[i].applied && writes[i].apply_at <= cycle) begin
          mem_write_t entry;
          entry = writes[i];
          near_mem[entry.key] = merge(mem_get(entry.key), entry.data, entry.strb);
          entry.applied = 1'b1;
          writes[i] = entry;
        end
      end

      // Responses
      if (rvalid && rready) begin
        rd_id_busy[rid[5:0]] = 1'b0;
        rd_outstanding--;
        finish_op(rd_id_key[rid[5:0]], rd_id_seq[rid[5:0]]);
      end
      if (bvalid && bready) begin
        wr_id_busy[bid[5:0]] = 1'b0;
        wr_outstanding--;
        finish_op(wr_id_key[bid[5:0]], wr_id_seq[bid[5:0]]);
      end

      // Read data reaches its destination
      if (rbuf_wr_en) begin
        check(rbuf_wr_data == rbuf_expect[rbuf_wr_idx], $sformatf("RBUF %0d data", rbuf_wr_idx));
        check(rbuf_wr_err == rbuf_expect_err[rbuf_wr_idx], $sformatf(
              "RBUF %0d error flag", rbuf_wr_idx));
        if (rbuf_wr_err) rbuf_errors++;
        check(!rbuf_free[rbuf_wr_idx], "RBUF written twice");
        rbuf_free[rbuf_wr_idx] = 1'b1;
        reads_checked++;
      end
      if (wbb_wr_en) begin
        check(wbb_wr_data == wbb_expect[wbb_wr_idx], $sformatf("WBB %0d data", wbb_wr_idx));
        check(!wbb_free[wbb_wr_idx], "WBB written twice");
        wbb_free[wbb_wr_idx] = 1'b1;
        reads_checked++;
      end
      if (move_wr_en) begin
        check(move_wr_data == mdst_expect[move_wr_idx], $sformatf("move %0d data", move_wr_idx));
        check(!mdst_free[move_wr_idx], "move entry written twice");
        mdst_free[move_wr_idx] = 1'b1;
        reads_checked++;
      end
      check((32'(rbuf_wr_en) + 32'(wbb_wr_en) + 32'(move_wr_en)) <= 1,
            "one destination per R beat");

      // Write acknowledgements free the WDB entry
      if (wr_ack_valid) begin
        check(!wdb_free[wr_ack_idx], $sformatf("ack for idle WDB entry %0d", wr_ack_idx));
        wdb_free[wr_ack_idx] = 1'b1;
        acks_seen++;
        if (wr_ack_err) ack_errors++;
      end
      raw_pulses += $countones(raw_wait);
      if (rd_err.valid) begin
        err_events.push_back(int'(rd_err.kind));
        err_addrs.push_back(rd_err.addr);
      end
      if (wr_err.valid) begin
        err_events.push_back(int'(wr_err.kind));
        err_addrs.push_back(wr_err.addr);
      end
    end
  end

  // Drive producers and the memory between edges
  near_req_t pending[PRODUCERS];
  bit pending_valid[PRODUCERS];

  always @(negedge clk_i) begin
    if (rst_ni) begin
      // Drop ops taken at the last edge and offer new ones
      for (int p = 0; p < PRODUCERS; p++) begin
        if (taken[p]) pending_valid[p] = 1'b0;
        taken[p] = 1'b0;
        if (!pending_valid[p] && gen_enable && producer_mask[p] && $urandom_range(
                0, 99
            ) < gen_percent) begin
          near_req_t op;
          if (make_op(p, op)) begin
            pending[p] = op;
            pending_valid[p] = 1'b1;
          end
        end
      end
      for (int p = 0; p < PRODUCERS; p++) begin
        in_valid[p] <= pending_valid[p];
        in_req[p]   <= pending[p];
      end

      arready <= $urandom_range(0, 99) < ready_percent;
      awready <= $urandom_range(0, 99) < ready_percent;
      wready  <= $urandom_range(0, 99) < ready_percent;

      // Answer one read and one write, chosen at random among those due
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      if (rready) begin
        int due[$];
        due.delete();
        foreach (reads[i]) if (reads[i].sampled && reads[i].answer_at <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          rvalid <= 1'b1;
          rid <= NEAR_ID_W'(reads[pick].id);
          rdata <= reads[pick].error ? '0 : reads[pick].data;
          rresp <= reads[pick].error ? RESP_SLVERR : RESP_OKAY;
          if (reads[pick].error) begin
            rd_expected_errors++;
            mark_rbuf_error(reads[pick].id);
          end
          reads.delete(pick);
        end
      end
      if (bready) begin
        int due[$];
        due.delete();
        foreach (writes[i]) if (writes[i].applied && writes[i].answer_at <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          bvalid <= 1'b1;
          bid <= NEAR_ID_W'(writes[pick].id);
          bresp <= writes[pick].error ? RESP_SLVERR : RESP_OKAY;
          if (writes[pick].error) wr_expected_errors++;
          writes.delete(pick);
        end
      end
    end
  end

  // An erroring read returns zero data with the error flag
  function automatic void mark_rbuf_error(input int id);
    logic [RBUF_IDX_W-1:0] index;
    index = RBUF_IDX_W'(u_dut.rd_track_q[id].index);
    unique case (u_dut.rd_track_q[id].buffer)
      NBUF_RBUF: begin
        rbuf_expect[index] = '0;
        rbuf_expect_err[index] = 1'b1;
      end
      NBUF_WBB: wbb_expect[WBB_IDX_W'(index)] = '0;
      default:  mdst_expect[MOVE_IDX_W'(index)] = '0;
    endcase
  endfunction

  // Wait for every op to finish
  task automatic drain(input int limit);
    int start;
    gen_enable = 1'b0;
    start = cycle;
    while ((in_valid != '0 || rd_outstanding != 0 || wr_outstanding != 0 || reads.size() != 0 ||
            writes.size() != 0 || u_dut.q_valid_q != 0 || aw_queue.size() != 0 || wvalid || awvalid ||
            arvalid) && cycle - start < limit) begin
      @(posedge clk_i);
    end
    repeat (4) @(posedge clk_i);
    check(cycle - start < limit, "drain finished in time");
  endtask

  task automatic run(input int cycles);
    gen_enable = 1'b1;
    repeat (cycles) @(posedge clk_i);
  endtask

  function automatic void reset_buffers();
    rbuf_free = new[RBUF_ENTRIES];
    foreach (rbuf_free[i]) rbuf_free[i] = 1'b1;
    wbb_free = new[WBB_ENTRIES];
    foreach (wbb_free[i]) wbb_free[i] = 1'b1;
    mdst_free = new[MOVE_ENTRIES];
    foreach (mdst_free[i]) mdst_free[i] = 1'b1;
    wdb_free = new[WDB_ENTRIES];
    foreach (wdb_free[i]) wdb_free[i] = 1'b1;
    frb_free = new[FRB_ENTRIES];
    foreach (frb_free[i]) frb_free[i] = 1'b1;
    msrc_free = new[MOVE_ENTRIES];
    foreach (msrc_free[i]) msrc_free[i] = 1'b1;
    foreach (rbuf_expect_err[i]) rbuf_expect_err[i] = 1'b0;
  endfunction

  initial begin
    int reads_before;
    int acks_before;
    int pulses_before;
    process::self().srandom(SEED);
    reset_buffers();
    in_valid = '0;
    foreach (in_req[p]) in_req[p] = '0;
    foreach (pending_valid[p]) pending_valid[p] = 1'b0;
    foreach (taken[p]) taken[p] = 1'b0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rid = '0;
    bid = '0;
    rdata = '0;
    rresp = '0;
    bresp = '0;
    rlast = 1'b1;
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    $display("phase 1: random traffic with same-slot conflicts");
    run(20000);
    drain(5000);
    $display("  %0d reads checked, %0d write acks, %0d RAW waits", reads_checked, acks_seen,
             raw_pulses);
    check(reads_checked > 2000, "enough reads checked");
    check(acks_seen == writes_wdb, "every WDB write acknowledged");
    check(raw_pulses > 100, "reads waited behind writes");

    $display("phase 2: conflict-free throughput, one producer");
    producer_mask = 4'b0001;
    distinct_slots = 1'b1;
    gen_percent = 100;
    ready_percent = 100;
    lat_min = 4;
    lat_max = 12;
    write_percent = 30;
    measure_latency = 1'b1;
    measure_rate = 1'b1;
    pulses_before = raw_pulses;
    run(3000);
    measure_rate = 1'b0;
    drain(2000);
    measure_latency = 1'b0;
    $display("  %0d offered cycles, %0d without an accept, max AR latency %0d, max AW latency %0d",
             offered_cycles, missed_cycles, ar_latency_max, aw_latency_max);
    check(offered_cycles > 2900, "producers kept busy");
    check(missed_cycles == 0, "one op accepted every offered cycle");
    check(ar_latency_max == 1, "ARVALID the cycle after acceptance");
    check(aw_latency_max == 1, "AWVALID the cycle after acceptance");
    check(raw_pulses == pulses_before, "no RAW waits without conflicts");
    check(wait_max <= PRODUCERS - 1, $sformatf("round-robin wait bound (%0d)", wait_max));
    producer_mask = '1;

    $display("phase 3: outstanding read limit");
    reads_only = 1'b1;
    lat_min = 300;
    lat_max = 320;
    rd_outstanding_max = 0;
    run(400);
    drain(2000);
    $display("  peak %0d reads outstanding", rd_outstanding_max);
    check(rd_outstanding_max == NEAR_RD_MAX, "read limit reached and held");

    $display("phase 4: outstanding write limit");
    reads_only = 1'b0;
    writes_only = 1'b1;
    wr_outstanding_max = 0;
    run(400);
    drain(2000);
    $display("  peak %0d writes outstanding", wr_outstanding_max);
    check(wr_outstanding_max == NEAR_WR_MAX, "write limit reached and held");

    $display("phase 5: read after write to one slot");
    writes_only = 1'b0;
    distinct_slots = 1'b0;
    slot_span = 1;
    lat_min = 30;
    lat_max = 30;
    gen_percent = 0;
    pulses_before = raw_pulses;
    reads_before = reads_checked;
    @(negedge clk_i);
    offer_op(0, 1'b1, 3, 9);
    repeat (3) @(negedge clk_i);
    offer_op(1, 1'b0, 3, 9);
    repeat (200) @(posedge clk_i);
    check(raw_pulses == pulses_before + 1, "one RAW wait for the delayed read");
    check(reads_checked == reads_before + 1, "delayed read returned");

    $display("phase 6: error responses");
    distinct_slots = 1'b1;
    gen_percent = 30;
    lat_min = 2;
    lat_max = 20;
    ready_percent = 90;
    r_err_percent = 10;
    b_err_percent = 10;
    rd_expected_errors = 0;
    wr_expected_errors = 0;
    ack_errors = 0;
    acks_before = acks_seen;
    err_events.delete();
    run(3000);
    drain(2000);
    begin
      int rd_events, wr_events;
      rd_events = 0;
      wr_events = 0;
      foreach (err_events[i]) begin
        if (err_events[i] == int'(ERR_NEAR_RD)) rd_events++;
        if (err_events[i] == int'(ERR_NEAR_WR)) wr_events++;
      end
      $display("  %0d read errors, %0d write errors injected; %0d and %0d reported",
               rd_expected_errors, wr_expected_errors, rd_events, wr_events);
      check(rd_expected_errors > 10 && wr_expected_errors > 10, "errors injected");
      check(rd_events == rd_expected_errors, "every read error reported");
      check(wr_events == wr_expected_errors, "every write error reported");
      check(acks_seen > acks_before && ack_errors > 0, "write acks carry errors");
    end

    $display("phase 7: row batching at limit 8");
    r_err_percent = 0;
    b_err_percent = 0;
    distinct_slots = 1'b0;
    slot_span = 32;
    row_count = 4;
    gen_percent = 80;
    ready_percent = 50;
    write_percent = 40;
    lat_min = 2;
    lat_max = 30;
    batch_phase(8'd8, 0, 5000);
    check(preferred_picks > 200, "younger ops of the open row picked first");

    $display("phase 8: row limit on a hot row");
    batch_phase(8'd4, 70, 5000);
    check(forced_switches > 100, "row left at the limit");

    $display("phase 9: batching off at limits 1 and 0");
    batch_phase(8'd1, 0, 3000);
    check(row_choices > 200, "oldest picked over the open row");
    batch_phase(8'd0, 0, 3000);
    check(row_choices > 200, "oldest picked over the open row");

    $display("phase 10: limit changed under traffic");
    batch_reset(8'd2, 50);
    run(2000);
    batch_limit = 8'd16;
    run(2000);
    drain(3000);
    batch_report();
    check(forced_switches > 100, "row left at the limit");

    $display("phase 11: paired intake of read-outs and fills");
    producer_mask = 4'b1100;
    distinct_slots = 1'b1;
    gen_percent = 100;
    ready_percent = 100;
    write_percent = 100;
    lat_min = 4;
    lat_max = 12;
    ar_latency_max = 0;
    aw_latency_max = 0;
    pair_cycles = 0;
    pair_missed = 0;
    measure_latency = 1'b1;
    measure_rate = 1'b1;
    run(3000);
    measure_rate = 1'b0;
    drain(2000);
    measure_latency = 1'b0;
    $display("  %0d cycles with two offers, %0d of them with fewer than two accepts", pair_cycles,
             pair_missed);
    $display("  max AR latency %0d, max AW latency %0d", ar_latency_max, aw_latency_max);
    check(pair_cycles > 2500, "both producers kept busy");
    check(pair_missed == 0, "two ops accepted every cycle that offers two");
    check(ar_latency_max <= 2, "ARVALID within two cycles of acceptance");
    check(aw_latency_max <= 2, "AWVALID within two cycles of acceptance");
    producer_mask = '1;

    $display("phase 12: all four producers busy on eight slots");
    distinct_slots = 1'b0;
    row_count = 1;
    hot_percent = 0;
    slot_span = 8;
    gen_percent = 100;
    ready_percent = 100;
    write_percent = 40;
    lat_min = 2;
    lat_max = 8;
    dual_accepts = 0;
    same_slot_pairs = 0;
    reads_before = reads_checked;
    pulses_before = raw_pulses;
    run(5000);
    drain(3000);
    $display("  %0d cycles with two accepts, %0d of them to one slot, %0d reads checked",
             dual_accepts, same_slot_pairs, reads_checked - reads_before);
    $display("  %0d RAW waits, worst round-robin wait %0d", raw_pulses - pulses_before, wait_max);
    check(dual_accepts > 200, "two ops accepted in one cycle");
    check(same_slot_pairs > 20, "same-slot pairs accepted in one cycle");
    check(reads_checked - reads_before > 1000, "enough reads checked");
    check(wait_max <= PRODUCERS - 1, $sformatf("round-robin wait bound (%0d)", wait_max));

    $display("phase 13: same-slot write and read offered in one cycle");
    gen_percent = 0;
    lat_min = 30;
    lat_max = 30;
    begin
      int raw_expected;
      raw_expected  = 0;
      pulses_before = raw_pulses;
      reads_before  = reads_checked;
      for (int n = 0; n < 8; n++) begin
        bit write_first;
        write_first = n[0];
        @(negedge clk_i);
        offer_pair(write_first, 5, 20 + n);
        if (write_first) raw_expected++;
        repeat (120) @(posedge clk_i);
      end
      $display("  %0d RAW waits, %0d expected", raw_pulses - pulses_before, raw_expected);
      check(raw_pulses - pulses_before == raw_expected, "RAW waits follow the grant order");
      check(reads_checked - reads_before == 8, "paired reads returned");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "near scheduler test failed");
    $finish;
  end

  // Clear the batching statistics and set the limit with the queue empty
  task automatic batch_reset(input logic [7:0] limit, input int hot);
    batch_limit = limit;
    hot_percent = hot;
    preferred_picks = 0;
    row_choices = 0;
    forced_switches = 0;
    picks_checked = 0;
    wait_worst = 0;
    model_switches = '{0, 0};
    switch_pulses = '{0, 0};
  endtask

  task automatic batch_report();
    $display(
        "  %0d picks checked, %0d for the open row, %0d at the limit, worst wait %0d (bound %0d)",
        picks_checked, preferred_picks, forced_switches, wait_worst, wait_bound());
    $display("  row switches: %0d reads, %0d writes", model_switches[0], model_switches[1]);
    check(picks_checked > 1000, "queued issues checked");
    check(switch_pulses[0] == model_switches[0], "read row switches reported");
    check(switch_pulses[1] == model_switches[1], "write row switches reported");
    check(model_switches[0] > 0 && model_switches[1] > 0, "rows switched on both channels");
  endtask

  // Run traffic at one limit and report the batching statistics
  task automatic batch_phase(input logic [7:0] limit, input int hot, input int cycles);
    batch_reset(limit, hot);
    run(cycles);
    drain(3000);
    batch_report();
  endtask

  // Offer one op of a kind on a producer, to a fixed slot
  function automatic void offer_op(input int producer, input bit write, input int set,
                                   input int slot);
    near_req_t op;
    bit saved_reads_only;
    bit saved_writes_only;
    saved_reads_only = reads_only;
    saved_writes_only = writes_only;
    reads_only = !write;
    writes_only = write;
    check(make_op(producer, op), "buffer free for a directed op");
    reads_only = saved_reads_only;
    writes_only = saved_writes_only;
    op.set = SET_W'(set);
    op.slot = SLOT_W'(slot);
    pending[producer] = op;
    pending_valid[producer] = 1'b1;
  endfunction

  // Offer a write and a read of one slot in one cycle, ordered by the round-robin pointer
  // The write-back producer (3) offers only reads, so the write moves to the next producer.
  function automatic void offer_pair(input bit write_first, input int set, input int slot);
    int first;
    int second;
    first  = rr_model;
    second = (rr_model + 1) % PRODUCERS;
    if (write_first && first == 3) begin
      first  = 0;
      second = 1;
    end
    if (!write_first && second == 3) second = 0;
    offer_op(first, write_first, set, slot);
    offer_op(second, !write_first, set, slot);
  endfunction

  initial begin
    #2000000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "near scheduler test timed out");
  end

endmodule
