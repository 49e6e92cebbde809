// Testbench environment

class tb_dump_entry;

  int data0;
  int tag;
  int start;
  int key;
  bit [127:0] state;

  function int size();
    int count;
    count = 0;
    for (int j = 0; j < 64; j++) if (state[2*j+:2] != 2'd0) count++;
    return count;
  endfunction

endclass

class tb_env;

  virtual tb_axi_if up_vif;
  virtual tb_axi_if near_vif;
  virtual tb_axi_if far_vif;
  virtual tb_apb_if apb_vif;
  virtual tb_slice_if slice_vif;

  tb_axi_master master;
  tb_apb_master apb;
  tb_mem_model near_mem;
  tb_mem_model far_mem;
  tb_scoreboard sb;

  string test_name;
  int seed;
  bit [2:0] slice_id;
  longint cycle;
  int reset_cycles;
  bit in_reset;
  longint reset_release_cycle;
  int watchdog_limit = 20000;
  longint max_cycles = 20_000_000;
  int dump_limit = 128;
  int hint_counter;
  bit [63:0] default_fp = 64'hFFFF;

  // Runs with injected errors skip the tag dump and correct the model's counters
  bit compare_dump = 1'b1;
  int counter_adjust[int];

  function new(string test_name, int seed, virtual tb_axi_if up_vif, virtual tb_axi_if near_vif,
               virtual tb_axi_if far_vif, virtual tb_apb_if apb_vif, virtual tb_slice_if slice_vif);
    tb_rng rng;
    int value;
    this.test_name = test_name;
    this.seed = seed;
    this.up_vif = up_vif;
    this.near_vif = near_vif;
    this.far_vif = far_vif;
    this.apb_vif = apb_vif;
    this.slice_vif = slice_vif;
    if ($value$plusargs("watchdog=%d", value)) watchdog_limit = value;
    if ($value$plusargs("dump_sets=%d", value)) dump_limit = value;
    slice_id = 3'(seed % 7 + 1);
    if ($value$plusargs("slice=%d", value)) slice_id = 3'(value);

    // Build components with their own streams
    rng = new(longint'(seed) * 4 + 1);
    master = new(up_vif, rng);
    apb = new(apb_vif);
    rng = new(longint'(seed) * 4 + 2);
    near_mem = new("near", near_vif, rng, 1'b0, NEAR_RD_MAX, 40);
    near_mem.addr_limit = longint'(SETS) * ROW_SLOTS * 64;
    rng = new(longint'(seed) * 4 + 3);
    far_mem = new("far", far_vif, rng, 1'b1, FAR_RD_MAX, 150);
    far_mem.write_limit = FAR_RD_MAX;
    far_mem.slice_id = slice_id;
    sb = new(up_vif, apb_vif, slice_vif, near_mem, far_mem);
    hint_counter = 256 + (seed % 256) * 97;

    // Check the model build before anything runs
    plc_ref_init(SETS, TAGS, SB_LINES, int'(slice_id));
    if (plc_ref_trace_width() != EVENT_W)
      $fatal(1, "reference model event width %0d, testbench %0d", plc_ref_trace_width(), EVENT_W);
    slice_vif.slice_id = slice_id;
    slice_vif.rst_n = 1'b1;
    reset_cycles = 8;
    in_reset = 1'b1;
    master.reset();
    apb.reset();
    near_mem.reset();
    far_mem.reset();
    sb.reset();
  endfunction

  // Cycle loop: drive after the falling edge, sample before the rising edge
  task run();
    // Give reset a falling edge even when the initial value is random
    #1;
    slice_vif.rst_n = 1'b0;
    forever begin
      @(negedge slice_vif.clk);
      cycle++;
      if (reset_cycles > 0) begin
        if (slice_vif.rst_n) begin
          master.reset();
          apb.reset();
          near_mem.reset();
          far_mem.reset();
          sb.reset();
          default_fp = 64'hFFFF;
        end
        slice_vif.rst_n = 1'b0;
        in_reset = 1'b1;
        reset_cycles--;
      end else if (!slice_vif.rst_n) begin
        slice_vif.rst_n = 1'b1;
        in_reset = 1'b0;
        reset_release_cycle = cycle;
        sb.progress_cycle = cycle;
      end

      master.drive(in_reset);
      apb.drive(in_reset, cycle);
      near_mem.drive(in_reset, cycle);
      far_mem.drive(in_reset, cycle);
      #1;
      master.sample();
      apb.sample(cycle);
      near_mem.sample(cycle);
      far_mem.sample(cycle);
      sb.sample(cycle);

      if (cycle % 50000 == 0) status("progress");
      if (!in_reset && cycle - sb.progress_cycle > longint'(watchdog_limit)) begin
        status("watchdog");
        sb.fail($sformatf("no progress for %0d cycles", watchdog_limit));
        summary();
        $fatal(1, "%s: hang detected by the watchdog", test_name);
      end
      if (cycle > max_cycles) begin
        sb.fail("cycle limit reached");
        summary();
        $fatal(1, "%s: cycle limit", test_name);
      end
    end
  endtask

  function void status(string label);
    $display(
        "[%0d] %s: %0d entries, %0d open, R %0d B %0d, traces %0d, near rd %0d wr %0d, far rd %0d wr %0d",
        cycle, label, sb.entries.size(), sb.open_requests, sb.r_count, sb.b_count, sb.trace_count,
        near_mem.ar_count, near_mem.aw_count, far_mem.ar_count, far_mem.aw_count);
    if (label == "watchdog") begin
      for (int id = 0; id < 256; id++) begin
        if (sb.read_ids[id].size() != 0)
          $display(
              "    ID %0d waits for read %0d (%h)",
              id,
              sb.read_ids[id][0],
              sb.entries[sb.read_ids[id][0]].addr
          );
        if (sb.write_ids[id].size() != 0)
          $display(
              "    ID %0d waits for write %0d (%h)",
              id,
              sb.write_ids[id][0],
              sb.entries[sb.write_ids[id][0]].addr
          );
      end
      $display("    near outstanding %0d, far outstanding %0d, master busy %0d, APB busy %0d",
               near_mem.outstanding(), far_mem.outstanding(), master.busy(), apb.busy());
    end
  endfunction

  function void summary();
    $display("%0d passed, %0d failed", sb.passed, sb.failed);
  endfunction

  // Reset the slice and both memories together
  task apply_reset(int cycles);
    reset_cycles = cycles;
    while (!in_reset) @(posedge slice_vif.clk);
  endtask

  task wait_reset_done();
    while (in_reset) @(posedge slice_vif.clk);
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge slice_vif.clk);
  endtask

  // Address of line of super-block (tag, set) in this slice
  function bit [47:0] addr_of(int tag, int set, int line);
    bit [47:0] addr;
    addr = 48'(tag) << (9 + LINE_W + SET_W);
    addr |= 48'(set) << (9 + LINE_W);
    addr |= 48'(slice_id) << (6 + LINE_W);
    addr |= 48'(line) << 6;
    return addr;
  endfunction

  function int tag_of(bit [47:0] addr);
    return int'(longint'(addr) >> (9 + LINE_W + SET_W));
  endfunction

  function bit [47:0] base_of(int tag, int set);
    return addr_of(tag, set, 0);
  endfunction

  function bit [15:0] fresh_hint();
    hint_counter++;
    return 16'(hint_counter);
  endfunction

  // Upstream requests
  function tb_axi_txn read(bit [47:0] addr, int id, bit [15:0] hint);
    tb_axi_txn txn;
    txn = new();
    txn.id = 8'(id);
    txn.addr = addr;
    txn.user = hint;
    master.read_queue.push_back(txn);
    return txn;
  endfunction

  function tb_axi_txn write(bit [47:0] addr, int id, bit [15:0] hint, bit [511:0] data,
                            bit [63:0] strb);
    tb_axi_txn txn;
    txn = new();
    txn.write = 1'b1;
    txn.id = 8'(id);
    txn.addr = addr;
    txn.user = hint;
    txn.data.push_back(data);
    txn.strb.push_back(strb);
    master.write_queue.push_back(txn);
    return txn;
  endfunction

  function void push(tb_axi_txn txn);
    if (txn.write) master.write_queue.push_back(txn);
    else master.read_queue.push_back(txn);
  endfunction

  // APB transfers
  task apb_transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                    output bit slverr);
    tb_apb_op op;
    op = new();
    op.write = write;
    op.addr = addr;
    op.wdata = wdata;
    apb.queue.push_back(op);
    while (!op.done) @(posedge slice_vif.clk);
    rdata  = op.rdata;
    slverr = op.slverr;
  endtask

  task apb_write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    apb_transfer(1'b1, addr, data, unused, slverr);
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    apb_transfer(1'b0, addr, '0, data, slverr);
  endtask

  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    apb_write(addr, data, slverr);
    sb.check(!slverr, $sformatf("APB write %h to %03h answered PSLVERR", data, addr));
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb_read(addr, data, slverr);
    sb.check(!slverr, $sformatf("APB read of %03h answered PSLVERR", addr));
  endtask

  // Decision-affecting registers
  task set_default_fp(bit [63:0] footprint);
    if (footprint[31:0] != default_fp[31:0]) reg_write(12'h010, footprint[31:0]);
    if (footprint[63:32] != default_fp[63:32]) reg_write(12'h014, footprint[63:32]);
    default_fp = footprint;
  endtask

  task set_policy(int policy);
    reg_write(12'h008, 32'(policy));
  endtask

  task set_thresh(int t1, int t2, int t3);
    reg_write(12'h00C, {8'h0, 8'(t3), 8'(t2), 8'(t1)});
  endtask

  task set_maint_range(bit [47:0] lo, bit [47:0] hi);
    reg_write(12'h020, lo[31:0]);
    reg_write(12'h024, {16'h0, lo[47:32]});
    reg_write(12'h028, hi[31:0]);
    reg_write(12'h02C, {16'h0, hi[47:32]});
  endtask

  // Poll MAINT_STATUS until busy clears
  task wait_maint_done(int limit);
    bit [31:0] status_value;
    longint start;
    start = cycle;
    do begin
      reg_read(12'h034, status_value);
      if (cycle - start > longint'(limit)) begin
        sb.fail($sformatf("maintenance still busy after %0d cycles", limit));
        return;
      end
    end while (status_value[0]);
    $display("[%0d] maintenance done after %0d cycles", cycle, cycle - start);
  endtask

  // Wait until the last maintenance trace reaches a set
  task wait_maint_step(int set);
    while (!(sb.walk_active && sb.walk_next_set > set) && !(sb.walk_last_seen))
      @(posedge slice_vif.clk);
  endtask

  task wait_accepted(int count);
    while (sb.entries.size() < count) @(posedge slice_vif.clk);
  endtask

  // Wait until every upstream request is answered
  task wait_idle();
    while (master.busy() || sb.open_requests != 0) @(posedge slice_vif.clk);
  endtask

  // Wait until the memories have been quiet for a while
  task drain();
    int quiet;
    wait_idle();
    while (apb.busy()) @(posedge slice_vif.clk);
    quiet = 0;
    while (quiet < 300) begin
      @(posedge slice_vif.clk);
      if (near_mem.outstanding() != 0 || far_mem.outstanding() != 0 || near_vif.arvalid ||
          near_vif.awvalid || near_vif.wvalid || far_vif.arvalid || far_vif.awvalid ||
          far_vif.wvalid || master.busy())
        quiet = 0;
      else quiet++;
    end
  endtask

  // Poll DBG_STATUS until the debug read of one way is done
  task wait_debug_done(int set, int way);
    bit [31:0] value;
    longint start;
    longint quiet_since;
    start = cycle;
    do begin
      reg_read(12'h064, value);

      // The polls themselves count as progress for the watchdog, so apply its limit here to
      // the time without any other activity
      quiet_since = sb.slice_progress_cycle > start ? sb.slice_progress_cycle : start;
      if (!value[0] && cycle - quiet_since > longint'(watchdog_limit)) begin
        status("watchdog");
        sb.fail($sformatf(
                "DBG_STATUS not done for set %0d way %0d after %0d cycles", set, way, cycle - start
                ));
        summary();
        $fatal(1, "%s: tag dump stopped by the watchdog", test_name);
      end
    end while (!value[0]);
  endtask

  // Tag dump of one set through the debug registers
  task dump_set(int set, output tb_dump_entry entries[$]);
    bit [31:0] words[8];
    tb_dump_entry entry;
    entries.delete();
    for (int way = 0; way < TAGS; way++) begin
      reg_write(12'h060, (32'(way) << 12) | 32'(set));
      wait_debug_done(set, way);
      reg_read(12'h068, words[0]);
      if (!words[0][0]) continue;
      for (int i = 1; i < 8; i++) reg_read(12'(12'h068 + 4 * i), words[i]);
      entry = new();
      entry.data0 = int'(words[0]);
      entry.tag = int'(words[1]);
      entry.start = int'(words[2]);
      entry.key = int'(words[3]);
      entry.state = {words[7], words[6], words[5], words[4]};
      entries.push_back(entry);
    end
    entries.sort with (item.start);
  endtask

  function string dump_text(tb_dump_entry entry);
    return $sformatf(
        "data0 %h tag %h start %0d key %h state %h",
        entry.data0,
        entry.tag,
        entry.start,
        entry.key,
        entry.state
    );
  endfunction

  task check_set(int set);
    tb_dump_entry slice_entries[$];
    tb_dump_entry model_entries[$];
    tb_dump_entry entry;
    bit [255:0] occupied;
    bit [15:0] ranks;
    int slot;
    int data0;
    int tag;
    int start;
    int key;
    bit [127:0] state;

    dump_set(set, slice_entries);
    for (int i = 0; plc_ref_dump(set, i, data0, tag, start, key, state) != 0; i++) begin
      entry = new();
      entry.data0 = data0;
      entry.tag = tag;
      entry.start = start;
      entry.key = key;
      entry.state = state;
      model_entries.push_back(entry);
    end
    model_entries.sort with (item.start);

    // Compare resident by resident
    sb.check(
        slice_entries.size() == model_entries.size(), $sformatf(
        "set %0d holds %0d residents, model %0d", set, slice_entries.size(), model_entries.size()));
    for (int i = 0; i < slice_entries.size() && i < model_entries.size(); i++) begin
      sb.check(
          slice_entries[i].data0 == model_entries[i].data0 &&
                   slice_entries[i].tag == model_entries[i].tag &&
                   slice_entries[i].start == model_entries[i].start &&
                   slice_entries[i].key == model_entries[i].key &&
                   slice_entries[i].state == model_entries[i].state,
          $sformatf(
          "set %0d resident %0d\n    slice %s\n    model %s",
          set,
          i,
          dump_text(
              slice_entries[i]
          ),
          dump_text(
              model_entries[i]
          )
          ));
    end

    // No two residents on one slot, ranks unique
    occupied = '0;
    ranks = '0;
    foreach (slice_entries[i]) begin
      for (int k = 0; k < slice_entries[i].size(); k++) begin
        slot = (slice_entries[i].start + k) % ROW_SLOTS;
        sb.check(!occupied[slot], $sformatf("set %0d slot %0d held by two residents", set, slot));
        occupied[slot] = 1'b1;
      end
      sb.check(
          !ranks[slice_entries[i].data0[7:4]] && int'(slice_entries[i].data0[7:4]) < slice_entries.size(),
          $sformatf("set %0d rank %0d repeated or out of range", set, slice_entries[i].data0[7:4]));
      ranks[slice_entries[i].data0[7:4]] = 1'b1;
    end
  endtask

  task dump_check();
    int sets[$];
    int step;
    int chosen;
    if (SETS <= 64 || dump_limit == 0) begin
      for (int s = 0; s < SETS; s++) sets.push_back(s);
    end else begin
      foreach (sb.touched_sets[s]) sets.push_back(s);
    end
    if (dump_limit > 0 && sets.size() > dump_limit) begin
      int picked[$];
      step = (sets.size() + dump_limit - 1) / dump_limit;
      for (int i = 0; i < sets.size(); i += step) picked.push_back(sets[i]);
      sets = picked;
    end
    $display("[%0d] tag dump of %0d sets", cycle, sets.size());
    chosen = 0;
    foreach (sets[i]) begin
      check_set(sets[i]);
      chosen++;
      if (chosen % 32 == 0) $display("[%0d] dumped %0d of %0d sets", cycle, chosen, sets.size());
    end
  endtask

  // Counters against the model after drain
  task counter_check();
    bit [31:0] value;
    int expected;
    string names[int] = '{
        'h100: "HITS",
        'h104: "SB_MISSES",
        'h108: "BM_GROW",
        'h10C: "BM_RELOCATE",
        'h110: "BM_EVICT",
        'h114: "PRED_HITS",
        'h118: "PRED_MISSES",
        'h11C: "LINES_FETCHED",
        'h120: "LINES_USED",
        'h124: "LINES_UNUSED",
        'h128: "WRITEBACKS",
        'h12C: "FAR_FORWARDS",
        'h130: "RAW_WAITS",
        'h134: "ERR_NEAR_RD",
        'h138: "ERR_NEAR_WR",
        'h13C: "ERR_FAR_RD",
        'h140: "ERR_FAR_WR",
        'h144: "HOLE_SLOTS"
    };
    foreach (names[offset]) begin
      reg_read(12'(offset), value);
      $display("[%0d] counter %-13s %0d", cycle, names[offset], value);

      // Forwards and read-after-write waits depend on timing, so they are only shown
      if (offset == 'h12C || offset == 'h130) continue;
      expected = offset >= 'h134 && offset <= 'h140 ? 0 : plc_ref_counter(offset);
      if (counter_adjust.exists(offset)) expected += counter_adjust[offset];
      sb.check(int'(value) == expected, $sformatf(
               "counter %s reads %0d, expected %0d", names[offset], value, expected));
    end
  endtask

  // Error capture and interrupt status must stay clear when no error was injected
  task error_status_check();
    bit [31:0] value;
    int injected;
    injected = 0;
    for (int offset = 'h134; offset <= 'h140; offset += 4)
      if (counter_adjust.exists(offset)) injected += counter_adjust[offset];
    if (injected != 0) return;
    reg_read(12'h044, value);
    sb.check(value[1] == 1'b0, $sformatf(
             "IRQ_STATUS.error set with no error injected (0x%08x)", value));
    reg_read(12'h050, value);
    sb.check(value[0] == 1'b0, $sformatf("ERR_INFO valid with no error injected (0x%08x)", value));
  endtask

  // Drain, compare everything and end the run
  task finish();
    $display("[%0d] draining", cycle);
    drain();
    $display("[%0d] final comparison of traces and write-backs", cycle);
    sb.final_checks();
    if (compare_dump) dump_check();
    counter_check();
    error_status_check();
    status("end");
    if (sb.failed != 0) $display("TEST %s FAILED (seed %0d)", test_name, seed);
    else $display("TEST %s PASSED (seed %0d)", test_name, seed);
    summary();
    if (sb.failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

endclass
