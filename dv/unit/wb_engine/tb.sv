// Write-back engine unit testbench

`timescale 1ns / 1ps

module tb;
  import plc_pkg::*;

  localparam int unsigned SEED = 32'h0b0e_2f11;
  localparam int unsigned RUN_CYCLES = 60000;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned LINES_USED = 4;
  localparam int unsigned SLOTS_PER_VICTIM = LINES_USED;
  localparam int unsigned HISTORY = 64;
  localparam logic [SLICE_W-1:0] SLICE = 3'd6;
  localparam int TEST_SETS[2] = '{3, 9};
  localparam int TEST_TAGS[3] = '{5, 6, 7};

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // DUT ports
  logic group_valid, group_ready;
  victim_group_t group;
  logic [GROUP_W-1:0] group_idx;
  logic chain_alloc;
  logic [GROUPS-1:0] chain_go, chain_done, grp_live, grp_read;
  logic fwd_query_valid;
  logic [SB_ADDR_W-1:0] fwd_query_sb;
  logic [LINE_W-1:0] fwd_query_line;
  logic [GROUPS-1:0] fwd_query_mask;
  logic fwd_wait, fwd_hit, fwd_filled;
  logic [WBB_IDX_W-1:0] fwd_wbb, fwd_check_idx;
  logic [GROUP_W-1:0] fwd_group;
  logic near_valid, near_ready;
  near_req_t near_req;
  logic wbb_wr_en;
  logic [WBB_IDX_W-1:0] wbb_wr_idx;
  logic [DATA_W-1:0] wbb_wr_data;
  logic far_wr_valid, far_wr_ready;
  far_wr_req_t far_wr;
  logic wbb_rd_en, wbb_rd_fwd;
  logic [WBB_IDX_W-1:0] wbb_rd_idx;
  logic [DATA_W-1:0] wbb_rd_data;
  logic far_b_valid;
  logic [WBB_IDX_W-1:0] far_b_idx;
  logic writeback;
  logic late_drop_valid;
  logic [GROUP_W-1:0] late_drop_group;
  logic [SB_ADDR_W-1:0] late_drop_sb;
  logic [LINE_W-1:0] late_drop_line;

  plc_wb_engine u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (SLICE),
      .group_valid_i    (group_valid),
      .group_i          (group),
      .group_ready_o    (group_ready),
      .group_idx_o      (group_idx),
      .chain_grp_alloc_o(chain_alloc),
      .chain_grp_go_i   (chain_go),
      .chain_grp_done_o (chain_done),
      .grp_live_o       (grp_live),
      .grp_read_o       (grp_read),
      .group_drop_i     ('0),
      .late_drop_valid_i(late_drop_valid),
      .late_drop_group_i(late_drop_group),
      .late_drop_sb_i   (late_drop_sb),
      .late_drop_line_i (late_drop_line),
      .fwd_query_valid_i(fwd_query_valid),
      .fwd_query_sb_i   (fwd_query_sb),
      .fwd_query_line_i (fwd_query_line),
      .fwd_query_mask_i (fwd_query_mask),
      .fwd_wait_o       (fwd_wait),
      .fwd_hit_o        (fwd_hit),
      .fwd_wbb_o        (fwd_wbb),
      .fwd_group_o      (fwd_group),
      .fwd_check_idx_i  (fwd_check_idx),
      .fwd_filled_o     (fwd_filled),
      .near_valid_o     (near_valid),
      .near_req_o       (near_req),
      .near_ready_i     (near_ready),
      .wbb_wr_en_i      (wbb_wr_en),
      .wbb_wr_idx_i     (wbb_wr_idx),
      .wbb_wr_data_i    (wbb_wr_data),
      .far_wr_valid_o   (far_wr_valid),
      .far_wr_o         (far_wr),
      .far_wr_ready_i   (far_wr_ready),
      .wbb_rd_en_i      (wbb_rd_en),
      .wbb_rd_idx_i     (wbb_rd_idx),
      .wbb_rd_fwd_i     (wbb_rd_fwd),
      .wbb_rd_data_o    (wbb_rd_data),
      .far_b_valid_i    (far_b_valid),
      .far_b_idx_i      (far_b_idx),
      .far_b_err_i      (1'b0),
      .writeback_o      (writeback)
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

  // Victim records, in decision order
  typedef struct {
    int id;
    int group;
    longint unsigned seq;
    int set;
    int tag;
    int start;
    bit [LINES_USED-1:0] pending;
    logic [DATA_W-1:0] token[LINES_USED];
  } record_t;

  record_t records[$];
  longint unsigned seq_next = 1;
  int id_next = 1;

  // Groups, by slot
  bit g_live[GROUPS];
  bit g_read[GROUPS];
  bit g_done[GROUPS];
  int lines_to_read[GROUPS];
  int read_due[GROUPS];
  int g_set[GROUPS];
  longint unsigned g_seq[GROUPS];

  // Row contents and owners, keyed by set and slot
  logic [DATA_W-1:0] row_token[int];
  int row_record[int];
  int next_start[int];

  // Line state, keyed by line address
  int line_writes_open[longint];
  logic [DATA_W-1:0] line_tokens[longint][$];

  // WBB entries read out, by index
  int entry_record[WBB_ENTRIES];
  int entry_line[WBB_ENTRIES];

  // Traffic in flight
  typedef struct {
    int index;
    logic [DATA_W-1:0] data;
    int due;
  } timed_t;

  timed_t near_open[$];
  timed_t b_open[$];
  typedef struct {
    int index;
    longint addr;
  } write_t;
  write_t write_data_due[$];

  typedef struct {
    logic [SB_ADDR_W-1:0] sb;
    int line;
    logic [GROUPS-1:0] mask;
    bit found;
    logic [DATA_W-1:0] token;
    int step;
  } query_t;

  query_t queries[$];

  typedef struct {
    int index;
    logic [DATA_W-1:0] data;
  } copy_t;

  // The copy queue changes only at the falling edge, because the read port is driven from it
  copy_t copies[$];
  copy_t copies_new[$];
  bit copy_pop;
  copy_t copy_reading[$];
  logic [GROUPS-1:0] live_history[$];

  // Knobs and counters
  bit gen_enable = 1'b0;
  int group_percent = 12;
  int query_percent = 60;
  int groups_made = 0;
  int writes_sent = 0;
  int writes_behind = 0;
  int hits = 0;
  int waits = 0;
  int nones = 0;
  int copies_done = 0;
  int late_percent = 4;
  int late_drops = 0;
  int late_shared = 0;
  int near_percent = 70;
  bit chain_hold = 1'b0;

  // Groups asked for by the directed phases, by set, each with one line or random lines
  typedef struct {
    int set;
    bit one_line;
  } request_t;

  request_t directed[$];

  // Near reads taken, by cycle
  int near_cycles[$];

  // Count far B responses that meet a look-up in flight
  // These are coverage counts read from the engine, and the results themselves are checked
  // against the model above.
  int order_b_last = 0;
  int order_b_early = 0;
  int forward_b_pin = 0;
  int forward_b_early = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.ord_valid && u_dut.ord_hit && u_dut.ord_b_now) order_b_last++;
      if (u_dut.ord_valid && u_dut.ord_found && !u_dut.ord_hit) order_b_early++;
      if (u_dut.fwd_hit && far_b_valid && far_b_idx == u_dut.fwd_hit_idx) forward_b_pin++;
      if (u_dut.fwd_valid && u_dut.fwd_found && !u_dut.fwd_hit &&
          !u_dut.record_lines_q[u_dut.fwd_group][u_dut.fwd_victim][u_dut.fwd_line])
        forward_b_early++;
    end
  end

  // Late failure in flight to the engine
  int late_record;
  int late_line;

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic longint line_addr(input int set, input int tag, input int line);
    return longint'({TAG_W'(tag), SET_W'(set), SLICE, LINE_W'(line)});
  endfunction

  function automatic int key(input int set, input int slot);
    return set * ROW_SLOTS + slot;
  endfunction

  function automatic int find_record(input int id);
    foreach (records[i]) if (records[i].id == id) return i;
    return -1;
  endfunction

  // Youngest record in the mask that still has the line to write
  function automatic int youngest(input int set, input int tag, input int line,
                                  input logic [GROUPS-1:0] mask);
    int pick;
    pick = -1;
    foreach (records[i]) begin
      if (records[i].set == set && records[i].tag == tag && records[i].pending[line] &&
          mask[records[i].group] && g_live[records[i].group]) begin
        if (pick < 0 || records[i].seq > records[pick].seq) pick = i;
      end
    end
    return pick;
  endfunction

  // Build a victim group of one or two dirty residents
  function automatic victim_group_t make_group(input int set, input bit one_line,
                                               output record_t made[$]);
    victim_group_t value;
    int count;
    int first_tag;
    value = '0;
    value.set = SET_W'(set);
    count = one_line ? 1 : $urandom_range(1, 2);
    first_tag = $urandom_range(0, 2);
    for (int v = 0; v < count; v++) begin
      record_t record;
      int way;
      way = (v == 0) ? $urandom_range(0, TAGS / 2 - 1) : $urandom_range(TAGS / 2, TAGS - 1);
      record.set = set;
      record.tag = TEST_TAGS[(first_tag+v)%3];
      record.start = next_start.exists(set) ? next_start[set] : 0;
      next_start[set] = (record.start + SLOTS_PER_VICTIM) % ROW_SLOTS;
      record.pending = one_line ? LINES_USED'(1) << $urandom_range(0, LINES_USED - 1) :
          LINES_USED'($urandom_range(1, (1 << LINES_USED) - 1));
      value.mask[way] = 1'b1;
      value.victim[way].tag = TAG_W'(record.tag);
      value.victim[way].start = SLOT_W'(record.start);
      value.victim[way].present = line_vec_t'((1 << LINES_USED) - 1);
      value.victim[way].dirty = line_vec_t'(record.pending);
      for (int l = 0; l < LINES_USED; l++) record.token[l] = random_data();
      made.push_back(record);
    end
    return value;
  endfunction

  record_t offered[$];

  // A group's chain turn comes once every older group of its set has read out
  function automatic logic [GROUPS-1:0] chain_turns();
    logic [GROUPS-1:0] go;
    for (int g = 0; g < GROUPS; g++) begin
      go[g] = g_live[g] && !g_done[g];
      for (int h = 0; h < GROUPS; h++) begin
        if (g_live[h] && !g_done[h] && g_set[h] == g_set[g] && g_seq[h] < g_seq[g]) go[g] = 1'b0;
      end
    end
    return go;
  endfunction

  always @(negedge clk_i) begin
    if (copy_pop) void'(copies.pop_front());
    copy_pop = 1'b0;
    while (copies_new.size() > 0) copies.push_back(copies_new.pop_front());
  end

  // Far writes take the WBB read port, copies take it otherwise
  logic wr_take;
  logic copy_take;

  assign wr_take = far_wr_valid && far_wr_ready;
  assign fwd_check_idx = copies.size() > 0 ? WBB_IDX_W'(copies[0].index) : '0;
  assign copy_take = !wr_take && copies.size() > 0 && fwd_filled;
  assign wbb_rd_en = wr_take || copy_take;
  assign wbb_rd_idx = wr_take ? far_wr.wbb : fwd_check_idx;
  assign wbb_rd_fwd = copy_take;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid <= 1'b0;
      group <= '0;
      near_ready <= 1'b0;
      far_wr_ready <= 1'b0;
      late_drop_valid <= 1'b0;
      wbb_wr_en <= 1'b0;
      far_b_valid <= 1'b0;
      fwd_query_valid <= 1'b0;
      chain_go <= '0;
    end else begin
      cycle++;

      // Track read-out and retirement
      // The chain release and grp_read_o follow the near handshake of the last line by one
      // cycle. A group whose lines were all dropped has no handshake to time them from.
      for (int g = 0; g < GROUPS; g++) begin
        if (chain_done[g]) begin
          check(g_live[g] && !g_done[g] && chain_go[g], $sformatf("group %0d done out of turn", g));
          check(lines_to_read[g] == 0, $sformatf("group %0d released before its last read", g));
          check(read_due[g] == 0 || cycle == read_due[g], $sformatf(
                "group %0d released at %0d, due at %0d", g, cycle, read_due[g]));
          g_done[g] = 1'b1;
        end else if (g_live[g] && !g_done[g] && read_due[g] != 0) begin
          check(cycle < read_due[g], $sformatf("group %0d not released by %0d", g, read_due[g]));
        end
        if (grp_read[g] && g_live[g] && !g_read[g]) begin
          check(lines_to_read[g] == 0, $sformatf("grp_read_o of group %0d before its last read", g
                ));
          g_read[g] = 1'b1;
        end
        check(
            !(g_live[g] && grp_live[g] && read_due[g] != 0 && cycle >= read_due[g] && !grp_read[g]),
            $sformatf("grp_read_o of group %0d late", g));
        if (g_live[g] && g_done[g] && !grp_live[g]) begin
          for (int i = records.size() - 1; i >= 0; i--) begin
            if (records[i].group == g) begin
              check(records[i].pending == '0, $sformatf("group %0d ended with lines to write", g));
              records.delete(i);
            end
          end
          g_live[g] = 1'b0;
        end
        check(!grp_read[g] || (g_live[g] && g_read[g]), $sformatf("grp_read_o of group %0d", g));
        check(grp_live[g] == g_live[g] || (g_live[g] && g_seq[g] == seq_next - 1), $sformatf(
              "grp_live_o of group %0d", g));
      end

      // Drop the late failure that the engine takes at this edge
      if (late_drop_valid) begin
        int i;
        i = find_record(late_record);
        check(i >= 0 && !g_done[records[i].group], "late drop of a group that has read out");
        if (i >= 0) begin
          longint addr;
          addr = line_addr(records[i].set, records[i].tag, late_line);
          if (records[i].pending[late_line]) begin
            lines_to_read[records[i].group]--;
          end
          records[i].pending[late_line] = 1'b0;
          for (int j = 0; j < line_tokens[addr].size(); j++) begin
            if (line_tokens[addr][j] == records[i].token[late_line]) begin
              line_tokens[addr].delete(j);
              break;
            end
          end
          late_drops++;
        end
      end

      // Take the group
      if (group_valid && group_ready) begin
        int g;
        g = int'(group_idx);
        check(!g_live[g], $sformatf("group slot %0d taken while live", g));
        g_live[g] = 1'b1;
        g_read[g] = 1'b0;
        g_done[g] = 1'b0;
        lines_to_read[g] = 0;
        read_due[g] = 0;
        g_set[g] = int'(group.set);
        g_seq[g] = seq_next;
        foreach (offered[i]) begin
          record_t record;
          longint  addr;
          record = offered[i];
          record.id = id_next++;
          record.group = g;
          record.seq = seq_next;
          for (int l = 0; l < LINES_USED; l++) begin
            row_token[key(record.set, record.start+l)] = record.token[l];
            row_record[key(record.set, record.start+l)] = record.id;
            addr = line_addr(record.set, record.tag, l);
            if (record.pending[l]) line_tokens[addr].push_back(record.token[l]);
          end
          lines_to_read[g] += $countones(record.pending);
          records.push_back(record);
        end
        seq_next++;
        groups_made++;
      end
      if (!(group_valid && !group_ready)) begin
        group_valid <= 1'b0;
        if (gen_enable && $urandom_range(0, 99) < group_percent) begin
          offered.delete();
          group <= make_group(TEST_SETS[$urandom_range(0, 1)], 1'b0, offered);
          group_valid <= 1'b1;
        end else if (!gen_enable && directed.size() > 0) begin
          request_t request;
          request = directed.pop_front();
          offered.delete();
          group <= make_group(request.set, request.one_line, offered);
          group_valid <= 1'b1;
        end
      end
      check(chain_alloc == (group_valid && group_ready), "chain allocation pulse");

      // Near reads of the read-out
      if (near_valid && near_ready) begin
        int k;
        int owner;
        timed_t read;
        k = key(int'(near_req.set), int'(near_req.slot));
        check(!near_req.write && near_req.buffer == NBUF_WBB && row_token.exists(k),
              "read-out request");
        read.index = int'(near_req.index);
        read.data  = row_token[k];
        read.due   = cycle + $urandom_range(1, 24);
        near_open.push_back(read);
        near_cycles.push_back(cycle);
        owner = find_record(row_record[k]);
        check(owner >= 0, "read-out of a slot without a live record");
        if (owner >= 0) begin
          longint addr;
          int line;
          line = int'(near_req.slot) - records[owner].start;
          entry_record[read.index] = records[owner].id;
          entry_line[read.index] = line;
          lines_to_read[records[owner].group]--;
          if (lines_to_read[records[owner].group] == 0) read_due[records[owner].group] = cycle + 1;
          addr = line_addr(records[owner].set, records[owner].tag, line);
          if (line_tokens[addr].size() > 1 || line_writes_open[addr] != 0) writes_behind++;
        end
      end
      near_ready <= $urandom_range(0, 99) < near_percent;

      // Fill WBB entries in any order
      wbb_wr_en  <= 1'b0;
      begin
        int due[$];
        due.delete();
        foreach (near_open[i]) if (near_open[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          wbb_wr_en   <= 1'b1;
          wbb_wr_idx  <= WBB_IDX_W'(near_open[pick].index);
          wbb_wr_data <= near_open[pick].data;
          near_open.delete(pick);
        end
      end

      // Check far write data and order per line
      if (write_data_due.size() > 0) begin
        write_t write;
        write = write_data_due.pop_front();
        check(line_tokens[write.addr].size() > 0 && wbb_rd_data == line_tokens[write.addr][0],
              $sformatf("far write of line %h carries the wrong record's data", write.addr));
        if (line_tokens[write.addr].size() > 0) void'(line_tokens[write.addr].pop_front());
      end
      if (wr_take) begin
        longint addr;
        timed_t b;
        write_t write;
        addr = longint'(far_wr.line_addr);
        check(line_writes_open[addr] == 0, $sformatf(
              "second far write of line %h before the B of the first", addr));
        line_writes_open[addr]++;
        write.index = int'(far_wr.wbb);
        write.addr  = addr;
        write_data_due.push_back(write);
        b.index = int'(far_wr.wbb);
        b.due   = cycle + $urandom_range(1, 60);
        b_open.push_back(b);
        writes_sent++;
      end
      far_wr_ready <= $urandom_range(0, 99) < 60;

      // Answer B in any order and clear the record's line
      far_b_valid  <= 1'b0;
      begin
        int due[$];
        due.delete();
        foreach (b_open[i]) if (b_open[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          int pick;
          int index;
          pick  = due[$urandom_range(0, due.size()-1)];
          index = b_open[pick].index;
          b_open.delete(pick);
          far_b_valid <= 1'b1;
          far_b_idx   <= WBB_IDX_W'(index);
          begin
            int owner;
            owner = find_record(entry_record[index]);
            check(owner >= 0, $sformatf("B for WBB entry %0d without its record", index));
            if (owner >= 0) begin
              longint addr;
              addr = line_addr(records[owner].set, records[owner].tag, entry_line[index]);
              records[owner].pending[entry_line[index]] = 1'b0;
              line_writes_open[addr]--;
            end
          end
        end
      end

      // Check look-up results of four cycles ago
      if (queries.size() > 0 && queries[0].step == cycle - 4) begin
        query_t query;
        query = queries.pop_front();
        check(!(fwd_hit && fwd_wait), "hit and wait together");
        if (fwd_hit || fwd_wait) begin
          check(query.mask[fwd_group], $sformatf(
                "look-up answered from group %0d outside the query mask", fwd_group));
        end
        if (fwd_hit) begin
          copy_t copy;
          check(query.found, "forward with no older record pending");
          copy.index = int'(fwd_wbb);
          copy.data  = query.token;
          copies_new.push_back(copy);
          hits++;
        end else if (fwd_wait) begin
          waits++;
        end else begin
          nones++;
        end
      end

      // Copy forwarded lines and check their data
      if (copy_reading.size() > 0) begin
        copy_t copy;
        copy = copy_reading.pop_front();
        check(wbb_rd_data == copy.data, $sformatf(
              "forward from WBB entry %0d is not the youngest older record's data", copy.index));
        copies_done++;
      end
      if (copy_take) begin
        copy_reading.push_back(copies[0]);
        copy_pop = 1'b1;
      end

      // Query a line against a past snapshot of the live groups
      live_history.push_back(grp_live);
      if (live_history.size() > HISTORY) void'(live_history.pop_front());
      fwd_query_valid <= 1'b0;
      if (gen_enable && $urandom_range(0, 99) < query_percent) begin
        query_t query;
        int set;
        int tag;
        set = TEST_SETS[$urandom_range(0, 1)];
        tag = TEST_TAGS[$urandom_range(0, 2)];
        query.sb = {TAG_W'(tag), SET_W'(set)};
        query.line = $urandom_range(0, LINES_USED - 1);
        query.mask = live_history[$urandom_range(0, live_history.size()-1)] & grp_live;
        begin
          int pick;
          pick = youngest(set, tag, query.line, query.mask);
          query.found = pick >= 0;
          query.token = pick >= 0 ? records[pick].token[query.line] : '0;
        end
        query.step = cycle;
        queries.push_back(query);
        fwd_query_valid <= 1'b1;
        fwd_query_sb <= query.sb;
        fwd_query_line <= LINE_W'(query.line);
        fwd_query_mask <= query.mask;
      end

      // Fail a line of a group that waits behind an older group of its set, while no look-up
      // of that line is in flight
      late_drop_valid <= 1'b0;
      if (gen_enable && $urandom_range(0, 99) < late_percent) begin
        logic [GROUPS-1:0] turns;
        int waiting[$];
        waiting.delete();
        turns = chain_turns();
        foreach (records[i]) begin
          if (g_live[records[i].group] && !g_done[records[i].group] &&
              !turns[records[i].group] && records[i].pending != '0)
            waiting.push_back(i);
        end
        if (waiting.size() > 0) begin
          record_t record;
          int lines[$];
          logic [SB_ADDR_W-1:0] sb;
          bit skip;
          record = records[waiting[$urandom_range(0, waiting.size()-1)]];
          lines.delete();
          for (int l = 0; l < LINES_USED; l++) if (record.pending[l]) lines.push_back(l);
          late_record = record.id;
          late_line = lines[$urandom_range(0, lines.size()-1)];
          sb = {TAG_W'(record.tag), SET_W'(record.set)};
          skip = 1'b0;
          foreach (queries[q]) begin
            if (queries[q].sb == sb && queries[q].line == late_line) skip = 1'b1;
          end

          // A far read of a line that a started group still writes is forwarded and cannot
          // fail, so leave such lines alone
          foreach (records[i]) begin
            if (records[i].set == record.set && records[i].tag == record.tag &&
                records[i].pending[late_line] &&
                (turns[records[i].group] || g_done[records[i].group]))
              skip = 1'b1;
          end
          if (!skip) begin
            foreach (records[i]) begin
              if (records[i].id != record.id && records[i].set == record.set &&
                  records[i].tag == record.tag && records[i].pending[late_line])
                late_shared++;
            end
            late_drop_valid <= 1'b1;
            late_drop_group <= GROUP_W'(record.group);
            late_drop_sb <= sb;
            late_drop_line <= LINE_W'(late_line);
          end
        end
      end

      chain_go <= chain_hold ? '0 : chain_turns();
    end
  end

  function automatic bit busy();
    bit any;
    any = group_valid || near_open.size() != 0 || b_open.size() != 0 || copies.size() != 0 ||
        copies_new.size() != 0 || copy_reading.size() != 0 || queries.size() != 0;
    foreach (g_live[g]) any |= g_live[g];
    return any;
  endfunction

  // Wait until every group has ended
  task automatic drain(input string what);
    int start;
    start = cycle;
    while (busy() && cycle - start < DRAIN_LIMIT) @(posedge clk_i);
    check(cycle - start < DRAIN_LIMIT, $sformatf("%s drained in time", what));
    repeat (20) @(posedge clk_i);
    check(grp_live == '0, $sformatf("every group of %s ended", what));
    foreach (line_tokens[addr]) begin
      check(line_tokens[addr].size() == 0, $sformatf("line %h has unwritten data", addr));
    end
  endtask

  // Hand groups while the chain holds them, then let them read out together
  task automatic burst(input int first_set, input int set_count, input int count, output int lines,
                       output int span);
    int made;
    lines = 0;
    foreach (records[i]) lines -= $countones(records[i].pending);
    chain_hold = 1'b1;
    made = groups_made;
    for (int i = 0; i < count; i++) begin
      request_t request;
      request.set = first_set + i % set_count;
      request.one_line = i % 3 == 0;
      directed.push_back(request);
    end
    while (groups_made - made < count) @(posedge clk_i);
    foreach (records[i]) lines += $countones(records[i].pending);
    near_cycles.delete();
    @(posedge clk_i);
    chain_hold = 1'b0;
    drain("the burst");
    span = near_cycles.size() > 0 ? near_cycles[$] - near_cycles[0] + 1 : 0;
    check(near_cycles.size() == lines, $sformatf(
          "%0d lines read out of %0d", near_cycles.size(), lines));
  endtask

  initial begin
    int start;
    int lines;
    int span;
    process::self().srandom(SEED);
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    $display("phase 1: random victim groups of three tags in two sets, with far read look-ups");
    near_percent = 35;
    gen_enable   = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk_i);
    gen_enable = 1'b0;
    drain("phase 1");
    $display("  %0d groups, %0d far writes, %0d read out behind an older write of their line",
             groups_made, writes_sent, writes_behind);
    $display("  look-ups: %0d forwards, %0d waits, %0d without a record; %0d copies checked", hits,
             waits, nones, copies_done);
    check(groups_made > 1000 && writes_sent > 2000, "traffic volume");
    check(writes_behind > 200, "lines read out behind an older write of the same line");
    check(hits > 500 && waits > 200 && nones > 500, "every look-up result seen");
    check(copies_done == hits, "every forward copied");
    $display("  late failures: %0d dropped, %0d with the line also pending in another record",
             late_drops, late_shared);
    check(late_drops > 100, "late failures dropped");
    check(late_shared > 50, "late failures whose line another record still writes");
    $display("  B during a look-up: order %0d in its last cycle, %0d before it; forward %0d %s",
             order_b_last, order_b_early, forward_b_pin,
             $sformatf("with the pin, %0d before the entry search", forward_b_early));
    check(order_b_last > 10 && order_b_early > 10, "B responses during order look-ups");
    check(forward_b_pin > 10 && forward_b_early > 10, "B responses during forward look-ups");

    // Every cycle from the first read to the last takes one line while the near port is ready
    $display("phase 2: 14 groups in 14 sets read out back to back, a third of them one line");
    near_percent = 100;
    burst(100, 14, 14, lines, span);
    $display("  %0d lines read out in %0d cycles", lines, span);
    check(span == lines, $sformatf("read-out left %0d cycles empty", span - lines));

    $display("phase 3: 12 groups in one set, each read out after the one before");
    near_percent = 70;
    burst(TEST_SETS[0], 1, 12, lines, span);
    $display("  %0d lines read out in %0d cycles, %0d far writes behind an older one", lines, span,
             writes_behind);

    $display("phase 4: 14 groups in 3 sets under a slow near port");
    near_percent = 40;
    burst(200, 3, 14, lines, span);
    $display("  %0d lines read out in %0d cycles", lines, span);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "write-back engine test failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "write-back engine test timed out");
  end

endmodule
