// Super-block miss decision tests

class tb_decide_test extends tb_periph_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Present lines of a tag in the model's layout
  function bit [63:0] model_lines(int set, int tag, output bit found);
    int data0;
    int model_tag;
    int start;
    int key;
    bit [127:0] state;
    env.sb.feed_all();
    found = 1'b0;
    for (int i = 0; plc_ref_dump(set, i, data0, model_tag, start, key, state) != 0; i++) begin
      if (model_tag != tag) continue;
      found = 1'b1;
      return present_of(state);
    end
    return '0;
  endfunction

  // Present lines of a tag in the slice and in the model, both against an expectation
  task check_lines(string label, int set, int tag, bit [63:0] expected);
    bit [63:0] model;
    bit found;
    check_footprint(label, set, tag, expected);
    model = model_lines(set, tag, found);
    check(found && model == expected, $sformatf(
          "%s: model holds lines %h of tag %0d in set %0d (found %0d), expected %h",
          label,
          model,
          tag,
          set,
          found,
          expected
          ));
  endtask

  // Level of a resident in the slice's tag dump
  task check_level(string label, int set, int tag, int level);
    tb_dump_entry entry;
    slice_entry(set, tag, entry);
    check(entry != null && int'(entry.data0[3:2]) == level, $sformatf(
          "%s: set %0d tag %0d at level %0d, expected %0d",
          label,
          set,
          tag,
          entry == null ? -1 : int'(entry.data0[3:2]),
          level
          ));
  endtask

  // Tag dump of one set against the model on a drained slice
  task compare_set(int set);
    env.drain();
    env.sb.feed_all();
    env.check_set(set);
  endtask

  // Start a marker write once count entries are accepted, and wait for it
  task marker_at(int count, bit [11:0] offset, bit [31:0] value);
    tb_apb_op op;
    env.wait_accepted(count);
    op = new();
    op.write = 1'b1;
    op.addr = offset;
    op.wdata = value;
    env.apb.queue.push_back(op);
    while (!op.done) @(posedge env.slice_vif.clk);
    check(!op.slverr, $sformatf("marker %03h = %h answered PSLVERR", offset, value));
  endtask

  function bit [63:0] random_lines(bit [63:0] footprint, int count, int outside_min);
    bit [63:0] mask;
    int line;
    int outside;
    do begin
      mask = 64'h1;
      outside = 0;
      for (int n = 1; n < count;) begin
        line = int'(rng.range(1, SB_LINES - 1));
        if (mask[line]) continue;
        mask[line] = 1'b1;
        if (!footprint[line]) outside++;
        n++;
      end
    end while (outside < outside_min);
    return mask;
  endfunction

  // Lines of a mask in random order
  function void shuffled(bit [63:0] mask, output int order[$]);
    int line;
    order.delete();
    for (int j = 0; j < SB_LINES; j++) if (mask[j]) order.push_back(j);
    for (int i = order.size() - 1; i > 0; i--) begin
      int k;
      k = int'(rng.range(0, i));
      line = order[i];
      order[i] = order[k];
      order[k] = line;
    end
  endfunction

  function int accept_gap(int first, int second);
    return int'(env.sb.entries[second].accept_cycle - env.sb.entries[first].accept_cycle);
  endfunction

endclass

