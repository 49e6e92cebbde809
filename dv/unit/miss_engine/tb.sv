// Miss engine testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned TARGET_OPS = 800;
  localparam int unsigned FILL_OPS = 200;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned TEST_SETS = 4;
  localparam int unsigned TAG_POOL = 6;
  localparam int unsigned WB_LAG = MSHRS + 12;
  localparam logic [SLICE_W-1:0] SLICE = 3'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic mshr_valid;
  mshr_alloc_t mshr_alloc;
  logic mshr_defer;
  logic mshr_ready;
  logic [MSHR_W-1:0] mshr_alloc_idx;
  logic cam_query_valid;
  cam_query_t cam_query;
  cam_result_t cam_result;
  logic hold_take;
  logic [MSHR_W-1:0] hold_take_mshr;
  cam_query_t hold_take_query;
  logic hold_insert;
  logic [MSHR_W-1:0] hold_insert_mshr;
  cam_query_t hold_insert_query;
  logic hold_look_valid;
  logic [MSHR_W-1:0] hold_look_mshr;
  cam_query_t hold_look;
  logic hold_look_nb;
  logic hold_in_place;
  logic moved_valid;
  logic [MSHR_W-1:0] moved_mshr;
  logic moved_nb;
  logic [LINE_W-1:0] moved_line;
  logic place_valid;
  logic [MSHR_W-1:0] place_mshr;
  logic [SLOT_W-1:0] place_start;
  logic hold_pend;
  logic [MSHR_W-1:0] hold_pend_mshr;
  logic hold_release;
  logic [MSHR_W-1:0] hold_release_mshr;
  logic [MSHRS-1:0] op_ready;
  logic chain_alloc;
  logic [MSHR_W-1:0] chain_idx;
  logic [SET_W-1:0] chain_set;
  logic [MSHRS-1:0] chain_go;
  logic [MSHRS-1:0] chain_done;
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
  logic far_rd_fwd;
  logic [WBB_IDX_W-1:0] far_rd_wbb;
  logic [FRB_IDX_W:0] frb_free;
  logic far_rd_valid;
  far_rd_req_t far_rd;
  logic far_rd_ready;
  logic far_fill_valid;
  far_fill_t far_fill;
  logic near_valid;
  near_req_t near_req;
  logic near_ready;
  logic move_wr_en;
  logic [MOVE_IDX_W-1:0] move_wr_idx;
  logic [DATA_W-1:0] move_wr_data;
  logic move_rd_en;
  logic [MOVE_IDX_W-1:0] move_rd_idx;
  logic [DATA_W-1:0] move_rd_data;
  logic [MSHRS-1:0] busy;
  logic far_forward;
  cam_query_t hold_check;
  cam_query_t release_query;
  logic hold_check_failed;
  cam_query_t s4_query;
  logic s4_failed;
  logic repair_valid;
  repair_req_t repair_req;
  logic repair_ready;
  logic repair_done;
  logic [MSHR_W-1:0] repair_done_idx;
  line_vec_t repair_drop;
  victim_group_t group;
  line_vec_t [TAGS-1:0] group_drop;
  logic group_take;
  logic [GROUP_W-1:0] group_idx;
  logic late_drop_valid;
  logic [GROUP_W-1:0] late_drop_group;
  logic [SB_ADDR_W-1:0] late_drop_sb;
  logic [LINE_W-1:0] late_drop_line;
  logic full_valid;
  cam_query_t full_line;

  always #5 clk = ~clk;

  plc_miss_engine dut (
      .clk_i              (clk),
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
      .s4_take_i          (hold_take),
      .s4_take_mshr_i     (hold_take_mshr),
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
      .hold_check_demand_i(1'b0),
      .hold_check_failed_o(hold_check_failed),
      .hold_full_release_i(1'b0),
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
      .group_take_i       (group_take),
      .group_idx_i        (group_idx),
      .group_i            (group),
      .group_drop_o       (group_drop),
      .late_drop_valid_o  (late_drop_valid),
      .late_drop_group_o  (late_drop_group),
      .late_drop_sb_o     (late_drop_sb),
      .late_drop_line_o   (late_drop_line),
      .op_ready_o         (op_ready),
      .chain_mshr_alloc_o (chain_alloc),
      .chain_mshr_idx_o   (chain_idx),
      .chain_set_o        (chain_set),
      .chain_mshr_go_i    (chain_go),
      .chain_mshr_done_o  (chain_done),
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
      .near_valid_o       (near_valid),
      .near_req_o         (near_req),
      .near_ready_i       (near_ready),
      .move_wr_en_i       (move_wr_en),
      .move_wr_idx_i      (move_wr_idx),
      .move_wr_data_i     (move_wr_data),
      .move_rd_en_i       (move_rd_en),
      .move_rd_idx_i      (move_rd_idx),
      .move_rd_data_o     (move_rd_data),
      .slice_id_i         (SLICE),
      .busy_o             (busy),
      .far_forward_o      (far_forward)
  );

  // Model of one live MSHR
  class mshr_model;
    mshr_alloc_t op;
    longint unsigned seq;
    int unsigned far_lines[$];
    int unsigned move_src[$];
    int unsigned move_dst[$];
    int unsigned move_line[$];
    bit move_nb[$];
    line_vec_t placed_own;
    line_vec_t placed_nb;
    int unsigned held_keys[$];
    int unsigned fill_slot[SB_LINES];
    bit [ROW_SLOTS-1:0] is_src;
    bit [ROW_SLOTS-1:0] src_read;
    int unsigned reads_done;
    int unsigned writes_done;
    int unsigned fills_done;
    int unsigned fills_total;
    int unsigned held;
    int unsigned go_wait;
    bit go;
    bit ready_seen;
    int unsigned expect_row[ROW_SLOTS];
    bit [GROUPS-1:0] snap;
    int unsigned snap_life[GROUPS];
    longint unsigned blocked_until;
    bit deferred;
    bit placed;
    bit chained;
    longint unsigned chain_seq;
    int unsigned delay;
    int unsigned plan_start;
    bit alone;
    int unsigned early_reads;
    int unsigned early_fills;
    int unsigned early_offers;
  endclass

  mshr_model mm[MSHRS];
  bit live[MSHRS];
  int unsigned row[TEST_SETS][ROW_SLOTS];

  // Write-back groups: each holds one super-block
  bit glive[GROUPS];
  int unsigned glife[GROUPS];
  logic [SB_ADDR_W-1:0] gsb[GROUPS];
  int unsigned gtimer[GROUPS];

  // Far side
  bit frb_busy[FRB_ENTRIES];
  int unsigned frb_mshr[FRB_ENTRIES];
  int unsigned frb_line[FRB_ENTRIES];
  int unsigned frb_token[FRB_ENTRIES];
  bit frb_error[FRB_ENTRIES];
  int unsigned free_count;
  longint unsigned fill_due[FRB_ENTRIES];
  bit fill_pending[FRB_ENTRIES];
  longint unsigned free_due[FRB_ENTRIES];
  bit free_pending[FRB_ENTRIES];

  // Move buffer side
  int unsigned mv_state[MOVE_ENTRIES];
  int unsigned mv_data[MOVE_ENTRIES];
  int unsigned mv_owner[MOVE_ENTRIES];
  int unsigned mv_move[MOVE_ENTRIES];
  longint unsigned mv_due[MOVE_ENTRIES];

  longint unsigned now = 0;
  longint unsigned next_seq = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned retired = 0;
  int unsigned allocated = 0;
  int unsigned kind_count[4];
  int unsigned far_reads = 0;
  int unsigned near_ops = 0;
  int unsigned cam_hits = 0;
  int unsigned wb_waits = 0;
  int unsigned min_free = FRB_ENTRIES;
  logic [SB_ADDR_W-1:0] last_far_sb;

  // Failed fills, MSHRs kept for a record, and repair records
  line_vec_t failed_lines[MSHRS];
  bit kept[MSHRS];
  bit rec_valid[MSHRS];
  bit rec_sent[MSHRS];
  logic [SB_ADDR_W-1:0] rec_sb[MSHRS];
  line_vec_t rec_lines[MSHRS];

  // Failed lines that write-backs drop, and lines a younger miss fetched again
  line_vec_t drop_lines[MSHRS];
  line_vec_t fresh_lines[MSHRS];
  line_vec_t rec_drop[MSHRS];
  bit late_due = 1'b0;
  int unsigned late_group;
  logic [SB_ADDR_W-1:0] late_sb;
  logic [LINE_W-1:0] late_line;

  // Every fill error, the lines full writes defined since the allocation, and the first
  // victim group taken on the super-block with the lines defined by then
  line_vec_t error_lines[MSHRS];
  line_vec_t full_lines[MSHRS];
  bit evicted[MSHRS];
  int unsigned evict_group[MSHRS];
  line_vec_t evict_keep[MSHRS];
  int unsigned full_writes = 0;
  int unsigned evictions = 0;
  int unsigned late_after_full = 0;
  int unsigned kept_by_full = 0;
  int unsigned group_drops = 0;
  int unsigned late_drops = 0;
  int unsigned refetches = 0;
  int unsigned repair_queue[$];
  longint unsigned repair_due[$];
  int unsigned fill_errors = 0;
  int unsigned records = 0;
  int unsigned repairs = 0;
  int unsigned kept_cycles = 0;
  int unsigned failed_hits = 0;

  // Line reports expected one cycle after a near write is handed
  bit exp_place;
  int unsigned exp_mshr;
  bit exp_nb;
  int unsigned exp_line;
  int unsigned places = 0;
  int unsigned nb_places = 0;
  int unsigned shared_places = 0;
  int unsigned early_releases = 0;
  int unsigned placed_inserts = 0;
  int unsigned nb_inserts = 0;

  // Deferred allocations, one waiting at a time
  int defer_mshr = -1;
  longint unsigned place_due;
  bit place_hold;
  int unsigned alloc_delay;
  int unsigned alloc_start;
  bit alloc_park;
  longint unsigned next_chain = 0;
  int unsigned deferrals = 0;
  int unsigned next_places = 0;
  int unsigned late_places = 0;
  int unsigned early_fills = 0;
  int unsigned late_fills = 0;
  int unsigned early_read_mshrs = 0;
  int unsigned early_holds = 0;
  int unsigned quiet_places = 0;

  // Directed cases and their far-side settings
  typedef struct {
    int unsigned at;
    mshr_alloc_t op;
    bit defer;
    int unsigned delay;
    int start;
    bit park;
  } script_item_t;

  localparam int unsigned CASES = 11;

  // Parked-fill case: fetched lines and the longest wait for them before the placement
  localparam int unsigned PARK_LINES = 64 + 32 + 16 + 8;
  localparam int unsigned PARK_LIMIT = 600;

  // Far read buffer case: lines fetched while the near side stalls, and the longest stall
  localparam int unsigned STALL_LINES = 4 * SB_LINES;
  localparam int unsigned STALL_LIMIT = 1500;

  // Expected deferrals and far reads of the random phases
  // The fills phase defers 80% of its fills and the random phase 75% of its quarter of
  // fills. A random fill has about 21 lines present and fetches three quarters of them.
  localparam int unsigned DEFERRALS = FILL_OPS * 4 / 5 + TARGET_OPS * 3 / 16;
  localparam int unsigned FILL_READS = (FILL_OPS + TARGET_OPS / 4) * 15;

  script_item_t script[$];
  bit directed = 1'b1;
  bit fills_only = 1'b0;
  int unsigned case_index = 0;
  longint unsigned case_start = 0;
  int unsigned fill_min = 4;
  int unsigned fill_max = 60;
  int unsigned error_pct = 3;
  int unsigned far_ready_pct = 70;
  bit park_wait = 1'b0;
  bit near_stall = 1'b0;
  int unsigned cases_run = 0;
  int unsigned park_fills = 0;
  int unsigned stall_min_free = FRB_ENTRIES;

  // Phases, each of which can be left out to show that its minimums fail
  bit run_cases = 1'b1;
  bit run_park = 1'b1;
  bit run_stall = 1'b1;
  bit run_fills = 1'b1;
  bit run_random = 1'b1;

  // Check one coverage minimum and report it
  task automatic at_least(input int unsigned count, input int unsigned minimum, input string what);
    $display("miss_engine: %0d %s, at least %0d", count, what, minimum);
    check(count >= minimum, $sformatf("too few %s: %0d, below %0d", what, count, minimum));
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", now, what);
    end
  endtask

  function automatic int unsigned count_below(line_vec_t vec, int unsigned line);
    int unsigned n;
    n = 0;
    for (int unsigned j = 0; j < line; j++) n += vec[j];
    return n;
  endfunction

  function automatic int unsigned slot_of(mshr_alloc_t op, int unsigned line);
    return (op.start + count_below(op.present, line)) % ROW_SLOTS;
  endfunction

  function automatic int unsigned far_token(logic [TAG_W-1:0] tag, int unsigned set,
                                            int unsigned line);
    return 32'h8000_0000 | (set << 24) | ((int'(tag) & 32'hfff) << 8) | line;
  endfunction

  function automatic logic [SB_ADDR_W-1:0] sb_of(logic [TAG_W-1:0] tag, logic [SET_W-1:0] set);
    return {tag, set};
  endfunction

  function automatic line_vec_t random_lines(int unsigned pct);
    line_vec_t vec;
    for (int unsigned j = 0; j < SB_LINES; j++) vec[j] = $urandom_range(99) < pct;
    return vec;
  endfunction

  // Build a random operation of the given kind
  function automatic mshr_alloc_t random_op(op_kind_e kind);
    mshr_alloc_t op;
    int unsigned size;
    int unsigned nb_size;
    int unsigned span;
    op = '0;
    op.kind = kind;
    op.set = SET_W'($urandom_range(TEST_SETS - 1));
    op.tag = TAG_W'($urandom_range(TAG_POOL - 1));
    op.start = SLOT_W'($urandom_range(ROW_SLOTS - 1));
    op.present = random_lines($urandom_range(5, 60));
    op.line = LINE_W'($urandom_range(SB_LINES - 1));
    op.present[op.line] = 1'b1;
    if (kind == OP_FILL) begin
      op.fetch = op.present & random_lines($urandom_range(50, 100));
      op.fetch[op.line] = $urandom_range(99) >= 20;
    end else begin
      op.fetch = '0;
      op.fetch[op.line] = $urandom_range(99) >= 20;
    end
    if (kind == OP_RELOCATE) begin
      size = 0;
      for (int unsigned j = 0; j < SB_LINES; j++) size += op.present[j];
      op.nb_tag = TAG_W'($urandom_range(TAG_POOL - 1));
      if (op.nb_tag == op.tag) op.nb_tag = op.tag + TAG_W'(1);
      op.nb_present = random_lines($urandom_range(3, 50));
      op.nb_present[$urandom_range(SB_LINES-1)] = 1'b1;
      nb_size = 0;
      for (int unsigned j = 0; j < SB_LINES; j++) nb_size += op.nb_present[j];
      op.nb_old_start = SLOT_W'(op.start + SLOT_W'(size) - SLOT_W'(1));
      span = size - 1 + nb_size;
      op.nb_new_start = SLOT_W
          '(op.start + SLOT_W'(span) + SLOT_W'($urandom_range(ROW_SLOTS - span - 2 * nb_size)));
    end
    return op;
  endfunction

  // Record a newly accepted operation
  task automatic add_mshr(int unsigned m, mshr_alloc_t op, bit defer);
    mshr_model   x;
    int unsigned above;
    int unsigned line_slot;
    int unsigned nb_size;
    x = new();
    x.op = op;
    x.seq = next_seq++;
    x.deferred = defer;
    x.placed = !defer;
    x.chained = 1'b0;
    x.early_reads = 0;
    x.early_fills = 0;
    x.early_offers = 0;
    x.alone = free_count > SB_LINES;
    for (int unsigned o = 0; o < MSHRS; o++) begin
      if (live[o] && mm[o].far_lines.size() != 0) x.alone = 1'b0;
    end
    for (int unsigned g = 0; g < GROUPS; g++) if (glive[g]) x.alone = 1'b0;
    if (op.fetch[op.line]) x.far_lines.push_back(op.line);
    for (int unsigned j = 0; j < SB_LINES; j++) begin
      if (op.fetch[j] && j != op.line) x.far_lines.push_back(j);
    end
    x.fills_total = x.far_lines.size();
    for (int unsigned j = 0; j < SB_LINES; j++) x.fill_slot[j] = slot_of(op, j);
    if (op.kind == OP_RELOCATE) begin
      nb_size = 0;
      for (int unsigned j = 0; j < SB_LINES; j++) nb_size += op.nb_present[j];
      for (int unsigned k = 0; k < nb_size; k++) begin
        x.move_src.push_back((op.nb_old_start + k) % ROW_SLOTS);
        x.move_dst.push_back((op.nb_new_start + k) % ROW_SLOTS);
      end
      for (int unsigned j = 0; j < SB_LINES; j++) begin
        if (op.nb_present[j]) begin
          x.move_line.push_back(j);
          x.move_nb.push_back(1'b1);
        end
      end
    end
    if (op.kind != OP_FILL) begin
      int unsigned above_lines[$];
      above = 0;
      for (int unsigned j = op.line + 1; j < SB_LINES; j++) begin
        above += op.present[j];
        if (op.present[j]) above_lines.push_back(j);
      end
      line_slot = slot_of(op, op.line);
      for (int unsigned i = above; i >= 1; i--) begin
        x.move_src.push_back((line_slot + i - 1) % ROW_SLOTS);
        x.move_dst.push_back((line_slot + i) % ROW_SLOTS);
        x.move_line.push_back(above_lines[i-1]);
        x.move_nb.push_back(1'b0);
      end
    end
    x.placed_own = '0;
    x.placed_nb = '0;
    x.is_src = '0;
    foreach (x.move_src[i]) x.is_src[x.move_src[i]] = 1'b1;
    x.go_wait = $urandom_range(3);
    // Count the first write-back query as blocked time, because the engine asks whenever any
    // group is live at allocation
    x.blocked_until = now;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      x.snap[g] = glive[g];
      x.snap_life[g] = glife[g];
    end
    if (wb_blocked(x)) wb_waits++;
    mm[m]   = x;
    live[m] = 1'b1;
    allocated++;
    kind_count[op.kind]++;
  endtask

  // Expected row once the operation has finished
  task automatic plan_row(mshr_model x);
    int unsigned s;
    s = int'(x.op.set);
    for (int unsigned k = 0; k < ROW_SLOTS; k++) x.expect_row[k] = row[s][k];
    foreach (x.move_src[i]) x.expect_row[x.move_dst[i]] = row[s][x.move_src[i]];
    for (int unsigned j = 0; j < SB_LINES; j++) begin
      if (x.op.fetch[j]) x.expect_row[x.fill_slot[j]] = far_token(x.op.tag, s, j);
    end
  endtask

  function automatic bit pending(mshr_model x, logic [SB_ADDR_W-1:0] sb, int unsigned line);
    bit own;
    own = sb == sb_of(x.op.tag, x.op.set) && x.op.present[line] &&
        (x.op.kind == OP_FILL || line >= x.op.line);
    return own || (x.op.kind == OP_RELOCATE && sb == sb_of(
        x.op.nb_tag, x.op.set
    ) && x.op.nb_present[line]);
  endfunction

  // Pick a line that the operation moves, as the tag pipeline holds requests only on those
  function automatic cam_query_t pending_query(mshr_model x);
    cam_query_t query;
    int unsigned lines[$];
    bit nb;
    nb = x.op.kind == OP_RELOCATE && $urandom_range(99) < 40;
    for (int unsigned j = 0; j < SB_LINES; j++) begin
      if (nb ? x.op.nb_present[j] : (x.op.present[j] && (x.op.kind == OP_FILL || j >= x.op.line)))
        lines.push_back(j);
    end
    query.sb   = nb ? sb_of(x.op.nb_tag, x.op.set) : sb_of(x.op.tag, x.op.set);
    query.line = LINE_W'(lines[$urandom_range(lines.size()-1)]);
    return query;
  endfunction

  // Lines an operation must report in place by the time it raises op_ready
  function automatic line_vec_t expect_own(mshr_model x, line_vec_t failed);
    line_vec_t vec;
    vec = x.op.fetch & ~failed;
    if (x.op.kind != OP_FILL) begin
      for (int unsigned j = 0; j < SB_LINES; j++)
      if (j > x.op.line && x.op.present[j]) vec[j] = 1'b1;
    end
    return vec;
  endfunction

  function automatic bit wb_blocked(mshr_model x);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (x.snap[g] && glive[g] && glife[g] == x.snap_life[g] && gsb[g] == sb_of(
              x.op.tag, x.op.set
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Hold back allocations that clash with the waiting placement
  // A placement takes the chain port, and no other decision of its set may come before it.
  function automatic bit may_raise(mshr_alloc_t op, bit defer);
    bit waiting;
    waiting = defer_mshr >= 0 && !place_valid;
    if (place_valid && !defer) return 1'b0;
    if (waiting && (defer || op.set == mm[defer_mshr].op.set)) return 1'b0;
    return 1'b1;
  endfunction

  // Build a fill of the given lines
  function automatic mshr_alloc_t fill_of(int unsigned set, int unsigned tag, int unsigned line,
                                          line_vec_t present, line_vec_t fetch);
    mshr_alloc_t op;
    op = '0;
    op.kind = OP_FILL;
    op.set = SET_W'(set);
    op.tag = TAG_W'(tag);
    op.start = SLOT_W'($urandom_range(ROW_SLOTS - 1));
    op.line = LINE_W'(line);
    op.present = present;
    op.present[line] = 1'b1;
    op.fetch = fetch & op.present;
    return op;
  endfunction

  function automatic line_vec_t line_range(int unsigned low, int unsigned count);
    line_vec_t vec;
    vec = '0;
    for (int unsigned j = low; j < low + count; j++) vec[j] = 1'b1;
    return vec;
  endfunction

  task automatic add_item(int unsigned at, mshr_alloc_t op, bit defer, int unsigned delay,
                          int start, bit park = 1'b0);
    script_item_t item;
    item.at = at;
    item.op = op;
    item.defer = defer;
    item.delay = delay;
    item.start = start;
    item.park = park;
    script.push_back(item);
  endtask

  // Load one directed case
  task automatic load_case(int unsigned index);
    line_vec_t   lines;
    mshr_alloc_t op;
    bit          run;
    fill_min = 4;
    fill_max = 30;
    error_pct = 0;
    far_ready_pct = 100;
    run = index < 9 ? run_cases : index == 9 ? run_park : run_stall;
    if (!run) return;
    cases_run++;
    case (index)
      0: begin
        $display("miss_engine: case 0, far data returns before the placement");
        fill_max = 8;
        add_item(0, fill_of(0, 1, 3, line_range(0, 8), '1), 1'b1, 20, 40);
      end
      1: begin
        $display("miss_engine: case 1, placement in the next cycle, far data after it");
        fill_min = 30;
        fill_max = 60;
        add_item(0, fill_of(1, 2, 20, random_lines(20), '1), 1'b1, 1, -1);
      end
      2: begin
        $display("miss_engine: case 2, far data on both sides of the placement");
        fill_max = 12;
        add_item(0, fill_of(2, 3, 40, line_range(30, 20), '1), 1'b1, 14, -1);
      end
      3: begin
        $display("miss_engine: case 3, placement near the row end, so the fills wrap");
        add_item(0, fill_of(3, 4, 10, line_range(0, 30), '1), 1'b1, 15, ROW_SLOTS - 5);
      end
      4: begin
        $display(
            "miss_engine: case 4, deferred fill between older and younger operations of its set");
        op = random_op(OP_GROW);
        op.set = SET_W'(1);
        add_item(0, op, 1'b0, 0, -1);
        add_item(1, fill_of(1, 5, 7, random_lines(30), '1), 1'b1, 15, -1);
        add_item(3, fill_of(2, 5, 9, random_lines(30), '1), 1'b0, 0, -1);
        add_item(30, fill_of(1, 0, 2, random_lines(30), '1), 1'b0, 0, -1);
      end
      5: begin
        $display("miss_engine: case 5, deferred allocations in their previous placement's cycle");
        add_item(0, fill_of(0, 2, 5, random_lines(25), '1), 1'b1, 5, -1);
        add_item(1, fill_of(1, 3, 6, random_lines(25), '1), 1'b1, 3, -1);
        add_item(2, fill_of(1, 4, 60, random_lines(25), '1), 1'b1, 1, -1);
      end
      6: begin
        $display("miss_engine: case 6, deferred full write with nothing to fetch");
        add_item(0, fill_of(2, 1, 33, '0, '0), 1'b1, 12, -1);
      end
      7: begin
        $display("miss_engine: case 7, failed far reads before the placement");
        fill_max  = 10;
        error_pct = 30;
        add_item(0, fill_of(3, 2, 50, line_range(48, 16), '1), 1'b1, 20, -1);
      end
      8: begin
        $display("miss_engine: case 8, demanded line not fetched");
        lines = random_lines(15);
        lines[12] = 1'b1;
        op = fill_of(0, 5, 12, lines, lines);
        op.fetch[12] = 1'b0;
        add_item(0, op, 1'b1, 8, -1);
      end
      9: begin
        $display("miss_engine: case 9, fills placed once all their far data is parked");
        fill_max = 20;
        // The lines fetched here must add up to PARK_LINES.
        add_item(0, fill_of(0, 1, 5, line_range(0, 64), '1), 1'b1, PARK_LIMIT, -1, 1'b1);
        add_item(1, fill_of(1, 2, 40, line_range(32, 32), '1), 1'b1, PARK_LIMIT, -1, 1'b1);
        add_item(2, fill_of(2, 3, 60, line_range(48, 16), '1), 1'b1, PARK_LIMIT, -1, 1'b1);
        add_item(3, fill_of(3, 4, 2, line_range(0, 8), '1), 1'b1, PARK_LIMIT, -1, 1'b1);
      end
      10: begin
        $display("miss_engine: case 10, near side stalled until the far read buffer is full");
        near_stall = 1'b1;
        for (int unsigned s = 0; s < STALL_LINES / SB_LINES; s++) begin
          add_item(s, fill_of(s, 5, 0, '1, '1), 1'b0, 0, -1);
        end
      end
      default: ;
    endcase
  endtask

  // Write-back engine look-up, answered three cycles after the query
  // A line of a super-block with an older live group waits for one of those groups. The
  // groups of this model hold no data, so nothing is forwarded and no read-out is reported.
  logic [GROUPS-1:0] look_match_q[2];

  function automatic logic [GROUPS-1:0] still_live(input logic [GROUPS-1:0] match);
    for (int unsigned g = 0; g < GROUPS; g++) match[g] = match[g] && glive[g];
    return match;
  endfunction

  always @(posedge clk) begin
    logic [GROUPS-1:0] match;
    logic [GROUPS-1:0] last;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      match[g] = fwd_query_valid && fwd_query_mask[g] && glive[g] && gsb[g] == fwd_query_sb;
    end
    look_match_q[0] <= match;
    look_match_q[1] <= still_live(look_match_q[0]);
    last = still_live(look_match_q[1]);
    fwd_wait  <= last != '0;
    fwd_group <= '0;
    for (int unsigned g = 0; g < GROUPS; g++) if (last[g]) fwd_group <= GROUP_W'(g);
  end

  assign fwd_hit  = 1'b0;
  assign fwd_wbb  = '0;
  assign grp_read = '0;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) grp_live[g] = glive[g];
  end

  int set_owner[TEST_SETS];

  initial begin
    int unsigned alloc_pct;
    bit check_move_rd;
    int unsigned move_rd_expect;
    int unsigned move_rd_entry;
    bit ins_taken;
    bit [MSHRS-1:0] far_out_new_prev;
    bit far_prev_valid;
    bit far_prev_accept;
    bit far_new;
    int unsigned pend_left;
    int unsigned target;
    int unsigned seed;

    seed = 2024;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    run_cases = !$test$plusargs("skip_cases");
    run_park = !$test$plusargs("skip_park");
    run_stall = !$test$plusargs("skip_stall");
    run_fills = !$test$plusargs("skip_fills");
    run_random = !$test$plusargs("skip_random");
    pend_left = 0;
    exp_place = 1'b0;
    hold_insert_query = '0;
    hold_look_valid = 1'b0;
    hold_look_mshr = '0;
    hold_look = '0;
    mshr_valid = 1'b0;
    mshr_alloc = '0;
    cam_query_valid = 1'b0;
    cam_query = '0;
    hold_insert = 1'b0;
    hold_insert_mshr = '0;
    hold_take = 1'b0;
    hold_take_mshr = '0;
    hold_take_query = '0;
    hold_pend = 1'b0;
    hold_pend_mshr = '0;
    hold_release = 1'b0;
    hold_release_mshr = '0;
    repair_ready = 1'b0;
    repair_done = 1'b0;
    repair_done_idx = '0;
    hold_check = '0;
    s4_query = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      failed_lines[m] = '0;
      drop_lines[m]   = '0;
      fresh_lines[m]  = '0;
      rec_drop[m]     = '0;
      error_lines[m]  = '0;
      full_lines[m]   = '0;
      evicted[m]      = 1'b0;
    end
    group = '0;
    group_take = 1'b0;
    group_idx = '0;
    full_valid = 1'b0;
    full_line = '0;
    chain_go = '0;
    far_rd_ready = 1'b0;
    far_fill_valid = 1'b0;
    far_fill = '0;
    near_ready = 1'b0;
    move_wr_en = 1'b0;
    move_wr_idx = '0;
    move_wr_data = '0;
    move_rd_en = 1'b0;
    move_rd_idx = '0;
    free_count = FRB_ENTRIES;
    frb_free = (FRB_IDX_W + 1)'(FRB_ENTRIES);
    check_move_rd = 1'b0;
    move_rd_expect = 0;
    move_rd_entry = 0;
    far_prev_valid = 1'b0;
    far_prev_accept = 1'b0;
    for (int unsigned s = 0; s < TEST_SETS; s++) begin
      set_owner[s] = -1;
      for (int unsigned k = 0; k < ROW_SLOTS; k++) row[s][k] = (s << 16) | k;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    target = TARGET_OPS;
    mshr_defer = 1'b0;
    place_valid = 1'b0;
    place_mshr = '0;
    place_start = '0;
    place_hold = 1'b0;
    $display("miss_engine: %0d directed cases of deferred allocations", CASES);

    while ((directed || fills_only || retired < target) && now < MAX_CYCLES) begin
      @(negedge clk);
      now++;

      // Insert last cycle's take from the input register and look up the line of last
      // cycle's insert, as the hold queue does
      hold_look_valid = hold_insert;
      hold_look_mshr = hold_insert_mshr;
      hold_look = hold_insert_query;
      hold_insert = hold_take;
      hold_insert_mshr = hold_take_mshr;
      hold_insert_query = hold_take_query;
      alloc_pct = ((now / 3000) % 3 == 0) ? 60 : ((now / 3000) % 3 == 1) ? 15 : 5;

      // Move-buffer read data from the previous cycle
      if (check_move_rd) begin
        check(
            move_rd_data[31:0] == move_rd_expect, $sformatf(
            "move entry %0d read %h, expected %h", move_rd_entry, move_rd_data[31:0], move_rd_expect
            ));
      end
      check_move_rd = 1'b0;

      // Groups come and go
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (glive[g]) begin
          if (gtimer[g] == 0) glive[g] = 1'b0;
          else gtimer[g]--;
        end else if (gtimer[g] != 0) begin
          gtimer[g]--;
        end else if (!directed && !fills_only && $urandom_range(999) < 15) begin
          glive[g] = 1'b1;
          glife[g]++;
          gsb[g] =
              sb_of(TAG_W'($urandom_range(TAG_POOL - 1)), SET_W'($urandom_range(TEST_SETS - 1)));
          gtimer[g] = $urandom_range(20, 400);
        end
      end
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (live[m] && wb_blocked(mm[m])) mm[m].blocked_until = now;
      end

      // Chain: the oldest live MSHR of a set gets go after a short delay
      for (int unsigned s = 0; s < TEST_SETS; s++) begin
        int head;
        head = -1;
        for (int unsigned m = 0; m < MSHRS; m++) begin
          if (live[m] && mm[m].chained && int'(mm[m].op.set) == s &&
              (head < 0 || mm[m].chain_seq < mm[head].chain_seq))
            head = m;
        end
        if (head >= 0 && !mm[head].go) begin
          if (mm[head].go_wait == 0) begin
            mm[head].go  = 1'b1;
            set_owner[s] = head;
            plan_row(mm[head]);
          end else begin
            mm[head].go_wait--;
          end
        end
      end
      for (int unsigned m = 0; m < MSHRS; m++) chain_go[m] = live[m] && mm[m].go;

      // Place the waiting deferred MSHR once its delay has passed
      // The placement waits one cycle for a non-deferred allocation taken in this cycle,
      // because both enter the set chain.
      place_valid = 1'b0;
      if (park_wait && defer_mshr >= 0 && mm[defer_mshr].early_fills == mm[defer_mshr].fills_total)
        place_due = now;
      if (defer_mshr >= 0 && now >= place_due && !(mshr_valid && mshr_ready && !mshr_defer)) begin
        place_valid = 1'b1;
        place_mshr  = MSHR_W'(defer_mshr);
        place_start = SLOT_W'(mm[defer_mshr].plan_start);
      end

      // Move from random fills to operations of every kind
      if (fills_only && retired >= target) begin
        fills_only = 1'b0;
        if (run_random) begin
          target = retired + TARGET_OPS;
          $display("miss_engine: random operations of every kind until %0d have retired", target);
        end
      end

      // Release the near side once the far read buffer is full
      if (near_stall && (free_count == 0 || now >= case_start + STALL_LIMIT)) begin
        $display("miss_engine: near side released at cycle %0d with %0d FRB entries free", now,
                 free_count);
        near_stall = 1'b0;
      end

      // Start the next directed case on an empty engine
      if (directed && script.size() == 0 && !mshr_valid && defer_mshr < 0) begin
        bit idle;
        idle = free_count == FRB_ENTRIES;
        for (int unsigned m = 0; m < MSHRS; m++) if (live[m] || kept[m]) idle = 1'b0;
        if (idle && case_index == CASES) begin
          directed = 1'b0;
          fill_min = 4;
          fill_max = 60;
          error_pct = 3;
          far_ready_pct = 70;
          fills_only = 1'b1;
          target = retired;
          if (run_fills) begin
            target = retired + FILL_OPS;
            $display("miss_engine: random fills, most of them deferred, until %0d have retired",
                     target);
          end
        end else if (idle) begin
          load_case(case_index);
          case_index++;
          case_start = now;
        end
      end

      // Allocation, with the demanded request held in the same cycle
      if (!mshr_valid) begin
        mshr_alloc_t op;
        bit defer;
        bit want;
        want = 1'b0;
        if (directed) begin
          if (script.size() != 0 && now >= case_start + script[0].at) begin
            op = script[0].op;
            defer = script[0].defer;
            want = 1'b1;
          end
        end else if (fills_only) begin
          if ($urandom_range(99) < 2) begin
            op = random_op(OP_FILL);
            defer = $urandom_range(99) < 80;
            want = 1'b1;
          end
        end else if ($urandom_range(99) < alloc_pct) begin
          op = random_op(op_kind_e'($urandom_range(3)));
          defer = op.kind == OP_FILL && $urandom_range(99) < 75;
          want = 1'b1;
        end
        if (want && may_raise(op, defer)) begin
          mshr_alloc = op;
          mshr_defer = defer;
          mshr_valid = 1'b1;
          if (directed) begin
            alloc_delay = script[0].delay;
            alloc_park  = script[0].park;
            alloc_start = script[0].start < 0 ? $urandom_range(ROW_SLOTS - 1) : script[0].start;
            void'(script.pop_front());
          end else begin
            // Weight the shortest and longest delays
            alloc_delay = $urandom_range(4) == 0 ? 1 + 19 * $urandom_range(1) :
                $urandom_range(20, 1);
            alloc_start = $urandom_range(ROW_SLOTS - 1);
            alloc_park = 1'b0;
          end
          // Move the placement start off the allocation's start, to catch a fill slot taken
          // from the allocation
          if (alloc_start == int'(op.start)) alloc_start = (alloc_start + 1) % ROW_SLOTS;
        end
      end

      // A held request may wait several cycles for hold-queue space, and is sent as a hit
      // instead if its MSHR retires meanwhile
      hold_take = 1'b0;
      if (pend_left != 0) begin
        pend_left--;
        if (pend_left == 0) begin
          hold_pend = 1'b0;
          if (live[hold_pend_mshr]) begin
            hold_take = 1'b1;
            hold_take_mshr = hold_pend_mshr;
          end
        end
      end else if ($urandom_range(99) < 6) begin
        int unsigned m;
        m = $urandom_range(MSHRS - 1);
        if (live[m]) begin
          hold_pend = 1'b1;
          hold_pend_mshr = MSHR_W'(m);
          pend_left = $urandom_range(6, 1);
        end
      end
      place_hold = 1'b0;
      if (hold_take) begin
      end else if (place_valid && $urandom_range(99) < 70) begin
        hold_take = 1'b1;
        hold_take_mshr = place_mshr;
        place_hold = 1'b1;
      end else if (mshr_valid && mshr_ready && !mshr_defer && $urandom_range(99) < 70) begin
        hold_take = 1'b1;
        hold_take_mshr = mshr_alloc_idx;
      end else if ($urandom_range(99) < 8) begin
        int unsigned m;
        int unsigned total;
        m = $urandom_range(MSHRS - 1);
        // Stay within the hold queue, as the tag pipeline does
        total = 0;
        for (int unsigned k = 0; k < MSHRS; k++) if (live[k]) total += mm[k].held;
        if (live[m] && total < HOLD_ENTRIES - 4) begin
          hold_take = 1'b1;
          hold_take_mshr = MSHR_W'(m);
        end
      end

      // Name the line of the taken request
      if (hold_take && live[hold_take_mshr] && !mm[hold_take_mshr].placed) early_holds++;
      hold_take_query = '0;
      if (place_hold) begin
        hold_take_query = '{
            sb: sb_of(mm[place_mshr].op.tag, mm[place_mshr].op.set),
            line: mm[place_mshr].op.line
        };
      end else if (hold_take && mshr_valid && mshr_ready && hold_take_mshr == mshr_alloc_idx) begin
        hold_take_query = '{sb: sb_of(mshr_alloc.tag, mshr_alloc.set), line: mshr_alloc.line};
      end else if (hold_take && live[hold_take_mshr]) begin
        hold_take_query = pending_query(mm[hold_take_mshr]);
      end

      // Hold queue releases a request whose line is in place or whose MSHR has op_ready
      hold_release = 1'b0;
      if ($urandom_range(99) < 50) begin
        int unsigned start;
        start = $urandom_range(MSHRS - 1);
        for (int unsigned k = 0; k < MSHRS; k++) begin
          int unsigned m;
          m = (start + k) % MSHRS;
          if (!hold_release && live[m] && mm[m].held != 0) begin
            int at;
            at = -1;
            foreach (mm[m].held_keys[i]) begin
              int unsigned key;
              key = mm[m].held_keys[i];
              if (at < 0 && (op_ready[m] || (key >= SB_LINES ? mm[m].placed_nb[key-SB_LINES] :
                                               mm[m].placed_own[key]))) begin
                at = i;
              end
            end
            if (at >= 0) begin
              int unsigned key;
              key = mm[m].held_keys[at];
              hold_release = 1'b1;
              hold_release_mshr = MSHR_W'(m);
              release_query = key >= SB_LINES ?
                  '{sb: sb_of(mm[m].op.nb_tag, mm[m].op.set), line: LINE_W'(key - SB_LINES)} :
                  '{sb: sb_of(mm[m].op.tag, mm[m].op.set), line: LINE_W'(key)};
              if (!op_ready[m]) early_releases++;
              mm[m].held_keys.delete(at);
            end
          end
        end
      end

      // CAM query, mostly on a live super-block
      cam_query_valid = $urandom_range(99) < 60;
      cam_query.sb =
          sb_of(TAG_W'($urandom_range(TAG_POOL - 1)), SET_W'($urandom_range(TEST_SETS - 1)));
      cam_query.line = LINE_W'($urandom_range(SB_LINES - 1));
      begin
        int unsigned m;
        m = $urandom_range(MSHRS - 1);
        if (live[m] && $urandom_range(99) < 70) begin
          cam_query.sb = ($urandom_range(3) == 0 && mm[m].op.kind == OP_RELOCATE) ?
              sb_of(mm[m].op.nb_tag, mm[m].op.set) : sb_of(mm[m].op.tag, mm[m].op.set);
        end
      end

      // Victim group look-up, mostly on super-blocks with a live MSHR or a record
      begin
        logic [SB_ADDR_W-1:0] known[$];
        line_vec_t known_lines[$];
        line_vec_t open_lines[$];
        for (int unsigned m = 0; m < MSHRS; m++) begin
          if (live[m] || kept[m]) begin
            line_vec_t open;
            open = '0;
            foreach (mm[m].far_lines[i]) open[mm[m].far_lines[i]] = 1'b1;
            for (int unsigned f = 0; f < FRB_ENTRIES; f++) begin
              if (fill_pending[f] && frb_mshr[f] == m) open[frb_line[f]] = 1'b1;
            end
            known.push_back(sb_of(mm[m].op.tag, mm[m].op.set));
            known_lines.push_back(mm[m].op.fetch);
            open_lines.push_back(open);
          end
          if (rec_valid[m]) begin
            known.push_back(rec_sb[m]);
            known_lines.push_back(rec_lines[m]);
            open_lines.push_back('0);
          end
        end
        group = '0;
        group.set = SET_W'($urandom_range(TEST_SETS - 1));
        if (known.size() != 0) group.set = known[$urandom_range(known.size()-1)][SET_W-1:0];
        for (int unsigned t = 0; t < TAGS; t++) begin
          logic [SB_ADDR_W-1:0] pick;
          group.mask[t] = $urandom_range(1);
          group.victim[t].tag = TAG_W'($urandom_range(TAG_POOL - 1));
          if (known.size() != 0 && $urandom_range(99) < 60) begin
            pick = known[$urandom_range(known.size()-1)];
            if (pick[SET_W-1:0] == group.set) group.victim[t].tag = pick[SB_ADDR_W-1:SET_W];
          end
        end

        // Take some groups, and decide full writes mostly on lines that misses fetch
        group_take = !directed && !fills_only && $urandom_range(99) < 10;
        group_idx = GROUP_W'($urandom_range(GROUPS - 1));
        full_valid = !directed && !fills_only && known.size() != 0 && $urandom_range(99) < 8;
        full_line = '0;
        if (full_valid) begin
          int unsigned k;
          int unsigned lines[$];
          k = $urandom_range(known.size() - 1);
          lines.delete();
          full_line.sb = known[k];
          full_line.line = LINE_W'($urandom_range(SB_LINES - 1));
          // Prefer a line whose far read has not returned, to reach failures after the write
          for (int unsigned j = 0; j < SB_LINES; j++) if (open_lines[k][j]) lines.push_back(j);
          if (lines.size() == 0 || $urandom_range(1) == 0) begin
            lines.delete();
            for (int unsigned j = 0; j < SB_LINES; j++) if (known_lines[k][j]) lines.push_back(j);
          end
          if (lines.size() != 0 && $urandom_range(99) < 75)
            full_line.line = LINE_W'(lines[$urandom_range(lines.size() - 1)]);
        end
      end

      // Far side: ready, one fill return, credit count
      far_rd_ready   = $urandom_range(99) < far_ready_pct;
      far_fill_valid = 1'b0;
      for (int unsigned f = 0; f < FRB_ENTRIES; f++) begin
        if (!far_fill_valid && fill_pending[f] && fill_due[f] <= now) begin
          far_fill_valid = 1'b1;
          far_fill.mshr  = MSHR_W'(frb_mshr[f]);
          far_fill.line  = LINE_W'(frb_line[f]);
          far_fill.frb   = FRB_IDX_W'(f);
          // Fail half the fills of fully written lines, to reach late failures around a group
          far_fill.error =
              $urandom_range(99) < (full_lines[frb_mshr[f]][frb_line[f]] ? 50 : error_pct);
          if (mm[frb_mshr[f]].deferred) begin
            if (mm[frb_mshr[f]].placed) begin
              late_fills++;
            end else begin
              early_fills++;
              mm[frb_mshr[f]].early_fills++;
            end
          end
          frb_error[f] = far_fill.error;
          fill_pending[f] = 1'b0;
          if (far_fill.error) fill_errors++;
        end
      end
      for (int unsigned f = 0; f < FRB_ENTRIES; f++) begin
        if (free_pending[f] && free_due[f] <= now) begin
          free_pending[f] = 1'b0;
          frb_busy[f] = 1'b0;
          free_count++;
        end
      end
      frb_free = (FRB_IDX_W + 1)'(free_count);

      // Repair steps: take them at random and decide them a few cycles later
      repair_ready = $urandom_range(99) < 50;
      repair_done = 1'b0;
      repair_done_idx = '0;
      if (repair_due.size() != 0 && repair_due[0] <= now) begin
        repair_done = 1'b1;
        repair_done_idx = MSHR_W'(repair_queue[0]);
        void'(repair_queue.pop_front());
        void'(repair_due.pop_front());
      end
      hold_check = hold_release ? release_query : '0;
      s4_query   = '0;

      // Near side: ready, move data returns, move-buffer reads
      near_ready = !near_stall && $urandom_range(99) < 70;
      move_wr_en = 1'b0;
      move_rd_en = 1'b0;
      for (int unsigned e = 0; e < MOVE_ENTRIES; e++) begin
        if (!move_wr_en && mv_state[e] == 1 && mv_due[e] <= now) begin
          move_wr_en   = 1'b1;
          move_wr_idx  = MOVE_IDX_W'(e);
          move_wr_data = DATA_W'(mv_data[e]) | (DATA_W'($urandom) << 64);
          mv_state[e]  = 2;
        end
        if (!move_rd_en && mv_state[e] == 3 && mv_due[e] <= now) begin
          move_rd_en = 1'b1;
          move_rd_idx = MOVE_IDX_W'(e);
          check_move_rd = 1'b1;
          move_rd_expect = mv_data[e];
          move_rd_entry = e;
          mv_state[e] = 0;
        end
      end
      #1;

      // Line reports follow the near writes one cycle later
      check(moved_valid == exp_place, $sformatf(
            "line report %0d, expected %0d", moved_valid, exp_place));
      if (moved_valid && live[moved_mshr]) begin
        check(mm[moved_mshr].placed, $sformatf(
              "line report of MSHR %0d before its placement", moved_mshr));
      end
      if (moved_valid && exp_place) begin
        check(32'(moved_mshr) == exp_mshr && moved_nb == exp_nb && 32'(moved_line) == exp_line,
              $sformatf(
              "line report MSHR %0d nb %0d line %0d, expected MSHR %0d nb %0d line %0d",
              moved_mshr,
              moved_nb,
              moved_line,
              exp_mshr,
              exp_nb,
              exp_line
              ));
        if (live[exp_mshr]) begin
          if (exp_nb) mm[exp_mshr].placed_nb[exp_line] = 1'b1;
          else mm[exp_mshr].placed_own[exp_line] = 1'b1;
        end
        places++;
        if (exp_nb) nb_places++;

        // Count reports on a line that another live operation also moves
        if (live[exp_mshr]) begin
          logic [SB_ADDR_W-1:0] sb;
          sb = exp_nb ? sb_of(mm[exp_mshr].op.nb_tag, mm[exp_mshr].op.set) :
              sb_of(mm[exp_mshr].op.tag, mm[exp_mshr].op.set);
          for (int unsigned o = 0; o < MSHRS; o++) begin
            if (o != exp_mshr && live[o] && pending(mm[o], sb, exp_line)) begin
              shared_places++;
              break;
            end
          end
        end
      end
      exp_place = 1'b0;

      // The look-up of last cycle's insert answers from the lines reported so far
      if (hold_look_valid) begin
        mshr_model x;
        bit nb;
        check(live[hold_look_mshr], $sformatf("look-up on free MSHR %0d", hold_look_mshr));
        x  = mm[hold_look_mshr];
        nb = hold_look.sb != sb_of(x.op.tag, x.op.set);
        check(hold_look_nb == nb, $sformatf(
              "look-up on MSHR %0d named neighbour %0d, expected %0d",
              hold_look_mshr,
              hold_look_nb,
              nb
              ));
        check(hold_in_place == (nb ? x.placed_nb[hold_look.line] : x.placed_own[hold_look.line]),
              $sformatf(
              "look-up on MSHR %0d line %0d in place %0d",
              hold_look_mshr,
              hold_look.line,
              hold_in_place
              ));
        if (hold_in_place) placed_inserts++;
        if (nb) nb_inserts++;
      end

      // A failed MSHR stays busy after it finished until its record is free
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (kept[m] && !busy[m]) begin
          check(!rec_valid[m], $sformatf("MSHR %0d freed while its record was taken", m));
          rec_valid[m] = 1'b1;
          rec_sent[m] = 1'b0;
          rec_sb[m] = sb_of(mm[m].op.tag, mm[m].op.set);
          rec_lines[m] = failed_lines[m];
          rec_drop[m] = drop_lines[m];
          kept[m] = 1'b0;
          records++;
        end
        if (kept[m]) kept_cycles++;
      end

      // Busy MSHRs match the model
      for (int unsigned m = 0; m < MSHRS; m++) begin
        check(busy[m] == (live[m] || kept[m]), $sformatf(
              "MSHR %0d busy %0d, expected %0d", m, busy[m], live[m] || kept[m]));
      end

      // Offered and decided repairs name valid records
      if (repair_valid) begin
        int unsigned r;
        r = 32'(repair_req.record);
        check(rec_valid[r] && !rec_sent[r], $sformatf("repair offered for record %0d", r));
        check({repair_req.tag, repair_req.set} == rec_sb[r], $sformatf(
              "repair of record %0d names the wrong super-block", r));
        if (repair_ready) begin
          rec_sent[r] = 1'b1;
          repair_queue.push_back(r);
          // Slow phases keep records taken long enough for a failed MSHR to wait on one
          repair_due.push_back(now + (((now / 4000) % 2 == 0) ? $urandom_range(30, 1
                               ) : $urandom_range(1500, 200)));
        end
      end
      if (repair_done) begin
        check(repair_drop == rec_drop[repair_done_idx], $sformatf(
              "record %0d drops lines %h, expected %h",
              repair_done_idx,
              repair_drop,
              rec_drop[repair_done_idx]
              ));
      end

      // Check the drops of the victim group and the late drop of last cycle's error
      begin
        bit any_drop;
        any_drop = 1'b0;
        for (int unsigned t = 0; t < TAGS; t++) begin
          line_vec_t expected;
          logic [SB_ADDR_W-1:0] victim_sb;
          victim_sb = sb_of(group.victim[t].tag, group.set);
          expected  = '0;
          for (int unsigned m = 0; m < MSHRS; m++) begin
            if ((live[m] || kept[m]) && sb_of(mm[m].op.tag, mm[m].op.set) == victim_sb)
              expected |= drop_lines[m];
            if (rec_valid[m] && rec_sb[m] == victim_sb) expected |= rec_drop[m];
          end
          check(group_drop[t] == expected, $sformatf(
                "victim %0d of set %0d tag %0d drops %h, expected %h",
                t,
                group.set,
                group.victim[t].tag,
                group_drop[t],
                expected
                ));
          if (expected != '0) any_drop = 1'b1;
        end
        if (any_drop) group_drops++;
        check(late_drop_valid == late_due, $sformatf(
              "late drop %0d, expected %0d", late_drop_valid, late_due));
        if (late_due && late_drop_valid) begin
          check(late_drop_sb == late_sb && late_drop_line == late_line &&
                  32'(late_drop_group) == late_group, $sformatf(
                "late drop of %h line %0d in group %0d, expected %h line %0d in group %0d",
                late_drop_sb,
                late_drop_line,
                late_drop_group,
                late_sb,
                late_line,
                late_group
                ));
          late_drops++;
        end
      end

      // Check the CAM answer against the live operations
      if (cam_query_valid) begin
        int youngest;
        bit line_failed;
        youngest = -1;
        line_failed = 1'b0;
        for (int unsigned m = 0; m < MSHRS; m++) begin
          if ((live[m] || kept[m]) && pending(
                  mm[m], cam_query.sb, cam_query.line
              ) && (youngest < 0 || mm[m].seq > mm[youngest].seq)) begin
            youngest = m;
          end
          if ((live[m] || kept[m]) && sb_of(
                  mm[m].op.tag, mm[m].op.set
              ) == cam_query.sb && failed_lines[m][cam_query.line])
            line_failed = 1'b1;
          if (rec_valid[m] && rec_sb[m] == cam_query.sb && rec_lines[m][cam_query.line])
            line_failed = 1'b1;
        end
        check(cam_result.failed == line_failed, $sformatf(
              "CAM failed %0d, expected %0d", cam_result.failed, line_failed));
        if (line_failed) failed_hits++;
        check(cam_result.hit == (youngest >= 0), $sformatf(
              "CAM hit %0d, expected %0d", cam_result.hit, youngest >= 0));
        if (youngest >= 0) begin
          check(cam_result.mshr == MSHR_W'(youngest), $sformatf(
                "CAM names MSHR %0d, expected %0d", cam_result.mshr, youngest));
          cam_hits++;
        end
      end

      // op_ready only once every near operation was taken
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (live[m] && op_ready[m] && !mm[m].ready_seen) begin
          mshr_model x;
          x = mm[m];
          x.ready_seen = 1'b1;
          check(
              x.go && x.reads_done == x.move_src.size() && x.writes_done == x.move_src.size() &&
                x.fills_done == x.fills_total,
              $sformatf("MSHR %0d op_ready too early", m));
          check(x.placed_own == expect_own(x, error_lines[m]), $sformatf(
                "MSHR %0d reported own lines %h, expected %h",
                m,
                x.placed_own,
                expect_own(
                    x, error_lines[m]
                )
                ));
          check(x.placed_nb == (x.op.kind == OP_RELOCATE ? x.op.nb_present : '0), $sformatf(
                "MSHR %0d reported neighbour lines %h, expected %h", m, x.placed_nb, x.op.nb_present
                ));
        end
        check(live[m] || op_ready[m], $sformatf("free MSHR %0d without op_ready", m));
        if (live[m] && !mm[m].placed) begin
          check(!op_ready[m], $sformatf("MSHR %0d raised op_ready before its placement", m));
        end
      end

      // Retirement
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (chain_done[m]) begin
          check(live[m], $sformatf("MSHR %0d retired while free", m));
          if (live[m]) begin
            mshr_model x;
            x = mm[m];
            check(x.ready_seen && op_ready[m], $sformatf("MSHR %0d retired without op_ready", m));
            check(x.placed, $sformatf("MSHR %0d retired before its placement", m));
            check(x.held == 0 && !(hold_insert && hold_insert_mshr == MSHR_W'(m)) &&
                  !(hold_take && hold_take_mshr == MSHR_W'(m)), $sformatf(
                  "MSHR %0d retired with %0d held", m, x.held));
            check(
                x.reads_done == x.move_src.size() && x.writes_done == x.move_src.size() &&
                  x.fills_done == x.fills_total && x.far_lines.size() == 0,
                $sformatf("MSHR %0d retired with work left", m));
            begin
              int bad;
              bad = -1;
              for (int unsigned k = 0; k < ROW_SLOTS; k++) begin
                if (bad < 0 && row[x.op.set[1:0]][k] != x.expect_row[k]) bad = k;
              end
              check(bad < 0, $sformatf(
                    "MSHR %0d kind %0d set %0d slot %0d holds %h, expected %h",
                    m,
                    x.op.kind,
                    x.op.set,
                    bad,
                    row[x.op.set[1:0]][bad],
                    x.expect_row[bad]
                    ));
            end
            live[m] = 1'b0;
            kept[m] = error_lines[m] != '0;
            set_owner[x.op.set] = -1;
            retired++;
          end
        end
      end

      // Find the live operations that a group taken now evicts for the first time
      begin
        bit [MSHRS-1:0] evict_now;
        evict_now = '0;
        for (int unsigned m = 0; m < MSHRS; m++) begin
          for (int unsigned t = 0; t < TAGS; t++) begin
            if (group_take && (live[m] || kept[m]) && !evicted[m] && group.mask[t] &&
                sb_of(group.victim[t].tag, group.set) == sb_of(mm[m].op.tag, mm[m].op.set))
              evict_now[m] = 1'b1;
          end
        end

        // Errors take effect at the clock edge. A late drop goes to the first group that
        // evicted the super-block, unless a decision older than that group defined the line.
        late_due = 1'b0;
        if (far_fill_valid && far_fill.error) begin
          int unsigned f;
          int unsigned j;
          line_vec_t keep;
          f = far_fill.mshr;
          j = far_fill.line;
          keep = evicted[f] ? evict_keep[f] : full_lines[f] | fresh_lines[f];
          late_due = (evicted[f] || evict_now[f]) && !keep[j];
          late_group = evicted[f] ? evict_group[f] : group_idx;
          if (late_due && full_lines[f][j]) late_after_full++;
          if ((evicted[f] || evict_now[f]) && keep[j] && full_lines[f][j]) kept_by_full++;
          error_lines[f][j] = 1'b1;
          if (!full_lines[f][j]) failed_lines[f][j] = 1'b1;
          if (!full_lines[f][j] && !fresh_lines[f][j]) drop_lines[f][j] = 1'b1;
          late_sb = sb_of(mm[f].op.tag, mm[f].op.set);
          late_line = far_fill.line;
        end

        // Keep the lines defined at the first eviction
        for (int unsigned m = 0; m < MSHRS; m++) begin
          if (evict_now[m]) begin
            evicted[m] = 1'b1;
            evict_group[m] = group_idx;
            evict_keep[m] = full_lines[m] | fresh_lines[m];
            evictions++;
          end
        end
      end

      // A full write ends the failure of its line for later decisions and drops
      if (full_valid) begin
        full_writes++;
        for (int unsigned m = 0; m < MSHRS; m++) begin
          if ((live[m] || kept[m]) && sb_of(mm[m].op.tag, mm[m].op.set) == full_line.sb) begin
            full_lines[m][full_line.line] = 1'b1;
            failed_lines[m][full_line.line] = 1'b0;
            drop_lines[m][full_line.line] = 1'b0;
          end
          if (rec_valid[m] && rec_sb[m] == full_line.sb) begin
            rec_lines[m][full_line.line] = 1'b0;
            rec_drop[m][full_line.line]  = 1'b0;
          end
        end
      end

      // Repairs take effect at the clock edge
      if (repair_done) begin
        rec_valid[repair_done_idx] = 1'b0;
        repairs++;
      end

      // Hold bookkeeping
      if (hold_insert && live[hold_insert_mshr]) begin
        bit nb;
        nb = hold_insert_query.sb !=
            sb_of(mm[hold_insert_mshr].op.tag, mm[hold_insert_mshr].op.set);
        mm[hold_insert_mshr].held++;
        mm[hold_insert_mshr].held_keys.push_back(
            nb ? SB_LINES + hold_insert_query.line : hold_insert_query.line);
      end
      if (hold_release) mm[hold_release_mshr].held--;

      // Far reads: order within an MSHR, oldest MSHR first, interlock, credits
      far_new = far_rd_valid && (!far_prev_valid || far_prev_accept);
      if (far_rd_valid && live[far_rd.mshr] && !mm[far_rd.mshr].placed) begin
        mm[far_rd.mshr].early_offers++;
      end
      if (far_new) begin
        int unsigned m;
        m = far_rd.mshr;
        for (int unsigned o = 0; o < MSHRS; o++) begin
          if (live[m] && live[o] && o != m && mm[o].seq < mm[m].seq && mm[o].far_lines.size() != 0) begin
            check(mm[o].blocked_until + WB_LAG >= now, $sformatf(
                  "far read of MSHR %0d ahead of older MSHR %0d, blocked until cycle %0d",
                  m,
                  o,
                  mm[o].blocked_until
                  ));
          end
        end
      end
      if (far_rd_valid && far_rd_ready) begin
        int unsigned m;
        m = far_rd.mshr;
        far_reads++;
        check(live[m], $sformatf("far read for free MSHR %0d", m));
        check(free_count != 0, "far read without a free FRB entry");
        if (live[m] && free_count != 0) begin
          mshr_model   x;
          int unsigned f;
          x = mm[m];
          check(!wb_blocked(x), $sformatf("far read of MSHR %0d before an older group retired", m));
          // A line sent back by its look-up returns after the others
          begin
            int at;
            at = -1;
            foreach (x.far_lines[i]) if (far_rd.line == LINE_W'(x.far_lines[i])) at = i;
            check(at >= 0, $sformatf("MSHR %0d far read of line %0d not due", m, far_rd.line));
            if (at > 0) begin
              x.far_lines.delete(at);
              x.far_lines.push_front(int'(far_rd.line));
            end
          end
          check(!far_rd_fwd, "forward without a write-back buffer hit");
          check(far_rd.line_addr == {x.op.tag, x.op.set, SLICE, far_rd.line}, $sformatf(
                "far address %h is wrong", far_rd.line_addr));
          if (x.far_lines.size() != 0) void'(x.far_lines.pop_front());
          f = $urandom_range(FRB_ENTRIES - 1);
          while (frb_busy[f]) f = (f + 1) % FRB_ENTRIES;
          frb_busy[f]  = 1'b1;
          frb_mshr[f]  = m;
          frb_line[f]  = far_rd.line;
          frb_token[f] = far_token(x.op.tag, x.op.set, far_rd.line);
          // Return half the far data of a waiting deferred MSHR early, to keep the parking busy
          if (!directed && x.deferred && !x.placed && $urandom_range(1)) begin
            fill_due[f] = now + $urandom_range(12, 4);
          end else begin
            fill_due[f] = now + $urandom_range(fill_max, fill_min);
          end
          if (x.deferred && !x.placed) x.early_reads++;
          fill_pending[f] = 1'b1;
          free_count--;
          if (free_count < min_free) min_free = free_count;
          if (near_stall && free_count < stall_min_free) stall_min_free = free_count;
        end
      end
      far_prev_valid  = far_rd_valid;
      far_prev_accept = far_rd_valid && far_rd_ready;

      // Near operations
      if (near_valid && near_ready) begin
        int owner;
        int unsigned s;
        near_ops++;
        s = near_req.set;
        owner = (s < TEST_SETS) ? set_owner[s] : -1;
        check(owner >= 0, $sformatf("near operation on set %0d without go", s));
        if (owner >= 0) begin
          mshr_model   x;
          int unsigned slot;
          int unsigned e;
          x = mm[owner];
          slot = near_req.slot;
          e = near_req.index;
          if (!near_req.write) begin
            check(near_req.buffer == NBUF_MOVE && e < MOVE_ENTRIES && mv_state[e%MOVE_ENTRIES] == 0,
                  "move read into a busy entry");
            check(x.reads_done < x.move_src.size() && slot == x.move_src[x.reads_done], $sformatf(
                  "MSHR %0d move read %0d of slot %0d out of order", owner, x.reads_done, slot));
            e = e % MOVE_ENTRIES;
            mv_state[e] = 1;
            mv_data[e] = row[s][slot];
            mv_owner[e] = owner;
            mv_move[e] = x.reads_done;
            mv_due[e] = now + $urandom_range(1, 30);
            x.src_read[slot] = 1'b1;
            x.reads_done++;
          end else if (near_req.buffer == NBUF_MOVE) begin
            e = e % MOVE_ENTRIES;
            check(mv_state[e] == 2 && mv_owner[e] == owner, $sformatf(
                  "move write from entry %0d before its data", e));
            check(slot == x.move_dst[mv_move[e]], $sformatf(
                  "move write to slot %0d, expected %0d", slot, x.move_dst[mv_move[e]]));
            check(!x.is_src[slot] || x.src_read[slot], $sformatf(
                  "slot %0d written before it was read", slot));
            row[s][slot] = mv_data[e];
            exp_place = 1'b1;
            exp_mshr = owner;
            exp_nb = x.move_nb[mv_move[e]];
            exp_line = x.move_line[mv_move[e]];
            mv_state[e] = 3;
            mv_due[e] = now + $urandom_range(0, 6);
            x.writes_done++;
          end else begin
            check(near_req.buffer == NBUF_FRB && e < FRB_ENTRIES, "fill from a bad buffer");
            e = e % FRB_ENTRIES;
            check(mm[frb_mshr[e]].placed, $sformatf(
                  "fill of MSHR %0d written to the near side before its placement", frb_mshr[e]));
            check(frb_busy[e] && !fill_pending[e] && !free_pending[e] && frb_mshr[e] == owner,
                  $sformatf("fill from FRB entry %0d that is not ours", e));
            check(slot == x.fill_slot[frb_line[e]], $sformatf(
                  "fill of line %0d to slot %0d", frb_line[e], slot));
            check(!x.is_src[slot] || x.src_read[slot], $sformatf(
                  "slot %0d filled before it was read", slot));
            row[s][slot] = frb_token[e];
            exp_place = !frb_error[e];
            exp_mshr = owner;
            exp_nb = 1'b0;
            exp_line = frb_line[e];
            free_pending[e] = 1'b1;
            free_due[e] = now + $urandom_range(1, 5);
            x.fills_done++;
          end
        end
      end

      // Check the chain entry
      ins_taken = mshr_valid && mshr_ready;
      begin
        bit chain_due;
        int unsigned chain_mshr;
        int unsigned chain_of_set;
        chain_due = place_valid || (ins_taken && !mshr_defer);
        chain_mshr = place_valid ? place_mshr : mshr_alloc_idx;
        chain_of_set = place_valid ? mm[place_mshr].op.set : mshr_alloc.set;
        check(chain_alloc == chain_due, $sformatf(
              "chain entry %0d, expected %0d", chain_alloc, chain_due));
        if (chain_alloc && chain_due) begin
          check(32'(chain_idx) == chain_mshr && 32'(chain_set) == chain_of_set, $sformatf(
                "chain entry of MSHR %0d set %0d, expected MSHR %0d set %0d",
                chain_idx,
                chain_set,
                chain_mshr,
                chain_of_set
                ));
        end
      end

      // Take the placement
      if (place_valid) begin
        mshr_model x;
        x = mm[place_mshr];
        x.placed = 1'b1;
        x.op.start = place_start;
        for (int unsigned j = 0; j < SB_LINES; j++) x.fill_slot[j] = slot_of(x.op, j);
        if (x.early_reads != 0) early_read_mshrs++;
        if (park_wait) park_fills += x.early_fills;
        park_wait = 1'b0;
        if (directed) begin
          $display(
              "miss_engine: MSHR %0d placed at slot %0d with delay %0d, %0d of %0d far reads and %0d fills before",
              place_mshr, place_start, x.delay, x.early_reads, x.fills_total, x.early_fills);
        end

        // Expect far reads well before a late placement on a quiet engine
        if (x.alone && x.delay >= 11 && x.op.fetch != '0) begin
          quiet_places++;
          check(
              x.early_offers != 0, $sformatf(
              "MSHR %0d placed %0d cycles after allocation without a far read", place_mshr, x.delay
              ));
        end
        defer_mshr = -1;
      end

      // Accepted allocation
      if (ins_taken) begin
        check(!live[mshr_alloc_idx], $sformatf("allocation into live MSHR %0d", mshr_alloc_idx));
        // A younger miss that fetches failed lines again lets write-backs keep them
        for (int unsigned m = 0; m < MSHRS; m++) begin
          if ((live[m] || kept[m]) && sb_of(
                  mm[m].op.tag, mm[m].op.set
              ) == sb_of(
                  mshr_alloc.tag, mshr_alloc.set
              )) begin
            if ((drop_lines[m] & mshr_alloc.fetch) != '0) refetches++;
            fresh_lines[m] |= mshr_alloc.fetch;
            drop_lines[m] &= ~mshr_alloc.fetch;
          end
          if (rec_valid[m] && rec_sb[m] == sb_of(mshr_alloc.tag, mshr_alloc.set)) begin
            if ((rec_drop[m] & mshr_alloc.fetch) != '0) refetches++;
            rec_drop[m] &= ~mshr_alloc.fetch;
          end
        end
        add_mshr(mshr_alloc_idx, mshr_alloc, mshr_defer);
        failed_lines[mshr_alloc_idx] = '0;
        drop_lines[mshr_alloc_idx]   = '0;
        fresh_lines[mshr_alloc_idx]  = '0;
        error_lines[mshr_alloc_idx]  = '0;
        full_lines[mshr_alloc_idx]   = '0;
        evicted[mshr_alloc_idx]      = 1'b0;
        if (mshr_defer) begin
          mm[mshr_alloc_idx].delay = alloc_delay;
          mm[mshr_alloc_idx].plan_start = alloc_start;
          defer_mshr = mshr_alloc_idx;
          place_due = now + alloc_delay;
          park_wait = alloc_park;
          deferrals++;
          if (alloc_delay == 1) next_places++;
          if (alloc_delay == 20) late_places++;
        end
      end

      // Check chain order within the set
      if (chain_alloc) begin
        check(live[chain_idx], $sformatf("chain entry of free MSHR %0d", chain_idx));
        if (live[chain_idx]) begin
          for (int unsigned o = 0; o < MSHRS; o++) begin
            if (live[o] && mm[o].chained && mm[o].op.set == mm[chain_idx].op.set) begin
              check(mm[o].seq < mm[chain_idx].seq, $sformatf(
                    "MSHR %0d entered the chain of set %0d behind younger MSHR %0d",
                    chain_idx,
                    mm[chain_idx].op.set,
                    o
                    ));
            end
          end
          mm[chain_idx].chained   = 1'b1;
          mm[chain_idx].chain_seq = next_chain++;
        end
      end
      check(far_forward == 1'b0, "far_forward without forwarding");

      @(posedge clk);
      #1;
      if (ins_taken) mshr_valid = 1'b0;

      if (now % 20000 == 0) begin
        $display(
            "miss_engine: cycle %0d, %0d allocated, %0d retired, %0d far reads, %0d near ops, %0d checks failed",
            now, allocated, retired, far_reads, near_ops, failed);
      end
    end

    check(retired >= target, $sformatf("only %0d operations retired in %0d cycles", retired, now));

    // Directed cases
    at_least(cases_run, CASES, "directed cases run");
    at_least(park_fills, PARK_LINES, "fills parked by case 9");

    // Case 10 fetches STALL_LINES, more than the FRB holds, and no entry is freed while the
    // near side stalls, so every entry must be taken.
    at_least(FRB_ENTRIES - stall_min_free, FRB_ENTRIES, "FRB entries taken in case 10");

    // Random operations
    // Kinds are drawn evenly, so each expects TARGET_OPS / 4 with a deviation of about 12.
    for (int unsigned k = 0; k < 4; k++) begin
      at_least(kind_count[k], TARGET_OPS / 8, $sformatf("operations of kind %0d", k));
    end

    // Deferred allocations
    // A random deferral is placed after 1 cycle with a chance of 14%, likewise after 20
    // cycles, and its placement inserts a held request with a chance of 70%.
    at_least(deferrals, DEFERRALS / 2, "deferred allocations");
    at_least(next_places, DEFERRALS / 20, "placements in the next cycle");
    at_least(late_places, DEFERRALS / 20, "placements after 20 cycles");
    at_least(early_holds, DEFERRALS / 2, "requests held before their placement");

    // Far side
    // Far reads fail at 3% outside the directed cases. The fixed minimums below are not
    // derived more closely. Each lies far under the hundreds or thousands of such events
    // that the random phases produce.
    at_least(fill_errors, FILL_READS / 100, "far read errors");
    at_least(records, 21, "repair records");
    at_least(repairs, 21, "repairs");
    at_least(kept_cycles, 1, "cycles an MSHR waited for a record");
    at_least(failed_hits, 21, "failed CAM answers");
    at_least(wb_waits, 21, "MSHRs that waited on a write-back group");
    at_least(late_fills, 101, "fills returned after their placement");
    at_least(early_read_mshrs, 51, "MSHRs that read before their placement");
    at_least(quiet_places, 21, "late placements on a quiet engine");
    at_least(group_drops, 101, "victim groups with dropped failed lines");
    at_least(late_drops, 21, "failed lines dropped after their group was taken");
    at_least(refetches, 1, "failed lines fetched again before their repair");
    at_least(full_writes, 1001, "full writes decided");
    at_least(evictions, 101, "first evictions of a live operation");
    at_least(late_after_full, 1, "late drops of a line fully written after its group");
    at_least(kept_by_full, 1, "late failures of a line fully written before its group");

    // Hold queue and line reports
    at_least(cam_hits, 1001, "CAM hits");
    at_least(places, 1001, "lines reported in place");
    at_least(nb_places, 101, "neighbour lines reported");
    at_least(shared_places, 101, "reports on lines another MSHR also moves");
    at_least(early_releases, 101, "requests released before op_ready");
    at_least(placed_inserts, 21, "look-ups on a placed line");
    at_least(nb_inserts, 51, "look-ups on a neighbour line");

    $display("miss_engine: %0d fills, %0d grows, %0d relocations, %0d neighbour evictions",
             kind_count[0], kind_count[1], kind_count[2], kind_count[3]);
    $display("miss_engine: %0d retired, %0d far reads, %0d near operations, %0d CAM hits", retired,
             far_reads, near_ops, cam_hits);
    $display("miss_engine: %0d MSHRs waited on a group, fewest free FRB entries %0d", wb_waits,
             min_free);
    $display("miss_engine: %0d fill errors, %0d records, %0d repairs, %0d failed CAM answers",
             fill_errors, records, repairs, failed_hits);
    $display("miss_engine: %0d groups with dropped lines, %0d late drops, %0d refetched drops",
             group_drops, late_drops, refetches);
    $display("miss_engine: %0d full writes, %0d first evictions, late failures on lines fully written after the group %0d dropped, before it %0d kept",
             full_writes, evictions, late_after_full, kept_by_full);
    $display(
        "miss_engine: %0d lines reported in place, %0d neighbour, %0d also moved by another MSHR",
        places, nb_places, shared_places);
    $display("miss_engine: %0d requests released before op_ready", early_releases);
    $display(
        "miss_engine: %0d deferred allocations, %0d placed in the next cycle, %0d after 20 cycles",
        deferrals, next_places, late_places);
    $display(
        "miss_engine: %0d fills returned before placement and %0d after, %0d MSHRs read before placement",
        early_fills, late_fills, early_read_mshrs);
    $display("miss_engine: %0d requests held on a deferred MSHR before its placement", early_holds);
    $display("miss_engine: %0d late placements on a quiet engine checked for early far reads",
             quiet_places);
    $display("miss_engine: %0d requests held on a placed line, %0d on a neighbour line",
             placed_inserts, nb_inserts);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "miss_engine failed");
    $finish;
  end

endmodule
