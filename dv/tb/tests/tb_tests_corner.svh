// Miss engine corner cases

// Scoreboard that counts decision records by kind
class tb_kind_scoreboard extends tb_error_scoreboard;

  int kinds[8];

  function new(virtual tb_axi_if up, virtual tb_apb_if apb, virtual tb_slice_if slice,
               tb_mem_model near_mem, tb_mem_model far_mem);
    super.new(up, apb, slice, near_mem, far_mem);
  endfunction

  virtual function void reset();
    super.reset();
    foreach (kinds[i]) kinds[i] = 0;
  endfunction

  virtual function void on_trace(bit [TRACE_W-1:0] bits);
    trace_t t;
    t = trace_t'(bits);
    kinds[int'(t.kind)]++;
    super.on_trace(bits);
  endfunction

endclass

// Helpers shared by the corner tests
class tb_corner_test extends tb_test;

  tb_kind_scoreboard ksb;

  function new(string name, tb_env env);
    super.new(name, env);
    ksb = new(env.up_vif, env.apb_vif, env.slice_vif, env.near_mem, env.far_mem);
    env.sb = ksb;
  endfunction

  function longint line_addr(int tag, int set, int line);
    return longint'(env.addr_of(tag, set, line)) >> 6;
  endfunction

  // Issue a write with given data and wait until it is accepted
  task write_data(int tag, int set, int line, int id, bit [511:0] data, bit [63:0] strb);
    int count;
    count = env.sb.entries.size();
    void'(env.write(env.addr_of(tag, set, line), id, env.fresh_hint(), data, strb));
    env.wait_accepted(count + 1);
  endtask

  // Issue a read with a given hint and wait until it is accepted
  task read_hint(int tag, int set, int line, int id, bit [15:0] hint);
    int count;
    count = env.sb.entries.size();
    void'(env.read(env.addr_of(tag, set, line), id, hint));
    env.wait_accepted(count + 1);
  endtask

  // A write-back of the line decided so far whose far B has not come back
  function bit writeback_open(longint line);
    env.sb.feed_all();
    foreach (env.sb.writebacks[i])
    if (env.sb.writebacks[i].line_addr == line &&
        (env.sb.writebacks[i].write == null || !env.sb.writebacks[i].write.completed))
      return 1'b1;
    return 1'b0;
  endfunction

  // A far write of the line that the model expected and the far memory acknowledged
  function bit writeback_done(longint line);
    env.sb.feed_all();
    foreach (env.sb.writebacks[i])
    if (env.sb.writebacks[i].line_addr == line && env.sb.writebacks[i].write != null &&
        env.sb.writebacks[i].write.completed)
      return 1'b1;
    return 1'b0;
  endfunction

  // Slot of a resident line in the model's layout
  function int model_slot(int tag, int set, int line);
    int data0;
    int model_tag;
    int start;
    int key;
    int slot;
    bit [127:0] state;
    env.sb.feed_all();
    for (int i = 0; plc_ref_dump(set, i, data0, model_tag, start, key, state) != 0; i++) begin
      if (model_tag != tag || state[2*line+:2] == 2'd0) continue;
      slot = start;
      for (int j = 0; j < line; j++) if (state[2*j+:2] != 2'd0) slot++;
      return slot % int'(ROW_SLOTS);
    end
    return -1;
  endfunction

  function int model_start(int tag, int set);
    int data0;
    int model_tag;
    int start;
    int key;
    bit [127:0] state;
    env.sb.feed_all();
    for (int i = 0; plc_ref_dump(set, i, data0, model_tag, start, key, state) != 0; i++)
    if (model_tag == tag) return start;
    return -1;
  endfunction

  // Tag dump of one set against the model on a drained slice
  task check_layout(int set);
    env.drain();
    env.sb.feed_all();
    env.check_set(set);
  endtask

endclass

class tb_wrap_evict_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A resident placed over the row end, grown across slot 0, then evicted dirty
  task body();
    int set;
    int start;
    int low;
    int high;
    int written[6] = '{0, 31, 32, 40, 46, 63};
    if (!needs_default_lines()) return;
    for (int k = 0; k < 2; k++) begin
      set = 40 + k;

      // Placeholder P at slot 0, three full rows and D behind it, then P dropped
      phase($sformatf("row with a 48-slot gap over slot 255 in set %0d", set));
      env.set_default_fp(lines(0, 15));
      send_read(201, set, 0, 1);
      env.set_default_fp(all_lines());
      for (int t = 202; t < 205; t++) send_read(t, set, 0, 1);
      env.set_default_fp(lines(0, 15));
      send_read(205, set, 0, 1);
      env.drain();
      env.set_maint_range(env.base_of(201, set), env.base_of(201, set));
      env.reg_write(12'h030, 32'h2);
      env.wait_maint_done(SETS * 20 + 20000);

      // W of 47 lines from slot 224, with requests on both sides of the row end held on its fill
      phase("W wraps the row end, with requests on both sides held on the fill");
      env.set_default_fp(lines(0, 46));
      send_read(206, set, 3, 2);
      send_write(206, set, 31, 3, '1);
      send_write(206, set, 32, 4, rng.strobes());
      send_read(206, set, 31, 5);
      send_read(206, set, 32, 6);
      send_write(206, set, 0, 7, rng.strobes());
      send_write(206, set, 46, 8, '1);
      send_read(206, set, 46, 9);
      send_read(206, set, 30, 10);
      start = model_start(206, set);
      low   = model_slot(206, set, 31);
      high  = model_slot(206, set, 32);
      check(start == 224 && low == 255 && high == 0, $sformatf(
            "W placed at slot %0d with lines 31 and 32 at %0d and %0d", start, low, high));

      // Grow W across the row end into slot 15, which shifts no line
      phase("block miss grows W into slot 15");
      send_write(206, set, 63, 11, k == 0 ? '1 : rng.strobes());
      send_read(206, set, 63, 12);
      send_write(206, set, 40, 13, '1);
      check_layout(set);
      check(model_slot(206, set, 63) == 15, $sformatf(
            "line 63 of W at slot %0d", model_slot(206, set, 63)));

      // Touch every other resident, so W is the least recent, then evict it
      phase("evict W with dirty lines on both sides");
      for (int t = 202; t < 206; t++) send_read(t, set, 1, 14);
      env.set_default_fp(lines(0, 15));
      send_read(207, set, 0, 15);
      send_read(206, set, 31, 16);
      send_read(206, set, 32, 17);
      send_read(206, set, 63, 18);
      check_layout(set);
      foreach (written[i])
      check(writeback_done(line_addr(206, set, written[i])), $sformatf(
            "line %0d of W not written back to far memory", written[i]));
    end
  endtask

endclass

class tb_reloc_inflight_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // N is relocated while near reads and writes of its lines are outstanding
  task body();
    int set;
    int near_reads;
    int old_start;
    int new_start;
    if (!needs_default_lines()) return;
    for (int k = 0; k < 4; k++) begin
      set = 50 + k;
      env.near_mem.read_latency = 40;
      env.near_mem.write_latency = 40;

      // S at slot 0 and N right behind it, with X after N in odd rounds
      phase($sformatf("S, dirty N and %0d more residents in set %0d", k % 2, set));
      env.set_default_fp(lines(0, 15));
      send_read(221, set, 0, 1);
      send_read(222, set, 0, 1);
      if (k % 2 == 1) send_read(223, set, 0, 1);
      for (int l = 2; l < 14; l += 3) send_write(222, set, l, 2, l % 2 == 0 ? '1 : rng.strobes());
      env.drain();
      old_start = model_start(222, set);

      // Hits on N held in the near memory when the block miss of S is decided
      phase("reads and writes of N in flight, then the block miss on S");
      env.near_mem.read_latency  = 300;
      env.near_mem.write_latency = k < 2 ? 300 : 40;
      for (int l = 0; l < 16; l++) send_read(222, set, l, 3 + l % 4);
      send_write(222, set, 5, 7, '1);
      send_write(222, set, 8, 8, rng.strobes());
      near_reads = env.near_mem.reads.size();
      send_read(221, set, 30, 9);
      check(near_reads >= 8, $sformatf("%0d near reads outstanding at the block miss", near_reads));

      // Requests decided after the relocation
      for (int l = 0; l < 16; l += 2) send_read(222, set, l, 10 + l % 3);
      send_write(222, set, 2, 13, rng.strobes());
      send_write(222, set, 11, 14, '1);
      send_read(222, set, 2, 15);
      send_read(222, set, 11, 15);
      env.near_mem.read_latency  = 40;
      env.near_mem.write_latency = 40;
      check_layout(set);
      new_start = model_start(222, set);
      check(new_start != old_start, $sformatf("N not relocated, still at slot %0d", new_start));
      $display("[%0d] N moved from slot %0d to %0d", env.cycle, old_start, new_start);
    end
  endtask

endclass

class tb_wbb_read_test extends tb_corner_test;

  bit expect_forward;

  function new(string name, tb_env env);
    super.new(name, env);
    expect_forward = name == "forward_wbb";
  endfunction

  // Dirty lines are evicted and read again while their write-backs wait for a slow far B
  task body();
    int set;
    int open;
    int order;
    bit [31:0] forwards;
    bit [511:0] data;
    if (!needs_default_lines()) return;
    open = 0;
    env.far_mem.write_latency = 1500;
    for (int k = 0; k < 4; k++) begin
      set = 60 + k;
      phase($sformatf("Y dirty then evicted by a full set %0d", set));
      env.set_default_fp(lines(0, 15));
      data = rng.line();
      write_data(231, set, 5, 1, data, '1);
      send_write(231, set, 9, 1, rng.strobes());
      for (int t = 232; t < 231 + TAGS; t++) send_read(t, set, 0, 2);
      send_read(231 + TAGS, set, 0, 3);

      // Read the evicted lines again while their far B is held
      phase("read the lines of Y back");
      order = env.sb.entries.size();
      send_read(231, set, 5, 4);
      if (writeback_open(line_addr(231, set, 5))) open++;
      send_read(231, set, 9, 5);
      send_write(231, set, 9, 6, rng.strobes());
      send_read(231, set, 9, 7);
      env.wait_idle();
      check(env.sb.entries[order].expected_data == data, "model does not return the written data");
      $display("[%0d] read of line 5 answered after %0d cycles", env.cycle, latency(order));
    end
    check(open == 4, $sformatf("%0d of 4 reads met their write-back before its far B", open));
    env.drain();
    env.reg_read(12'h12C, forwards);
    $display("[%0d] FAR_FORWARDS %0d", env.cycle, forwards);
    if (expect_forward) check(forwards > 0, "no far read served from the write-back buffer");
  endtask

endclass

class tb_pending_merge_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A partial write, a read and a full write attached to one pending line in that order
  task body();
    int set;
    int line;
    int order;
    longint beats;
    bit [511:0] partial;
    bit [511:0] full;
    bit [63:0] strb;
    bit [511:0] fill;
    bit [511:0] expected;
    if (!needs_default_lines()) return;
    env.far_mem.read_latency = 400;
    for (int k = 0; k < 4; k++) begin
      set  = 70 + k;
      line = k == 0 ? 0 : 3 + 4 * k;
      phase($sformatf("PW, R, FW, R on pending line %0d in set %0d", line, set));
      env.set_default_fp(lines(0, 15));
      beats = env.far_mem.r_count;
      send_read(241, set, 0, 1);
      partial = rng.line();
      full = rng.line();
      strb = k % 2 == 0 ? 64'h0F0F_F0F0_00FF_FF00 : rng.strobes();
      write_data(241, set, line, 2, partial, strb);
      order = env.sb.entries.size();
      send_read(241, set, line, 3);
      write_data(241, set, line, 4, full, '1);
      send_read(241, set, line, 5);
      check(env.far_mem.r_count == beats, "fill data arrived before the requests were decided");
      env.wait_idle();

      // Expected values worked out here, apart from the model
      plc_ref_far_pattern(line_addr(241, set, line), fill);
      expected = fill;
      for (int b = 0; b < 64; b++) if (strb[b]) expected[8*b+:8] = partial[8*b+:8];
      check(env.sb.entries[order].expected_data == expected,
            "model read after the partial write is not the fill merged with it");
      check(env.sb.entries[order+2].expected_data == full,
            "model read after the full write is not its data");
    end
  endtask

endclass

class tb_r1_held_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A fill holds line 8, a chained block miss shifts it, and reads and a full write wait on each
  task body();
    int set;
    longint beats;
    int slot_before;
    if (!needs_default_lines()) return;
    env.far_mem.read_latency = 400;
    for (int k = 0; k < 4; k++) begin
      set = 80 + k;
      phase($sformatf("fill of lines 0 to 3 and 8 in set %0d", set));
      env.set_default_fp(64'h10F);
      beats = env.far_mem.r_count;
      send_read(251, set, 0, 1);
      slot_before = model_slot(251, set, 8);

      // Held on the fill
      send_read(251, set, 8, 2);
      send_write(251, set, 8, 3, '1);
      send_read(251, set, 8, 4);

      // Block miss on line 5 shifts line 8 up one slot, and more requests wait on it
      send_read(251, set, 5, 5);
      send_read(251, set, 8, 6);
      send_write(251, set, 8, 7, '1);
      send_read(251, set, 8, 8);
      send_write(251, set, 8, 9, rng.strobes());
      send_read(251, set, 8, 10);
      check(env.far_mem.r_count == beats, "fill data arrived before the block miss was decided");
      check(model_slot(251, set, 8) == slot_before + 1, $sformatf(
            "line 8 moved from slot %0d to %0d", slot_before, model_slot(251, set, 8)));
      check_layout(set);
    end
  endtask

endclass

class tb_s6_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
    env.compare_dump = 1'b0;
  endfunction

  // A full write to a pending line whose far read then fails replaces the failed data
  task body();
    int set;
    int tag;
    int order;
    int reads[$];
    longint beats;
    bit [511:0] full;
    bit [511:0] partial;
    bit [63:0] strb;
    bit [511:0] expected;
    bit [511:0] other;
    if (!needs_default_lines()) return;
    env.far_mem.read_latency = 400;
    for (int k = 0; k < 3; k++) begin
      set = 90 + k;
      tag = 261;
      phase($sformatf("failing line 6 rewritten by a full write in set %0d", set));
      env.set_default_fp(lines(0, 15));
      ksb.fail_far_read(env.addr_of(tag, set, 6));
      beats = env.far_mem.r_count;
      send_read(tag, set, 0, 1);
      full = rng.line();
      partial = rng.line();
      strb = 64'h00FF_0000_FFFF_00F0;
      other = rng.line();
      reads.delete();

      // Requests before the full write fail, except in the last round which has none
      if (k < 2) begin
        reads.push_back(env.sb.entries.size());
        send_read(tag, set, 6, 2);
        send_write(tag, set, 6, 3, 64'hFFFF_0000_0000_FFFF);
      end
      write_data(tag, set, 6, 4, full, '1);
      write_data(tag, set, 9, 5, other, '1);
      order = env.sb.entries.size();
      send_read(tag, set, 6, 6);
      if (k == 1) write_data(tag, set, 6, 7, partial, strb);
      send_read(tag, set, 6, 8);
      check(env.far_mem.r_count == beats, "fill data arrived before the full write was decided");
      env.drain();

      // Far memory holds the written data of line 6 after the repair
      expected = full;
      if (k == 1) for (int b = 0; b < 64; b++) if (strb[b]) expected[8*b+:8] = partial[8*b+:8];
      check(env.far_mem.read_errors == longint'(k) + 1, "far read error not given");
      check(ksb.repairs == k + 1, $sformatf(
            "%0d repair steps traced, expected %0d", ksb.repairs, k + 1));
      check(env.far_mem.mem.exists(line_addr(tag, set, 6)) && env.far_mem.mem[line_addr(tag, set, 6
            )] == expected,
            "far memory does not hold the full write of the failed line after the repair");
      check(env.far_mem.mem.exists(line_addr(tag, set, 9)) && env.far_mem.mem[line_addr(tag, set, 9
            )] == other, "far memory does not hold line 9 after the repair");
      check(
          env.sb.entries[order].expected_resp == int'(RESP_OKAY) &&
                env.sb.entries[order].expected_data == full,
          "model read after the full write is not its data");
      foreach (reads[i])
      check(env.sb.entries[reads[i]].expected_resp == int'(RESP_SLVERR),
            "model answers a read before the full write OKAY");

      // Read back from far memory
      send_read(tag, set, 6, 9);
      send_read(tag, set, 9, 9);
      env.wait_idle();
    end
    env.far_mem.read_latency = 150;
    close_errors();
  endtask

  // Same closing checks as the error tests
  task close_errors();
    env.drain();
    check(env.far_mem.armed_faults() == 0, "armed far read error never given");
    check(plc_ref_armed_far_reads() == 0 && plc_ref_repairs_pending() == 0, $sformatf(
          "model has %0d armed far reads and %0d repairs outstanding",
          plc_ref_armed_far_reads(),
          plc_ref_repairs_pending()
          ));
    env.counter_adjust['h13C] = int'(env.far_mem.read_errors);
  endtask

endclass

class tb_s5_test extends tb_s6_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Every MSHR holds a failing read, and a 17th miss waits for one
  task body();
    int first;
    int set;
    int failed_reads[$];
    phase("16 read misses with failing far reads and a 17th miss");
    env.set_default_fp(64'h0);
    env.far_mem.read_latency = 300;
    first = 16;
    for (int i = 0; i < 16; i++) ksb.fail_far_read(env.addr_of(271, first + i, 1));
    for (int i = 0; i < 16; i++) begin
      failed_reads.push_back(env.sb.entries.size());
      send_read(271, first + i, 1, i);
    end
    void'(env.read(env.addr_of(272, first + 16, 0), 16, env.fresh_hint()));
    for (int i = 0; i < 16; i++) begin
      void'(env.read(env.addr_of(271, first + i, 1), 17 + i, env.fresh_hint()));
      void'(env.write(
          env.addr_of(
              271, first + i, 1
          ),
          17 + i,
          env.fresh_hint(),
          rng.line(),
          i % 2 == 0 ? '1 : rng.strobes()
      ));
    end
    env.wait_idle();
    env.far_mem.read_latency = 150;
    check(env.far_mem.read_errors == 16, $sformatf(
          "%0d far read errors given, expected 16", env.far_mem.read_errors));
    check(ksb.repairs == 16, $sformatf("%0d repair steps traced, expected 16", ksb.repairs));
    foreach (failed_reads[i])
      check(env.sb.entries[failed_reads[i]].expected_resp == int'(RESP_SLVERR),
            "model answers a failed miss OKAY");

    // The failed lines read from far memory after the repairs
    phase("read the failed lines again");
    for (int i = 0; i < 16; i++) begin
      set = first + i;
      void'(env.read(env.addr_of(271, set, 1), i, env.fresh_hint()));
      void'(env.read(env.addr_of(272, first + 16, 0), i, env.fresh_hint()));
    end
    env.wait_idle();
    close_errors();
  endtask

endclass

class tb_bm_policies_test extends tb_corner_test;

  int ops = 2500;
  int minimum = 10;
  tb_traffic traffic;
  tb_marker_stream markers;

  function new(string name, tb_env env);
    int value;
    tb_rng marker_rng;
    super.new(name, env);
    if ($value$plusargs("ops=%d", value)) ops = value;
    traffic = new(env, rng);
    marker_rng = new(longint'(env.seed) * 4 + 79);
    markers = new(env, marker_rng);
  endfunction

  // Footprints of 16 lines and up, so rows fill and every block-miss case is reached
  function bit [63:0] footprint();
    int lo;
    int hi;
    lo = int'(rng.range(0, 8));
    hi = int'(rng.range(lo + 16, SB_LINES - 1));
    return rng.chance(20) ? (rng.next64() | rng.next64()) & all_lines() : lines(lo, hi);
  endfunction

  // Block misses of every case under each placement policy
  task body();
    int kinds_before[8];
    int model_before[3];
    int counts[3];
    int model_counts[3];
    string names[3] = '{"grow", "relocate", "evict"};
    string policies[3] = '{"LRU_EXPAND", "MAX_AVG", "MAX_MIN"};
    int base;

    base = int'(rng.range(0, SETS - 4));
    for (int i = 0; i < 4; i++) traffic.sets.push_back(base + i);
    for (int t = 0; t < TAGS + 1; t++) traffic.tags.push_back(t * 5 + 2);
    for (int h = 0; h < 16; h++) traffic.hints.push_back(16'(rng.next32()));
    traffic.write_percent = 30;
    traffic.slice_noise_percent = 0;
    env.near_mem.read_jitter = 10;
    env.far_mem.read_jitter = 40;
    env.far_mem.write_jitter = 60;

    for (int policy = 0; policy < 3; policy++) begin
      phase($sformatf("%0d requests under %s", ops, policies[policy]));
      env.set_policy(policy);
      foreach (kinds_before[i]) kinds_before[i] = ksb.kinds[i];
      env.sb.feed_all();
      for (int c = 0; c < 3; c++) model_before[c] = plc_ref_counter('h108 + 4 * c);
      for (int chunk = 0; chunk < 10; chunk++) begin
        env.set_default_fp(footprint());
        if (chunk % 3 == 0)
          env.set_thresh(int'(rng.range(0, SB_LINES)), int'(rng.range(0, SB_LINES)), 0);
        traffic.run(ops / 10);
      end
      env.drain();
      env.sb.feed_all();
      for (int c = 0; c < 3; c++) begin
        counts[c] = ksb.kinds[int'(TRACE_BM_GROW)+c] - kinds_before[int'(TRACE_BM_GROW)+c];
        model_counts[c] = plc_ref_counter('h108 + 4 * c) - model_before[c];
      end
      $display("[%0d] %s: grow %0d, relocate %0d, evict %0d, super-block misses %0d", env.cycle,
               policies[policy], counts[0], counts[1], counts[2],
               ksb.kinds[TRACE_SB_MISS] - kinds_before[TRACE_SB_MISS]);
      for (int c = 0; c < 3; c++) begin
        check(counts[c] == model_counts[c], $sformatf(
              "%s: %0d %s records traced, model decided %0d",
              policies[policy],
              counts[c],
              names[c],
              model_counts[c]
              ));
        check(counts[c] >= minimum, $sformatf(
              "%s: %0d block misses of case %s, expected at least %0d",
              policies[policy],
              counts[c],
              names[c],
              minimum
              ));
      end
    end
  endtask

endclass

class tb_m1_far_order_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Two dirty residencies of one line allocated by full writes without any far read
  task body();
    int set;
    int open;
    bit [511:0] second;
    if (!needs_default_lines()) return;
    open = 0;
    env.far_mem.write_latency = 300;
    env.far_mem.write_jitter = 600;
    env.set_default_fp(64'h0);
    for (int k = 0; k < 4; k++) begin
      set = 100 + k;
      phase($sformatf("Y.3 written, evicted, written again and flushed in set %0d", set));
      send_write(281, set, 3, 1, '1);
      for (int t = 282; t < 281 + TAGS; t++) send_read(t, set, 0, 2);
      send_read(281 + TAGS, set, 0, 3);
      second = rng.line();
      write_data(281, set, 3, 4, second, '1);
      if (writeback_open(line_addr(281, set, 3))) open++;
      env.set_maint_range(env.base_of(281, set), env.base_of(281, set));
      env.reg_write(12'h030, 32'h1);
      env.wait_maint_done(SETS * 20 + 20000);
      send_read(281, set, 3, 5);
      env.wait_idle();
      check(env.far_mem.mem.exists(line_addr(281, set, 3)) && env.far_mem.mem[line_addr(281, set, 3
            )] == second, "far memory does not hold the second write");
    end
    $display("[%0d] %0d of 4 second allocations decided with the first write-back open", env.cycle,
             open);
    check(open >= 2, $sformatf(
          "only %0d of 4 second allocations decided while the first write-back was open", open));
  endtask

endclass

class tb_pipe_same_cycle_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A request right behind a miss to its line, accepted one cycle later
  task body();
    int set;
    int first;
    int adjacent;
    bit [63:0] strb;
    adjacent = 0;
    env.set_default_fp(64'h0);
    for (int k = 0; k < 12; k++) begin
      set   = 110 + k;
      first = env.sb.entries.size();
      strb  = k % 4 == 3 ? rng.strobes() : '1;
      case (k % 3)
        0: begin
          phase($sformatf("read miss and a write of its line in set %0d", set));
          void'(env.read(env.addr_of(291, set, 1), 1, env.fresh_hint()));
          void'(env.write(env.addr_of(291, set, 1), 2, env.fresh_hint(), rng.line(), strb));
        end
        1: begin
          phase($sformatf("write miss and a read of its line in set %0d", set));
          void'(env.write(env.addr_of(291, set, 1), 2, env.fresh_hint(), rng.line(), strb));
          void'(env.read(env.addr_of(291, set, 1), 1, env.fresh_hint()));
        end
        default: begin
          phase($sformatf("block miss and a write of its line in set %0d", set));
          send_read(291, set, 0, 3);
          env.wait_idle();
          first = env.sb.entries.size();
          void'(env.read(env.addr_of(291, set, 5), 1, env.fresh_hint()));
          void'(env.write(env.addr_of(291, set, 5), 2, env.fresh_hint(), rng.line(), strb));
        end
      endcase
      env.wait_accepted(first + 2);
      if (env.sb.entries[first+1].accept_cycle - env.sb.entries[first].accept_cycle == 1)
        adjacent++;
      env.wait_idle();
      send_read(291, set, k % 3 == 2 ? 5 : 1, 4);
      env.wait_idle();
    end
    $display("[%0d] %0d of 12 pairs accepted in consecutive cycles", env.cycle, adjacent);
    check(adjacent >= 8, $sformatf("%0d of 12 pairs accepted in consecutive cycles", adjacent));
  endtask

endclass

class tb_pipe_retire_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A read of a pending line arrives around the cycle its MSHR retires
  task body();
    int set;
    int order;
    int fill_latency;
    int delay;
    int held;
    int quick;
    longint issued;
    env.set_default_fp(64'h0);

    // Measure the miss latency on an idle slice
    phase("miss latency on an idle slice");
    order = env.sb.entries.size();
    send_read(301, 120, 1, 1);
    env.wait_idle();
    fill_latency = int'(latency(order));
    $display("[%0d] miss latency %0d cycles", env.cycle, fill_latency);

    // Sweep the second read of S over the end of the fill
    phase("second read swept over the release of the first");
    held  = 0;
    quick = 0;
    for (int k = 0; k < 96; k++) begin
      set   = 121 + k;
      delay = fill_latency - 100 + k;
      order = env.sb.entries.size();
      void'(env.read(env.addr_of(301, set, 1), 1, env.fresh_hint()));
      env.wait_accepted(order + 1);
      issued = env.cycle;
      send_read(302, set, 0, 2);
      while (env.cycle - issued < longint'(delay)) @(posedge env.slice_vif.clk);
      order = env.sb.entries.size();
      send_read(301, set, 1, 3);
      env.wait_idle();
      if (latency(order) > longint'(env.near_mem.read_latency) + 30) held++;
      else quick++;
    end

    // The sweep must reach both sides of the retirement
    $display("[%0d] second reads answered after the fill %0d, as hits %0d", env.cycle, held, quick);
    check(held != 0 && quick != 0, "sweep did not cross the end of the fill");
  endtask

endclass

class tb_pipe_bypass_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Two reads of one absent super-block a few cycles apart
  task body();
    int set;
    int order;
    int gaps[5];
    longint gap;
    env.set_default_fp(lines(0, 3));
    foreach (gaps[i]) gaps[i] = 0;
    for (int k = 0; k < 20; k++) begin
      set   = 130 + k;
      order = env.sb.entries.size();
      void'(env.read(env.addr_of(311, set, 0), 1, env.fresh_hint()));
      env.wait_accepted(order + 1);
      env.wait_cycles(k % 5);
      void'(env.read(env.addr_of(311, set, k % 2), 2, env.fresh_hint()));
      env.wait_accepted(order + 2);
      gap = env.sb.entries[order+1].accept_cycle - env.sb.entries[order].accept_cycle;
      if (gap >= 1 && gap <= 5) gaps[int'(gap)-1]++;
      env.wait_idle();
    end
    $display("[%0d] acceptance gaps 1 to 5: %0d %0d %0d %0d %0d", env.cycle, gaps[0], gaps[1],
             gaps[2], gaps[3], gaps[4]);
    check(gaps[1] != 0, "no pair of reads accepted two cycles apart");
  endtask

endclass