// Eviction update of V and early update of D under one key, decided close together
class tb_d1_update_slot_test extends tb_decide_test;

  int gaps = 13;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    int instances;
    bit [15:0] hints[$];
    int order_b;
    int order_d;
    int from;
    int placed;
    bit reversed;
    bit [47:0] addr_b;
    bit [47:0] addr_d;
    bit [63:0] expected;
    int filler_set;

    if (SB_LINES < 32 || SETS < 64) begin
      check(1'b0, $sformatf("%s needs 32-line super-blocks and 64 sets", name));
      return;
    end

    // One instance per gap, and a last one with the crossing read ahead of B
    instances  = gaps + 1;
    filler_set = 3 * 16;
    for (int j = 0; j < instances; j++) hints.push_back(reserve_hint());
    placed = (16 * TAGS) % int'(ROW_SLOTS);

    // Lay out V and TAGS - 1 others in set s, D in set t, both under key K
    phase("layouts with T1 = 3 and 16-line footprints");
    env.set_thresh(3, 0, 0);
    env.set_default_fp(lines(0, 15));
    void'(env.read(env.addr_of(330, filler_set, 0), 1, spare_hint()));
    for (int j = 0; j < instances; j++) begin
      void'(env.read(env.addr_of(300, j, 0), 1, hints[j]));
      void'(env.read(env.addr_of(300, j, 1), 2, 16'h0));
      void'(env.read(env.addr_of(310, 16 + j, 0), 1, hints[j]));
      void'(env.read(env.addr_of(310, 16 + j, 2), 2, 16'h0));
      for (int k = 1; k < TAGS; k++) void'(env.read(env.addr_of(320 + k, j, 0), 3, spare_hint()));
    end
    env.drain();
    for (int j = 0; j < instances; j++) begin
      check_lines($sformatf("instance %0d V", j), j, 300, lines(0, 15));
      check_lines($sformatf("instance %0d D", j), 16 + j, 310, lines(0, 15));
      check_level($sformatf("instance %0d D before the crossing", j), 16 + j, 310, 0);
    end

    // B evicts V, and the read of line 5 of D crosses T1 a few requests later
    for (int j = 0; j < instances; j++) begin
      reversed = j == gaps;
      addr_b = env.addr_of(340, j, 0);
      addr_d = env.addr_of(310, 16 + j, 5);
      from = env.sb.entries.size();
      if (reversed) begin
        phase($sformatf("instance %0d: crossing read of D, then B", j));
        void'(env.read(addr_d, 4, 16'h0));
        void'(env.read(addr_b, 5, spare_hint()));
      end else begin
        phase($sformatf("instance %0d: B, %0d other requests, crossing read of D", j, j));
        void'(env.read(addr_b, 5, spare_hint()));
        for (int g = 0; g < j; g++)
        void'(env.read(env.addr_of(330, filler_set, 0), 6 + g % 4, 16'h0));
        void'(env.read(addr_d, 4, 16'h0));
      end
      env.wait_idle();
      order_b = order_of(addr_b, from);
      order_d = order_of(addr_d, from);
      $display("[%0d] B at order %0d, read of D at %0d, %0d cycles apart", env.cycle, order_b,
               order_d, order_b >= 0 && order_d >= 0 ? accept_gap(order_b, order_d) : -1);
      if (reversed)
        check(order_b == order_d + 1, $sformatf(
              "instance %0d: B at %0d is not right behind the read of D at %0d", j, order_b, order_d
              ));
      else
        check(order_d == order_b + 1 + j, $sformatf(
              "instance %0d: read of D at %0d, expected %0d", j, order_d, order_b + 1 + j));
      check_victims($sformatf("instance %0d B", j), order_b, j, placed, '{300}, '{0});
    end

    // A later miss under each key shows which update the table kept
    phase("misses under each key after drain");
    for (int j = 0; j < instances; j++) void'(env.read(env.addr_of(350, 32 + j, 0), 7, hints[j]));
    env.drain();
    for (int j = 0; j < instances; j++) begin
      reversed = j == gaps;
      expected = reversed ? lines(0, 1) : 64'h25;
      check_lines($sformatf(
                  "instance %0d miss under K (%s)", j, pick(reversed, "V's vector", "D's vector")),
                  32 + j, 350, expected);
      check_level($sformatf("instance %0d D after the crossing", j), 16 + j, 310, 1);
      compare_set(j);
    end
  endtask

endclass

// Misses under one hint whose footprint reads cross T1 right before the next lookup
class tb_d4_stale_row_test extends tb_decide_test;

  int chain = 10;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Push a chain of misses in one go. With late set, the crossing read of each miss is
  // accepted right after the next miss instead of right before it.
  task run_chain(string label, bit [15:0] hint, int base, int final_set, bit late);
    bit [63:0] footprint[$];
    bit [63:0] used[$];
    bit [63:0] table_vector;
    bit [63:0] earlier;
    int reads[$][$];
    int order[$];
    int from;
    int crossing;
    int next_miss;
    bit [63:0] present;

    // Work out each footprint from the table at the time of the lookup
    table_vector = env.default_fp | 64'h1;
    earlier = table_vector;
    for (int i = 0; i < chain; i++) begin
      footprint.push_back(late ? earlier : table_vector);
      used.push_back(random_lines(footprint[i], 16, 2));
      shuffled(used[i] & ~64'h1, order);
      reads.push_back(order);
      earlier = table_vector;
      table_vector = used[i];
    end

    phase($sformatf(
          "%s: %0d misses, crossing read %s the next miss",
          label,
          chain,
          pick(
              late, "after", "before"
          )
          ));
    from = env.sb.entries.size();
    for (int i = 0; i < chain; i++) begin
      if (!late || i == 0) void'(env.read(env.addr_of(400, base + i, 0), 1, hint));
      for (int r = 0; r < 14; r++)
      void'(env.read(env.addr_of(400, base + i, reads[i][r]), 2, 16'h0));
      if (late && i + 1 < chain) void'(env.read(env.addr_of(400, base + i + 1, 0), 1, hint));
      void'(env.read(env.addr_of(400, base + i, reads[i][14]), 3, 16'h0));
    end
    env.drain();

    // Orders and spacing of each crossing read and the next lookup
    for (int i = 0; i + 1 < chain; i++) begin
      crossing  = order_of(env.addr_of(400, base + i, reads[i][14]), from);
      next_miss = order_of(env.addr_of(400, base + i + 1, 0), from);
      $display("[%0d] miss %0d: crossing read at order %0d, next miss at %0d, %0d cycles apart",
               env.cycle, i, crossing, next_miss, crossing >= 0 && next_miss >= 0 ? accept_gap(
               crossing, next_miss) : 0);
      check(next_miss == (late ? crossing - 1 : crossing + 1), $sformatf(
            "%s miss %0d: crossing read at %0d, next miss at %0d", label, i, crossing, next_miss));
    end

    // Footprints fetched, plus the lines that block misses added
    phase($sformatf("%s: footprints of %0d misses against the model", label, chain));
    for (int i = 0; i < chain; i++) begin
      present = footprint[i] | used[i];
      check_lines($sformatf("%s miss %0d", label, i), base + i, 400, present);
    end

    // A miss on a drained slice gets the last crossing's vector
    void'(env.read(env.addr_of(401, final_set, 0), 4, hint));
    env.drain();
    check_lines($sformatf("%s miss after drain", label), final_set, 401, used[chain-1]);
  endtask

  task body();
    if (SB_LINES < 32 || SETS < 64) begin
      check(1'b0, $sformatf("%s needs 32-line super-blocks and 64 sets", name));
      return;
    end
    env.set_default_fp(lines(0, 19));
    run_chain("early crossing", reserve_hint(), 1, 30, 1'b0);
    run_chain("late crossing", reserve_hint(), 32, 62, 1'b1);
  endtask

endclass

// Markers accepted right behind super-block misses
class tb_d5_policy_marker_test extends tb_decide_test;

  int gaps = 9;
  int resident_tag[8] = '{101, 102, 103, 104, 105, 106, 107, 108};
  int touch_order[8] = '{3, 0, 1, 6, 5, 7, 4, 2};
  int filler_set = 100;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Eight 16-line residents whose ranks make MAX_MIN and LRU_EXPAND disagree
  task prepare(int sets[$]);
    env.set_default_fp(lines(0, 15));
    foreach (sets[i])
      foreach (resident_tag[k])
        void'(env.read(env.addr_of(resident_tag[k], sets[i], 0), 1, spare_hint()));
    foreach (sets[i])
      foreach (touch_order[k])
        void'(env.read(env.addr_of(resident_tag[touch_order[k]], sets[i], 1), 2, 16'h0));
    void'(env.read(env.addr_of(130, filler_set, 0), 3, spare_hint()));
    env.drain();
  endtask

  // Miss, gap requests and a marker right behind them, then a probe after the marker
  task race(string label, int gap, bit [47:0] miss, bit [47:0] probe, bit [11:0] offset,
            bit [31:0] value, bit tight, output int miss_order, output int probe_order);
    int from;
    int marker;
    from = env.sb.entries.size();
    void'(env.read(miss, 8, spare_hint()));
    for (int g = 0; g < gap; g++)
      void'(env.read(env.addr_of(130, filler_set, 0), 9 + g % 4, 16'h0));

    // A tight race starts the APB write together with the miss
    marker_at(tight ? from : from + 1 + gap, offset, value);
    void'(env.read(probe, 8, spare_hint()));
    env.wait_idle();
    miss_order = order_of(miss, from);
    probe_order = order_of(probe, from);
    marker = marker_order(int'(offset), from);
    $display("[%0d] %s: miss at order %0d, marker at %0d (%0d cycles later), probe at %0d",
             env.cycle, label, miss_order, marker, miss_order >= 0 && marker >= 0 ? accept_gap(
             miss_order, marker) : -1, probe_order);
    check(marker == miss_order + 1 + gap && probe_order > marker, $sformatf(
          "%s: miss at %0d, marker at %0d, probe at %0d, expected the marker at %0d",
          label,
          miss_order,
          marker,
          probe_order,
          miss_order + 1 + gap
          ));
  endtask

  // Miss under a given key, gap requests, marker and a probe under a fresh hint
  task from_hint_race(string label, int gap, bit [15:0] hint, int miss_set, int probe_set,
                      bit [11:0] offset, bit [31:0] value);
    int from;
    int miss_order;
    int marker;
    bit [47:0] miss;
    miss = env.addr_of(140, miss_set, 0);
    from = env.sb.entries.size();
    void'(env.read(miss, 8, hint));
    for (int g = 0; g < gap; g++)
      void'(env.read(env.addr_of(130, filler_set, 0), 9 + g % 4, 16'h0));
    marker_at(from + 1 + gap, offset, value);
    void'(env.read(env.addr_of(140, probe_set, 1), 8, spare_hint()));
    env.wait_idle();
    miss_order = order_of(miss, from);
    marker = marker_order(int'(offset), from);
    $display("[%0d] %s: miss at order %0d, marker at %0d", env.cycle, label, miss_order, marker);
    check(marker == miss_order + 1 + gap, $sformatf(
          "%s: miss at %0d, marker at %0d, expected %0d",
          label,
          miss_order,
          marker,
          miss_order + 1 + gap
          ));
  endtask

  task body();
    int before_sets[$];
    int after_sets[$];
    int miss_order;
    int probe_order;
    bit [15:0] keys[$];
    bit [63:0] small_fp;
    string label;

    if (SB_LINES != 64 || TAGS != 8) begin
      check(1'b0, $sformatf("%s needs TAGS 8 and SB_LINES 64", name));
      return;
    end
    for (int g = 0; g <= gaps; g++) begin
      before_sets.push_back(g);
      after_sets.push_back(16 + g);
    end
    phase("policy sets");
    prepare(before_sets);
    prepare(after_sets);

    // POLICY from MAX_MIN to LRU_EXPAND right behind a 64-line miss
    env.set_default_fp(all_lines());
    for (int g = 0; g <= gaps; g++) begin
      label = g == gaps ? "policy, tight" : $sformatf("policy, gap %0d", g);
      phase(label);
      env.set_policy(2);
      race(label, g == gaps ? 0 : g, env.addr_of(120, before_sets[g], 0), env.addr_of(
           120, after_sets[g], 0), 12'h008, 32'h0, g == gaps, miss_order, probe_order);
      check_victims({label, " miss under MAX_MIN"}, miss_order, before_sets[g], 128, '{101}, '{0});
      check_victims({label, " probe under LRU_EXPAND"}, probe_order, after_sets[g], 48,
                    '{104, 105, 106, 107}, '{48, 64, 80, 96});
    end
    env.drain();
    phase("residents and tag dumps of the policy sets");
    foreach (before_sets[g]) begin
      check_residents($sformatf("gap %0d set before the marker", g), before_sets[g],
                      '{102, 103, 104, 105, 106, 107, 108, 120});
      check_residents($sformatf("gap %0d set after the marker", g), after_sets[g],
                      '{101, 102, 103, 108, 120});
      compare_set(before_sets[g]);
      compare_set(after_sets[g]);
    end

    // THRESH from T1 = 1 to the reset value right behind misses that cross T1 = 1
    small_fp = lines(0, 7);
    env.set_default_fp(small_fp);
    for (int g = 0; g < 4; g++) begin
      label = $sformatf("threshold, gap %0d", g);
      phase(label);
      keys.push_back(reserve_hint());
      env.set_thresh(1, 0, 0);
      from_hint_race(label, g, keys[g], 40 + g, 44 + g, 12'h00C, 32'h0030_2010);
    end
    env.drain();
    for (int g = 0; g < 4; g++) begin
      label = $sformatf("threshold, gap %0d", g);
      check_level({label, " miss"}, 40 + g, 140, 1);
      check_level({label, " probe"}, 44 + g, 140, 0);
      void'(env.read(env.addr_of(141, 48 + g, 0), 4, keys[g]));
    end
    env.drain();
    for (int g = 0; g < 4; g++)
      check_lines($sformatf("threshold, gap %0d later miss under the key", g), 48 + g, 141, 64'h1);

    // DEFAULT_FP_LO right behind misses under empty history
    for (int g = 0; g < 4; g++) begin
      label = $sformatf("default footprint, gap %0d", g);
      phase(label);
      race(label, g, env.addr_of(150, 56 + g, 0), env.addr_of(150, 60 + g, 0), 12'h010,
           32'h00FF_0000, 1'b0, miss_order, probe_order);
      env.default_fp[31:0] = 32'h00FF_0000;
      env.drain();
      check_lines({label, " miss"}, 56 + g, 150, small_fp);
      check_lines({label, " probe"}, 60 + g, 150, 64'h00FF_0001);
      env.set_default_fp(small_fp);
    end
  endtask

endclass

// Full write to a pending line whose far read fails after reads attached before it
class tb_d3_full_write_failed_test extends tb_corner_test;

  function new(string name, tb_env env);
    super.new(name, env);
    env.compare_dump = 1'b0;
  endfunction

  // Check the model's answer to each request around the full write
  function void check_answers(string label, int reads[$], int full_order, int later[$],
                              bit [511:0] full);
    int attached;
    attached = 0;
    foreach (reads[i]) begin
      if (reads[i] > full_order) continue;
      attached++;
      check(env.sb.entries[reads[i]].expected_resp == int'(RESP_SLVERR), $sformatf(
            "%s: read at order %0d before the full write at %0d is answered OKAY",
            label,
            reads[i],
            full_order
            ));
    end
    check(attached != 0, $sformatf("%s: no read attached before the full write", label));
    check(env.sb.entries[full_order].expected_resp == int'(RESP_OKAY), $sformatf(
          "%s: full write at order %0d answered SLVERR", label, full_order));
    foreach (later[i])
    check(
        env.sb.entries[later[i]].expected_resp == int'(RESP_OKAY) &&
                  env.sb.entries[later[i]].expected_data == full,
        $sformatf(
        "%s: read at order %0d after the full write does not return its data", label, later[i]));
  endfunction

  task body();
    int set;
    int tag;
    int line;
    int reads[$];
    int later[$];
    int full_order;
    int order;
    int from;
    longint beats;
    bit [511:0] full;
    bit [511:0] other;
    bit [47:0] addr;
    string label;
    string kind;

    if (!needs_default_lines()) return;
    env.far_mem.read_latency = 400;
    env.set_default_fp(lines(0, 15));
    tag = 271;
    for (int k = 0; k < 4; k++) begin
      set   = 120 + k;
      line  = k == 0 ? 0 : 6;
      addr  = env.addr_of(tag, set, line);
      full  = rng.line();
      other = rng.line();
      reads.delete();
      later.delete();
      // Let the fills of the previous round's read-back finish, so every R beat counted
      // below belongs to this round
      env.drain();
      ksb.fail_far_read(addr);
      beats = env.far_mem.r_count;

      // Reads attach to the pending line one at a time, on their own IDs
      if (k < 3) begin
        if (k == 0) kind = "demanded";
        else kind = "fetched";
        label = $sformatf("round %0d, %s line %0d", k, kind, line);
        phase(label);
        if (k != 0) send_read(tag, set, 0, 1);
        for (int r = 0; r < 3; r++) begin
          reads.push_back(env.sb.entries.size());
          send_read(tag, set, line, 2 + r);
        end
        full_order = env.sb.entries.size();
        write_data(tag, set, line, 6, full, '1);
        if (k == 2) write_data(tag, set, 9, 7, other, '1);
        later.push_back(env.sb.entries.size());
        send_read(tag, set, line, 2);
      end else begin

        // Push the full write while reads stream, so AR and AW alternate around it
        label = $sformatf("round %0d, fetched line %0d, requests pushed together", k, line);
        phase(label);
        send_read(tag, set, 0, 1);
        from = env.sb.entries.size();
        for (int r = 0; r < 3; r++) void'(env.read(addr, 2 + r, env.fresh_hint()));
        env.wait_accepted(from + 2);
        void'(env.write(addr, 6, env.fresh_hint(), full, '1));
        for (int r = 3; r < 5; r++) void'(env.read(addr, 2 + r, env.fresh_hint()));
        env.wait_accepted(from + 6);
        full_order = -1;
        for (int i = from; i < from + 6; i++)
        if (env.sb.entries[i].kind == ENTRY_WRITE) full_order = i;
        else reads.push_back(i);
        foreach (reads[i]) if (reads[i] > full_order) later.push_back(reads[i]);
        $display("[%0d] %s: full write at order %0d among reads %p", env.cycle, label, full_order,
                 reads);
        check(full_order >= 0, $sformatf("%s: full write not accepted", label));
        if (full_order < 0) break;
      end
      check(env.far_mem.r_count == beats, $sformatf(
            "%s: fill data arrived before the full write was decided", label));
      env.drain();

      // The repair writes the full write back, and reads before it were answered SLVERR
      phase($sformatf("%s: answers, repair and far memory", label));
      check_answers(label, reads, full_order, later, full);
      check(env.far_mem.read_errors == longint'(k) + 1, $sformatf(
            "%s: %0d far read errors given, expected %0d", label, env.far_mem.read_errors, k + 1));
      check(ksb.repairs == k + 1, $sformatf(
            "%s: %0d repair steps traced, expected %0d", label, ksb.repairs, k + 1));
      check(env.far_mem.mem.exists(line_addr(tag, set, line)) && env.far_mem.mem[line_addr(
            tag, set, line)] == full, $sformatf(
            "%s: far memory does not hold the full write after the repair", label));
      if (k == 2)
        check(env.far_mem.mem.exists(line_addr(tag, set, 9)) && env.far_mem.mem[line_addr(
              tag, set, 9)] == other, $sformatf(
              "%s: far memory does not hold line 9 after the repair", label));

      // A read after the repair misses and returns the full write's data from far memory
      order = env.sb.entries.size();
      send_read(tag, set, line, 8);
      env.wait_idle();
      check(
          env.sb.entries[order].expected_resp == int'(RESP_OKAY) &&
                env.sb.entries[order].expected_data == full,
          $sformatf("%s: read after the repair does not return the full write", label));
    end
    env.far_mem.read_latency = 150;

    // Close as the error tests do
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

// Stage 3 lookups of other lines and other residents next to a decision
class tb_pipe_neighbor_test extends tb_corner_test;

  bit resident;

  function new(string name, tb_env env);
    super.new(name, env);
    resident = name == "pipe_lookup_resident";
  endfunction

  // Fill a set with TAGS 16-line residents, the first one least recent
  task fill_set(int set);
    for (int t = 0; t < TAGS; t++) send_read(292 + t, set, 0, 3);
    for (int t = 1; t < TAGS; t++) send_read(292 + t, set, 1, 3);
    env.wait_idle();
  endtask

  task body();
    int set;
    int first;
    int adjacent;
    int line;
    int target_tag;
    bit [63:0] strb;
    bit [47:0] younger;

    if (SB_LINES < 32 || TAGS < 8) begin
      check(1'b0, $sformatf("%s needs 32-line super-blocks", name));
      return;
    end
    adjacent = 0;
    env.set_default_fp(lines(0, 15));
    for (int k = 0; k < 12; k++) begin
      set = 130 % SETS + k;
      strb = k % 4 == 3 ? rng.strobes() : '1;
      line = 2 + k % 5;
      target_tag = resident ? 292 : 291;
      if (resident) begin
        send_read(292, set, 0, 3);
        if (k % 3 == 2) fill_set(set);
        env.wait_idle();
      end
      younger = env.addr_of(target_tag, set, line);
      first   = env.sb.entries.size();
      case (k % 3)
        0: begin
          phase($sformatf(
                "read miss and a write of %s in set %0d",
                resident ? "another resident" : "a footprint line",
                set
                ));
          void'(env.read(env.addr_of(291, set, 1), 1, env.fresh_hint()));
          void'(env.write(younger, 2, env.fresh_hint(), rng.line(), strb));
        end
        1: begin
          phase($sformatf(
                "write miss and a read of %s in set %0d",
                resident ? "another resident" : "a footprint line",
                set
                ));
          void'(env.write(env.addr_of(291, set, 1), 2, env.fresh_hint(), rng.line(), strb));
          void'(env.read(younger, 1, env.fresh_hint()));
        end
        default: begin
          if (resident) begin
            phase($sformatf("miss that evicts the resident and a write of it in set %0d", set));
            void'(env.read(env.addr_of(291, set, 1), 1, env.fresh_hint()));
          end else begin
            phase($sformatf("block miss and a write of a footprint line in set %0d", set));
            send_read(291, set, 1, 3);
            env.wait_idle();
            first = env.sb.entries.size();
            void'(env.read(env.addr_of(291, set, 20), 1, env.fresh_hint()));
          end
          void'(env.write(younger, 2, env.fresh_hint(), rng.line(), strb));
        end
      endcase
      env.wait_accepted(first + 2);
      if (env.sb.entries[first+1].accept_cycle - env.sb.entries[first].accept_cycle == 1)
        adjacent++;
      env.wait_idle();
      send_read(target_tag, set, line, 4);
      env.wait_idle();
      check_layout(set);
    end
    $display("[%0d] %0d of 12 pairs accepted in consecutive cycles", env.cycle, adjacent);
    check(adjacent >= 8, $sformatf("%0d of 12 pairs accepted in consecutive cycles", adjacent));
  endtask

endclass

// Scoreboard that keeps the model's layout of a set at each tag-debug read
class tb_debug_scoreboard extends tb_scoreboard;

  tb_dump_entry snapshots[int][$];

  function new(virtual tb_axi_if up, virtual tb_apb_if apb, virtual tb_slice_if slice,
               tb_mem_model near_mem, tb_mem_model far_mem);
    super.new(up, apb, slice, near_mem, far_mem);
  endfunction

  virtual function void reset();
    super.reset();
    snapshots.delete();
  endfunction

  // The model runs ahead of slow debug reads, so take the layout when the read is fed
  virtual function void feed_entry(tb_entry entry);
    tb_dump_entry item;
    int data0;
    int tag;
    int start;
    int key;
    bit [127:0] state;
    if (entry.kind == ENTRY_DEBUG) begin
      snapshots[entry.order] = {};
      for (
          int i = 0;
          plc_ref_dump(int'(entry.value[10:0]), i, data0, tag, start, key, state) != 0;
          i++
      ) begin
        item = new();
        item.data0 = data0;
        item.tag = tag;
        item.start = start;
        item.key = key;
        item.state = state;
        snapshots[entry.order].push_back(item);
      end
    end
    super.feed_entry(entry);
  endfunction

endclass

// Random streams that crowd requests, hints and markers around super-block misses
class tb_placement_overlap_test extends tb_test;

  int ops = 2500;
  int sets[$];
  int next_tag[int];
  int recent[int][$];
  bit [15:0] hints[$];
  bit apb_busy;
  int misses;
  int markers;
  int debug_reads;
  int debug_empty;
  int right_behind;
  int ahead;
  int farthest;

  tb_debug_scoreboard dsb;

  function new(string name, tb_env env);
    int value;
    super.new(name, env);
    dsb = new(env.up_vif, env.apb_vif, env.slice_vif, env.near_mem, env.far_mem);
    env.sb = dsb;
    if ($value$plusargs("ops=%d", value)) ops = value;
  endfunction

  function int pick_set();
    return sets[rng.range(0, sets.size()-1)];
  endfunction

  function bit [15:0] pick_hint();
    return hints[rng.range(0, hints.size()-1)];
  endfunction

  // Request to one line, read or write with full or partial strobes
  function tb_axi_txn request(int tag, int set, int line, int id);
    bit [47:0] addr;
    addr = env.addr_of(tag, set, line);
    if (rng.chance(35))
      return env.write(addr, id, pick_hint(), rng.line(), rng.chance(50) ? '1 : rng.strobes());
    return env.read(addr, id, pick_hint());
  endfunction

  // Order of a pushed request, once it is accepted
  task wait_for_order(tb_axi_txn txn, int from, output int order);
    tb_entry_kind_e kind;
    kind  = txn.write ? ENTRY_WRITE : ENTRY_READ;
    order = -1;
    while (order < 0) begin
      for (int i = from; i < env.sb.entries.size() && order < 0; i++)
      if (env.sb.entries[i].kind == kind && env.sb.entries[i].addr == txn.addr) order = i;
      if (order < 0) @(posedge env.slice_vif.clk);
    end
  endtask

  // Place of the first marker or debug read after a miss was pushed, relative to the miss
  function void note_distance(tb_axi_txn miss, int from);
    int miss_order;
    int apb_order;
    tb_entry_kind_e kind;
    kind = miss.write ? ENTRY_WRITE : ENTRY_READ;
    miss_order = -1;
    apb_order = -1;
    for (int i = from; i < env.sb.entries.size(); i++) begin
      if (miss_order < 0 && env.sb.entries[i].kind == kind && env.sb.entries[i].addr == miss.addr)
        miss_order = i;
      if (apb_order < 0 &&
          (env.sb.entries[i].kind == ENTRY_MARKER || env.sb.entries[i].kind == ENTRY_DEBUG))
        apb_order = i;
    end
    if (miss_order < 0 || apb_order < 0) return;
    if (apb_order < miss_order) ahead++;
    else if (apb_order == miss_order + 1) right_behind++;
    else if (apb_order - miss_order > farthest) farthest = apb_order - miss_order;
  endfunction

  // Tag that the set has not seen for the longest time, so the request misses
  function int fresh_tag(int set);
    int tag;
    tag = next_tag[set];
    next_tag[set] = (next_tag[set] + 1) % (TAGS + 5);
    recent[set].push_back(tag);
    if (recent[set].size() > TAGS) void'(recent[set].pop_front());
    return 1 + 2 * tag;
  endfunction

  function int resident_tag(int set);
    return 1 + 2 * recent[set][rng.range(0, recent[set].size()-1)];
  endfunction

  // Marker write right behind the miss at an order
  task marker_after(int count);
    bit [63:0] footprint;
    env.wait_accepted(count);
    case (rng.range(
        0, 3
    ))
      0: env.set_policy(int'(rng.range(0, 2)));
      1: env.set_thresh(int'(rng.range(0, 6)), int'(rng.range(0, 12)), int'(rng.range(0, 24)));
      default: begin
        if (rng.chance(50)) footprint = lines(0, int'(rng.range(0, SB_LINES - 1)));
        else footprint = rng.next64() & all_lines();
        env.set_default_fp(footprint);
      end
    endcase
    markers++;
  endtask

  // Tag-debug read of one way right behind a miss, against the model at the read's order
  task debug_after(int count, int set);
    bit [31:0] words[8];
    bit [31:0] command;
    bit [31:0] value;
    bit [127:0] state;
    tb_dump_entry model;
    int from;
    int order;
    int polls;

    env.wait_accepted(count);
    command = (32'(rng.range(0, TAGS - 1)) << 12) | 32'(set);
    from = env.sb.entries.size();
    env.reg_write(12'h060, command);

    // Wait for the read, which can sit behind a miss that waits for an MSHR
    polls = 0;
    do begin
      env.reg_read(12'h064, value);
      polls++;
    end while (!value[0] && polls < 3000);
    check(value[0] == 1'b1, $sformatf("DBG_STATUS not done after DBG_CTRL %h", command));
    for (int i = 0; i < 8; i++) env.reg_read(12'(12'h068 + 4 * i), words[i]);
    state = {words[7], words[6], words[5], words[4]};

    // Find the read in the acceptance order and the model's layout there
    order = -1;
    for (int i = from; i < env.sb.entries.size() && order < 0; i++)
      if (env.sb.entries[i].kind == ENTRY_DEBUG && env.sb.entries[i].value == command) order = i;
    check(order >= 0, $sformatf("DBG_CTRL %h not found in the acceptance order", command));
    if (order < 0 || !words[0][0]) begin
      debug_empty++;
      return;
    end
    env.sb.feed_to(order);
    model = null;
    foreach (dsb.snapshots[order][i])
      if (dsb.snapshots[order][i].tag == int'(words[1])) model = dsb.snapshots[order][i];
    check(
        model != null && model.data0 == int'(words[0]) && model.start == int'(words[2]) &&
              model.key == int'(words[3]) && model.state == state,
        $sformatf(
        "debug read at order %0d of set %0d way %0d\n    slice data0 %h tag %h start %0d key %h state %h\n    model %s",
        order,
        set,
        command[15:12],
        words[0],
        words[1],
        words[2],
        words[3],
        state,
        model == null ? "holds no such tag" : env.dump_text(
            model
        )
        ));
    debug_reads++;
  endtask

  // Random latencies of both memories
  function void shuffle_latency();
    env.near_mem.read_latency = int'(rng.range(10, 80));
    env.near_mem.write_latency = int'(rng.range(10, 80));
    env.near_mem.read_jitter = int'(rng.range(0, 20));
    env.near_mem.write_jitter = int'(rng.range(0, 20));
    env.far_mem.read_latency = int'(rng.range(40, 300));
    env.far_mem.write_latency = int'(rng.range(40, 300));
    env.far_mem.read_jitter = int'(rng.range(0, 60));
    env.far_mem.write_jitter = int'(rng.range(0, 80));
    $display("[%0d] latencies near %0d+%0d, far %0d+%0d", env.cycle, env.near_mem.read_latency,
             env.near_mem.read_jitter, env.far_mem.read_latency, env.far_mem.read_jitter);
  endfunction

  task body();
    int base;
    int set;
    int tag;
    int miss_line;
    int follow;
    int kind;
    int issued;
    int from;
    bit carry;
    tb_axi_txn miss;

    // Few sets and hints shared across them, low thresholds so early updates are frequent
    base = int'(rng.range(0, SETS - 6));
    for (int i = 0; i < 6; i++) begin
      sets.push_back(base + i);
      next_tag[base+i] = 0;
    end
    for (int h = 0; h < 4; h++) hints.push_back(16'(rng.next32()));
    shuffle_latency();
    env.set_thresh(3, 7, 12);
    env.set_default_fp(lines(0, 11));
    phase($sformatf("%0d requests in bursts behind super-block misses", ops));
    issued = 0;
    while (issued < ops) begin
      while (env.master.read_queue.size() + env.master.write_queue.size() >= 8)
      @(posedge env.slice_vif.clk);

      // Super-block miss, then the burst behind it
      set = pick_set();
      tag = fresh_tag(set);
      miss_line = int'(rng.range(0, SB_LINES - 1));
      carry = !apb_busy && rng.chance(25);
      while (carry && env.master.busy()) @(posedge env.slice_vif.clk);
      from = env.sb.entries.size();
      miss = request(tag, set, miss_line, int'(rng.range(0, 15)));
      misses++;

      // Start the APB write once the miss is accepted, and hold the burst back for it in half
      // the bursts
      if (carry) begin
        apb_busy = 1'b1;
        fork
          automatic int target = set;
          automatic int since = from;
          automatic tb_axi_txn missed = miss;
          begin
            int miss_order;
            wait_for_order(missed, since, miss_order);
            if (rng.chance(40)) marker_after(miss_order + 1);
            else debug_after(miss_order + 1, target);
            note_distance(missed, since);
            apb_busy = 1'b0;
          end
        join_none
        if (rng.chance(50))
          while (apb_busy && env.sb.entries.size() <= from + 1) @(posedge env.slice_vif.clk);
      end
      follow = int'(rng.range(0, 6));
      for (int f = 0; f < follow; f++) begin
        kind = int'(rng.range(0, 9));
        if (kind < 4)
          void'(request(tag, set, int'(rng.range(0, 15)) % SB_LINES, int'(rng.range(0, 15))));
        else if (kind == 4)
          void'(request(
              fresh_tag(set), set, int'(rng.range(0, SB_LINES - 1)), int'(rng.range(0, 15))
          ));
        else if (kind < 7 && recent[set].size() > 1)
          void'(request(
              resident_tag(set), set, int'(rng.range(0, SB_LINES - 1)), int'(rng.range(0, 15))
          ));
        else begin
          set = pick_set();
          void'(request(
              recent[set].size() != 0 && rng.chance(
                  60
              ) ? resident_tag(
                  set
              ) : fresh_tag(
                  set
              ),
              set,
              int'(rng.range(
                  0, SB_LINES - 1
              )),
              int'(rng.range(
                  0, 15))
          ));
        end
      end
      issued += 1 + follow;
      if (issued % 500 < 1 + follow)
        $display(
            "[%0d] %s: %0d requests, %0d misses, %0d markers",
            env.cycle,
            name,
            issued,
            misses,
            markers
        );
      if (rng.chance(2)) shuffle_latency();
      if (rng.chance(30)) env.wait_cycles(int'(rng.range(1, 40)));
    end
    while (apb_busy) @(posedge env.slice_vif.clk);
    phase($sformatf(
          "%0d requests, %0d bursts, %0d markers and %0d debug reads behind misses",
          issued,
          misses,
          markers,
          debug_reads + debug_empty
          ));
    $display(
        "[%0d] %0d markers and debug reads right behind their miss, %0d ahead of it, others at most %0d behind",
        env.cycle, right_behind, ahead, farthest);
    check(markers != 0, "no marker was written behind a miss");
    check(right_behind != 0, "no marker or debug read was accepted right behind its miss");
    check(debug_reads != 0, "no debug read behind a miss found a resident");
  endtask

endclass

