// Configuration, maintenance, reset and batching tests

class tb_periph_test extends tb_test;

  bit reserved_index[int];

  function new(string name, tb_env env);
    super.new(name, env);
    env.sb.keep_traces = 1'b1;
  endfunction

  // Predictor set of the key of a request
  function int pred_index(bit [15:0] hint, int line);
    bit [21:0] key;
    key = {hint, 6'(line)};
    return int'(key[8:0] ^ key[17:9] ^ {5'b0, key[21:18]});
  endfunction

  // Fresh hint whose line 0 key stays out of the reserved predictor sets
  function bit [15:0] spare_hint();
    bit [15:0] hint;
    do hint = env.fresh_hint(); while (reserved_index.exists(pred_index(hint, 0)));
    return hint;
  endfunction

  function bit [15:0] reserve_hint();
    bit [15:0] hint;
    hint = spare_hint();
    reserved_index[pred_index(hint, 0)] = 1'b1;
    return hint;
  endfunction

  // Order of the first request to addr accepted from an order on
  function int order_of(bit [47:0] addr, int from);
    for (int i = from; i < env.sb.entries.size(); i++)
    if ((env.sb.entries[i].kind == ENTRY_READ || env.sb.entries[i].kind == ENTRY_WRITE) &&
        env.sb.entries[i].addr == addr)
      return i;
    return -1;
  endfunction

  function int marker_order(int offset, int from);
    for (int i = from; i < env.sb.entries.size(); i++)
    if (env.sb.entries[i].kind == ENTRY_MARKER && env.sb.entries[i].offset == offset) return i;
    return -1;
  endfunction

  // Wait for the responses of some requests while other traffic runs
  task wait_done(int orders[$]);
    foreach (orders[i]) while (!env.sb.entries[orders[i]].done) @(posedge env.slice_vif.clk);
  endtask

  function string pick(bit condition, string yes, string no);
    if (condition) return yes;
    return no;
  endfunction

  function string side(bit late);
    return pick(late, "after", "before");
  endfunction

  // Decision trace of the request at an order
  function bit trace_at(int order, output trace_t record);
    foreach (env.sb.trace_log[i]) begin
      record = trace_t'(env.sb.trace_log[i]);
      if (int'(record.order) == order && record.kind != TRACE_MAINT) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check a decision against its expected kind, slot and victims
  function void check_victims(string label, int order, int set, int start, int tags[$],
                              int starts[$], trace_kind_e kind = TRACE_SB_MISS);
    trace_t record;
    bit ok;
    if (!trace_at(order, record)) begin
      check(1'b0, $sformatf("%s: no trace for order %0d", label, order));
      return;
    end
    ok = record.kind == kind && int'(record.set) == set && int'(record.start) == start;
    for (int i = 0; i < TAGS; i++) begin
      if (i < tags.size())
        ok &= record.evict_mask[i] && int'(record.evict_tag[i]) == tags[i] &&
            int'(record.evict_start[i]) == starts[i];
      else ok &= !record.evict_mask[i];
    end
    check(ok, $sformatf(
          "%s: order %0d traced %s, expected start %0d victims %p at %p",
          label,
          order,
          env.sb.trace_text(
              trace_t'(record)
          ),
          start,
          tags,
          starts
          ));
  endfunction

  // Lines present in a state vector
  function bit [63:0] present_of(bit [127:0] state);
    bit [63:0] mask;
    mask = '0;
    for (int j = 0; j < SB_LINES; j++) mask[j] = state[2*j+:2] != 2'd0;
    return mask;
  endfunction

  // Resident of one tag in the slice's own tag dump
  task slice_entry(int set, int tag, output tb_dump_entry found);
    tb_dump_entry entries[$];
    found = null;
    env.dump_set(set, entries);
    foreach (entries[i]) if (entries[i].tag == tag) found = entries[i];
  endtask

  task check_footprint(string label, int set, int tag, bit [63:0] expected);
    tb_dump_entry entry;
    slice_entry(set, tag, entry);
    if (entry == null) begin
      check(1'b0, $sformatf("%s: tag %0d not resident in set %0d", label, tag, set));
      return;
    end
    check(present_of(entry.state) == expected, $sformatf(
          "%s: set %0d tag %0d holds lines %h, expected %h",
          label,
          set,
          tag,
          present_of(
              entry.state
          ),
          expected
          ));
  endtask

  task check_residents(string label, int set, int tags[$]);
    tb_dump_entry entries[$];
    int found[$];
    env.dump_set(set, entries);
    foreach (entries[i]) found.push_back(entries[i].tag);
    found.sort();
    tags.sort();
    check(found == tags, $sformatf("%s: set %0d holds tags %p, expected %p", label, set, found, tags
          ));
  endtask

endclass

// Markers written over APB while reads and misses stream
class tb_marker_traffic_test extends tb_periph_test;

  int probes = 8;
  int policy_sets[$];
  int x_sets[$];
  int y_sets[$];
  int fp_sets[$];
  bit [15:0] x_hints[$];
  bit [63:0] new_fp;
  tb_traffic background;

  // Resident tags of a policy set and the order that sets their ranks
  int resident_tag[8] = '{101, 102, 103, 104, 105, 106, 107, 108};
  int touch_order[8] = '{3, 0, 1, 6, 5, 7, 4, 2};

  function new(string name, tb_env env);
    tb_rng traffic_rng;
    super.new(name, env);
    traffic_rng = new(longint'(env.seed) * 4 + 91);
    background  = new(env, traffic_rng);
  endfunction

  // Push probe reads and complete one marker write among them
  task window(string label, bit [47:0] addrs[$], bit [11:0] offset, bit [31:0] value,
              output int marker, output int orders[$]);
    int from;
    int accepted;
    int early;
    int late;
    int last_before;
    int first_after;

    from = env.sb.entries.size();
    foreach (addrs[i]) void'(env.read(addrs[i], 64 + i, spare_hint()));

    // Write the marker once a third of the probes are in
    do begin
      @(posedge env.slice_vif.clk);
      accepted = 0;
      foreach (addrs[i]) if (order_of(addrs[i], from) >= 0) accepted++;
    end while (accepted < addrs.size() / 3);
    env.reg_write(offset, value);
    do begin
      @(posedge env.slice_vif.clk);
      accepted = 0;
      foreach (addrs[i]) if (order_of(addrs[i], from) >= 0) accepted++;
    end while (accepted < addrs.size());

    // Locate the marker among the probes
    marker = marker_order(int'(offset), from);
    orders.delete();
    early = 0;
    late = 0;
    last_before = -1;
    first_after = -1;
    foreach (addrs[i]) begin
      orders.push_back(order_of(addrs[i], from));
      if (orders[i] < marker) begin
        early++;
        if (orders[i] > last_before) last_before = orders[i];
      end else begin
        late++;
        if (first_after < 0 || orders[i] < first_after) first_after = orders[i];
      end
    end
    $display("[%0d] %s: marker at order %0d, %0d probes before (last %0d), %0d after (first %0d)",
             env.cycle, label, marker, early, last_before, late, first_after);
    check(marker >= 0 && early != 0 && late != 0, $sformatf(
          "%s: marker at order %0d does not fall among the probes", label, marker));
  endtask

  // Eight 16-line residents with known ranks in every policy set
  task prepare_policy_sets();
    foreach (policy_sets[i])
      foreach (resident_tag[k])
        void'(env.read(env.addr_of(resident_tag[k], policy_sets[i], 0), 1, spare_hint()));
    foreach (policy_sets[i])
      foreach (touch_order[k])
        void'(env.read(env.addr_of(resident_tag[touch_order[k]], policy_sets[i], 1), 2, 16'h0));
  endtask

  // One resident per threshold set with two used lines
  task prepare_threshold_sets();
    foreach (x_sets[i]) begin
      void'(env.read(env.addr_of(130, x_sets[i], 0), 3, x_hints[i]));
      void'(env.read(env.addr_of(130, x_sets[i], 1), 3, x_hints[i]));
    end
  endtask

  task body();
    bit [47:0] addrs[$];
    int orders[$];
    int marker;
    int policy_orders[$];
    int policy_marker;
    bit late;
    bit [15:0] background_hint;
    int evicted[$];
    int evicted_starts[$];
    int left[$];
    tb_dump_entry entry;

    if (SB_LINES != 64 || TAGS != 8) begin
      check(1'b0, $sformatf("%s needs TAGS 8 and SB_LINES 64", name));
      return;
    end
    for (int i = 0; i < probes; i++) begin
      policy_sets.push_back(i);
      x_sets.push_back(probes + i);
      y_sets.push_back(2 * probes + i);
      fp_sets.push_back(3 * probes + i);
      background.sets.push_back(4 * probes + i);
    end

    // Keep the background keys and the threshold keys in predictor sets of their own
    background_hint = env.fresh_hint();
    for (int l = 0; l < SB_LINES; l++) reserved_index[pred_index(background_hint, l)] = 1'b1;
    for (int i = 0; i < probes; i++) x_hints.push_back(reserve_hint());
    background.hints.push_back(background_hint);
    for (int t = 1; t <= TAGS + 4; t++) background.tags.push_back(t);
    background.write_percent = 30;
    background.slice_noise_percent = 0;
    background.queue_depth = 6;
    background.gap_percent = 20;

    // Prepare layouts on a quiet slice
    phase("policy sets and threshold sets");
    env.set_default_fp(lines(0, 15));
    prepare_policy_sets();
    prepare_threshold_sets();
    env.drain();
    env.set_default_fp(lines(0, 31));

    fork
      background.run(1000000);
      begin
        // Policy change between misses whose victims differ under the two policies
        phase("POLICY 0 to 2 among 32-line misses");
        addrs.delete();
        foreach (policy_sets[i]) addrs.push_back(env.addr_of(120, policy_sets[i], 0));
        window("policy", addrs, 12'h008, 32'h2, marker, orders);
        policy_orders = orders;
        policy_marker = marker;
        wait_done(orders);
        foreach (policy_sets[i]) begin
          late = orders[i] > marker;
          evicted.delete();
          evicted_starts.delete();
          if (late) begin
            evicted.push_back(resident_tag[0]);
            evicted_starts.push_back(0);
          end else begin
            evicted = '{resident_tag[3], resident_tag[4]};
            evicted_starts = '{48, 64};
          end
          check_victims($sformatf("policy probe %0d (%s the marker)", i, side(late)), orders[i],
                        policy_sets[i], late ? 128 : 48, evicted, evicted_starts);
        end

        // Threshold change between hits that reach three used lines
        phase("THRESH T1 16 to 3 among hits");
        addrs.delete();
        foreach (x_sets[i]) addrs.push_back(env.addr_of(130, x_sets[i], 2));
        window("threshold", addrs, 12'h00C, 32'h0030_2003, marker, orders);
        wait_done(orders);
        foreach (x_sets[i]) begin
          late = orders[i] > marker;
          slice_entry(x_sets[i], 130, entry);
          check(entry != null && int'(entry.data0[3:2]) == (late ? 1 : 0), $sformatf(
                "threshold probe %0d (%s the marker): level %0d",
                i,
                side(
                    late
                ),
                entry == null ? -1 : int'(entry.data0[3:2])
                ));
        end

        // Default footprint change between misses with empty predictor sets
        phase("DEFAULT_FP_LO change among misses");
        new_fp = 64'h00FF_00F0;
        addrs.delete();
        foreach (fp_sets[i]) addrs.push_back(env.addr_of(140, fp_sets[i], 0));
        window("footprint", addrs, 12'h010, new_fp[31:0], marker, orders);
        env.default_fp = new_fp;
        wait_done(orders);
        foreach (fp_sets[i]) begin
          late = orders[i] > marker;
          check_footprint($sformatf("footprint probe %0d (%s the marker)", i, side(late)),
                          fp_sets[i], 140, (late ? new_fp : lines(0, 31)) | 64'h1);
        end
        background.stop = 1'b1;
      end
    join
    env.drain();

    // Residents left in the policy sets
    phase("policy sets after the probes");
    foreach (policy_sets[i]) begin
      late = policy_orders[i] > policy_marker;
      left.delete();
      foreach (resident_tag[k])
      if (late ? k != 0 : k != 3 && k != 4) left.push_back(resident_tag[k]);
      left.push_back(120);
      check_residents($sformatf("policy set %0d", policy_sets[i]), policy_sets[i], left);
    end

    // Later misses under the threshold keys show which hits updated the table
    phase("misses under the threshold keys");
    marker = marker_order('h00C, 0);
    foreach (y_sets[i]) void'(env.read(env.addr_of(131, y_sets[i], 0), 4, x_hints[i]));
    env.drain();
    foreach (y_sets[i]) begin
      late = order_of(env.addr_of(130, x_sets[i], 2), 0) > marker;
      check_footprint($sformatf("threshold key %0d (hit %s the marker)", i, side(late)), y_sets[i],
                      131, late ? lines(0, 2) : new_fp | 64'h1);
    end
  endtask

endclass

// Threshold crossings decided back to back with the eviction of the super-block
class tb_early_evict_test extends tb_periph_test;

  int instances = 4;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    int layout_sets[$];
    int y_sets[$];
    int c_sets[$];
    int d_sets[$];
    bit [15:0] hints[$];
    bit [63:0] expected[$];
    bit on_y;
    bit by_write;
    int order_a;
    int order_b;
    int order_c;
    bit [47:0] addr_a;

    if (!needs_default_lines()) return;
    for (int j = 0; j < instances; j++) begin
      layout_sets.push_back(j);
      y_sets.push_back(instances + j);
      c_sets.push_back(2 * instances + j);
      d_sets.push_back(3 * instances + j);
      hints.push_back(reserve_hint());
    end

    // Row of S, X and five 32-line residents with a 16-slot gap, so a block miss on S
    // evicts X. Odd instances also hold Y, which shares the key of X.
    phase("layouts with T1 = 5");
    env.set_thresh(5, 0, 0);
    env.set_default_fp(lines(0, 15));
    for (int j = 0; j < instances; j++) begin
      void'(env.read(env.addr_of(180, layout_sets[j], 0), 1, spare_hint()));
      if (j % 2 == 1) void'(env.read(env.addr_of(190, y_sets[j], 0), 1, hints[j]));
    end
    env.wait_idle();
    env.set_default_fp(all_lines());
    foreach (layout_sets[j]) void'(env.read(env.addr_of(181, layout_sets[j], 0), 2, hints[j]));
    env.wait_idle();
    env.set_default_fp(lines(0, 31));
    foreach (layout_sets[j])
      for (int z = 0; z < 5; z++)
        void'(env.read(env.addr_of(182 + z, layout_sets[j], 0), 3, spare_hint()));
    env.wait_idle();
    for (int j = 0; j < instances; j++) begin
      for (int l = 1; l <= 3; l++) begin
        void'(env.read(env.addr_of(181, layout_sets[j], l), 4, hints[j]));
        if (j % 2 == 1) void'(env.read(env.addr_of(190, y_sets[j], l), 4, hints[j]));
      end
    end
    env.wait_idle();
    env.set_default_fp(lines(0, 15));
    env.drain();

    // Crossing, eviction and a lookup under the key, one right after the other
    for (int j = 0; j < instances; j++) begin
      on_y = j % 2 == 1;
      by_write = j >= instances / 2;
      addr_a = on_y ? env.addr_of(190, y_sets[j], 7) : env.addr_of(181, layout_sets[j], 4);
      expected.push_back(on_y ? lines(0, 3) : lines(0, 4));
      phase($sformatf(
            "instance %0d: %s crossing on %s, eviction of X, lookup",
            j,
            pick(
                by_write, "write", "read"
            ),
            pick(
                on_y, "Y", "X"
            )
            ));
      if (by_write) begin
        void'(env.write(addr_a, 10, hints[j], rng.line(), '1));
        while (order_of(addr_a, 0) < 0) @(posedge env.slice_vif.clk);
      end else begin
        void'(env.read(addr_a, 10, hints[j]));
      end
      void'(env.read(env.addr_of(180, layout_sets[j], 16), 11, 16'h0));
      void'(env.read(env.addr_of(200, c_sets[j], 0), 12, hints[j]));
      env.wait_idle();
      order_a = order_of(addr_a, 0);
      order_b = order_of(env.addr_of(180, layout_sets[j], 16), 0);
      order_c = order_of(env.addr_of(200, c_sets[j], 0), 0);
      $display("[%0d] crossing at order %0d, eviction %0d, lookup %0d", env.cycle, order_a,
               order_b, order_c);
      check(
          order_b == order_a + 1 && order_c == order_b + 1, $sformatf(
          "instance %0d: orders %0d, %0d and %0d are not back to back", j, order_a, order_b, order_c
          ));
      check_victims($sformatf("instance %0d eviction", j), order_b, layout_sets[j], 0, '{181},
                    '{16}, TRACE_BM_EVICT);
    end

    // Lookups under each key on a drained slice
    phase("lookups after drain");
    foreach (d_sets[j]) void'(env.read(env.addr_of(201, d_sets[j], 0), 13, hints[j]));
    env.drain();
    for (int j = 0; j < instances; j++) begin
      check_footprint($sformatf("instance %0d lookup right after the eviction", j), c_sets[j], 200,
                      expected[j]);
      check_footprint($sformatf("instance %0d lookup after drain", j), d_sets[j], 201, expected[j]);
      check_residents($sformatf("instance %0d", j), layout_sets[j],
                      '{180, 182, 183, 184, 185, 186});
    end
  endtask

endclass

// Flush and invalidate by range under full traffic
class tb_flush_traffic_test extends tb_periph_test;

  tb_traffic traffic;
  int clear_slack = 64;

  function new(string name, tb_env env);
    super.new(name, env);
    traffic = new(env, rng);
  endfunction

  // Busy may clear once the last step is decided and every write-back decided up to then
  // has its far B
  function bit rule_met();
    if (!env.sb.walk_last_seen) return 1'b0;
    for (int i = 0; i < env.sb.walk_end_writebacks; i++)
    if (env.sb.writebacks[i].write == null || !env.sb.writebacks[i].write.completed) return 1'b0;
    return 1'b1;
  endfunction

  task maintain(string label, bit flush, bit [47:0] lo, bit [47:0] hi);
    bit [31:0] value;
    int from;
    int during;
    int open_writebacks;
    longint met;
    longint cleared;
    longint start;
    bit polling;

    phase(label);
    env.set_maint_range(lo, hi);
    from = env.sb.entries.size();
    env.reg_write(12'h030, flush ? 32'h1 : 32'h2);
    start = env.cycle;

    // New range values apply to the next command only
    env.set_maint_range(hi, lo);
    met = -1;
    cleared = -1;
    during = -1;
    polling = 1'b1;
    fork
      while (polling) begin
        @(posedge env.slice_vif.clk);
        if (during < 0 && env.sb.walk_last_seen) begin
          during = env.sb.entries.size() - from;
          open_writebacks = 0;
          for (int i = 0; i < env.sb.walk_end_writebacks; i++)
          if (env.sb.writebacks[i].write == null || !env.sb.writebacks[i].write.completed)
            open_writebacks++;
        end
        if (met < 0 && rule_met()) met = env.cycle;
      end
      begin
        do begin
          env.reg_read(12'h034, value);
          if (env.cycle - start > longint'(SETS) * 40 + 60000) break;
        end while (value[0]);
        cleared = env.cycle;
        polling = 1'b0;
      end
    join

    $display(
        "[%0d] walk took %0d cycles, %0d requests accepted during it, %0d write-backs open at the last step, busy clear %0d cycles after the rule was met",
        env.cycle, cleared - start, during, open_writebacks, cleared - met);
    check(!value[0], $sformatf("%s: still busy", label));
    check(during > 0, $sformatf("%s: no request accepted during the walk", label));
    check(
        met >= 0 && cleared - met <= longint'(clear_slack), $sformatf(
        "%s: busy cleared %0d cycles after the rule was met (met at %0d)", label, cleared - met, met
        ));
    env.reg_read(12'h044, value);
    check(value[0], $sformatf("%s: IRQ_STATUS.maint not set (0x%08x)", label, value));
    env.reg_write(12'h044, 32'h1);
  endtask

  task body();
    int sets;
    int value;
    sets = SETS < 32 ? SETS : 32;
    for (int s = 0; s < sets; s++) traffic.sets.push_back(s * (SETS / sets));
    for (int t = 1; t <= TAGS + 4; t++) traffic.tags.push_back(t);
    for (int h = 0; h < 8; h++) traffic.hints.push_back(16'(rng.next32()));
    traffic.write_percent = 50;
    traffic.queue_depth = 16;
    traffic.gap_percent = 0;
    env.far_mem.write_latency = 300;
    env.far_mem.write_jitter = 300;
    if ($value$plusargs("wb_latency=%d", value)) env.far_mem.write_latency = value;
    env.far_mem.read_jitter  = 40;
    env.near_mem.read_jitter = 10;
    env.reg_write(12'h040, 32'h1);

    phase("dirty lines under full traffic");
    fork
      traffic.run(1000000);
      begin
        env.wait_cycles(3000);
        maintain("flush from tag 3 in the upper half to tag 5 in the lower quarter", 1'b1,
                 env.base_of(3, SETS / 2), env.base_of(5, SETS / 4));
        maintain("invalidate with bounds one line past a base", 1'b0, env.base_of(6, 0) + 64,
                 env.base_of(8, SETS - 1) + 64);
        maintain("flush everything", 1'b1, '0, '1);
        env.wait_cycles(500);
        traffic.stop = 1'b1;
      end
    join
  endtask

endclass

// Reset in the middle of each kind of traffic
class tb_reset_kinds_test extends tb_periph_test;

  tb_traffic traffic;
  bit stream_stop;
  int stream_tag = 300;
  int bound;

  // Line 0 keys in the last and the first predictor set
  bit [15:0] hint_top = 16'h01FF;
  bit [15:0] hint_bottom = 16'h0201;

  function new(string name, tb_env env);
    super.new(name, env);
    settle  = 0;
    traffic = new(env, rng);
    bound   = SETS / 8 + 520;
  endfunction

  // Residents in the first and last set and history under keys of both end predictor sets
  task plant();
    int lines_used[4] = '{0, 1, 2, 20};
    env.set_thresh(4, 0, 0);
    foreach (lines_used[i]) begin
      void'(env.read(env.addr_of(90, SETS - 1, lines_used[i]), 1, hint_top));
      void'(env.read(env.addr_of(91, 0, lines_used[i]), 2, hint_bottom));
    end
    env.wait_idle();
    void'(env.read(env.addr_of(92, SETS - 2, 0), 3, hint_top));
    env.drain();
    check_footprint("planted history", SETS - 2, 92, 64'h0010_0007);
  endtask

  // Random reads to a list of super-blocks until stopped
  task stream(int tags[$], int sets[$], int lo, int hi, bit fresh);
    int id;
    id = 0;
    while (!stream_stop) begin
      while (env.master.read_queue.size() >= 16 && !stream_stop) @(posedge env.slice_vif.clk);
      if (stream_stop) break;
      if (fresh) stream_tag++;
      void'(env.read(
          env.addr_of(
              fresh ? stream_tag : tags[rng.range(
                  0, tags.size()-1
              )],
              sets[rng.range(
                  0, sets.size()-1
              )],
              int'(rng.range(
                  lo, hi))
          ),
          id,
          16'(rng.next32())
      ));
      id = (id + 1) % 32;
    end
  endtask

  // Reset, present a read, a write and an APB read from the first cycle after it, and
  // check that the first accesses find empty tables
  task reset_now(string kind, int hold, bit [11:0] first_reg, bit [31:0] first_value);
    tb_apb_op op;
    bit [47:0] read_addr;
    bit [47:0] write_addr;
    bit [31:0] value;
    longint far_reads;
    longint since;
    longint first_ready[3];
    int first_read;
    int first_write;

    stream_stop  = 1'b1;
    traffic.stop = 1'b1;
    phase($sformatf(
          "reset during %s: %0d reads and %0d writes open, far reads %0d writes %0d",
          kind,
          env.sb.open_reads,
          env.sb.open_requests - env.sb.open_reads,
          env.far_mem.reads.size(),
          env.far_mem.writes.size()
          ));
    env.apply_reset(hold);
    far_reads  = env.far_mem.ar_count;
    read_addr  = env.addr_of(90, SETS - 1, 0);
    write_addr = env.addr_of(91, 0, 0);
    void'(env.read(read_addr, 5, hint_top));
    void'(env.write(write_addr, 6, hint_bottom, rng.line(), '1));
    op = new();
    op.addr = first_reg;
    env.apb.queue.push_front(op);

    // Watch the ready outputs from the release cycle on
    first_ready = '{-1, -1, -1};
    do begin
      @(negedge env.slice_vif.clk);
      #2;
      if (env.in_reset) continue;
      since = env.cycle - env.reset_release_cycle;
      if (first_ready[0] < 0 && env.up_vif.arready) first_ready[0] = since;
      if (first_ready[1] < 0 && env.up_vif.awready) first_ready[1] = since;
      if (first_ready[2] < 0 && env.up_vif.wready) first_ready[2] = since;
    end while ((first_ready[0] < 0 || first_ready[1] < 0 || first_ready[2] < 0) &&
               (env.in_reset || since <= longint'(bound) + 16));
    $display("[%0d] first AR, AW and W ready %0d, %0d and %0d cycles after release (bound %0d)",
             env.cycle, first_ready[0], first_ready[1], first_ready[2], bound);
    check(first_ready[0] >= 0 && first_ready[0] <= longint'(bound), $sformatf(
          "after reset during %s: AR ready after %0d cycles", kind, first_ready[0]));
    check(
        first_ready[1] >= 0 && first_ready[1] <= longint'(bound) + 2 && first_ready[2] >= 0 &&
              first_ready[2] <= longint'(bound) + 2,
        $sformatf(
        "after reset during %s: AW ready after %0d, W after %0d cycles",
        kind,
        first_ready[1],
        first_ready[2]
        ));

    // APB answers at once
    while (!op.done) @(posedge env.slice_vif.clk);
    check(
        op.start_cycle == env.reset_release_cycle && op.end_cycle <= op.start_cycle + 3 &&
              op.rdata == first_value && !op.slverr,
        $sformatf(
        "after reset during %s: APB read of %03h started %0d ended %0d (release %0d) data %h",
        kind,
        first_reg,
        op.start_cycle,
        op.end_cycle,
        env.reset_release_cycle,
        op.rdata
        ));

    // The first read and write are super-block misses with default footprints
    env.drain();
    first_read  = order_of(read_addr, 0);
    first_write = order_of(write_addr, 0);
    check(first_read >= 0 && first_write >= 0 && first_read + first_write == 1, $sformatf(
          "after reset during %s: first read at order %0d, first write at %0d",
          kind,
          first_read,
          first_write
          ));
    $display("[%0d] far reads of the first two misses: %0d", env.cycle,
             env.far_mem.ar_count - far_reads);
    check(env.far_mem.ar_count - far_reads == 31, $sformatf(
          "after reset during %s: %0d far reads for the first read and write, expected 31",
          kind,
          env.far_mem.ar_count - far_reads
          ));
    env.reg_read(12'h114, value);
    check(value == 0, $sformatf("after reset during %s: PRED_HITS reads %0d", kind, value));
    env.reg_read(12'h104, value);
    check(value == 2, $sformatf("after reset during %s: SB_MISSES reads %0d", kind, value));
    env.reg_read(12'h064, value);
    check(value == 0, $sformatf("after reset during %s: DBG_STATUS reads %0d", kind, value));
    env.sb.feed_all();
    env.check_set(0);
    env.check_set(SETS - 1);
  endtask

  // Registers after a reset that cut APB transfers and a walk short
  task check_reset_values(string kind);
    bit [11:0] offsets[6] = '{12'h008, 12'h00C, 12'h010, 12'h014, 12'h034, 12'h044};
    bit [31:0] values [6] = '{0, 32'h0030_2010, 32'h0000_FFFF, 0, 0, 0};
    bit [31:0] value;
    foreach (offsets[i]) begin
      env.reg_read(offsets[i], value);
      check(value == values[i], $sformatf(
            "after reset during %s: register %03h reads %h", kind, offsets[i], value));
    end
  endtask

  task body();
    int warm_tags[$];
    int warm_sets[$];
    longint start;

    env.wait_cycles(32);
    for (int s = 1; s <= 8; s++) traffic.sets.push_back(s);
    for (int t = 1; t <= TAGS + 4; t++) traffic.tags.push_back(t);
    for (int h = 0; h < 8; h++) traffic.hints.push_back(16'(rng.next32()));
    traffic.write_percent = 50;
    traffic.queue_depth = 16;
    traffic.gap_percent = 0;
    warm_tags = '{10, 11, 12, 13};
    warm_sets = '{1, 2, 3, 4};

    // Hits only
    plant();
    phase("hit traffic");
    foreach (warm_tags[t])
      foreach (warm_sets[s]) void'(env.read(env.addr_of(warm_tags[t], warm_sets[s], 0), 7, 16'h0));
    env.drain();
    fork
      stream(warm_tags, warm_sets, 1, 15, 1'b0);
      begin
        env.wait_cycles(int'(rng.range(200, 600)));
        check(env.sb.open_reads > 0, "no hit in flight at the reset");
        reset_now("hits", 4, 12'h000, 32'h504C_4301);
      end
    join

    // Misses with fills in flight
    plant();
    phase("miss traffic");
    stream_stop = 1'b0;
    fork
      stream(warm_tags, warm_sets, 0, SB_LINES - 1, 1'b1);
      begin
        start = env.cycle;
        while (env.far_mem.reads.size() < 8 && env.cycle - start < 5000)
        @(posedge env.slice_vif.clk);
        env.wait_cycles(int'(rng.range(0, 40)));
        check(env.far_mem.reads.size() > 0, "no fill in flight at the reset");
        reset_now("misses", 2, 12'h000, 32'h504C_4301);
      end
    join

    // Write-backs in flight
    plant();
    phase("write-back traffic");
    env.far_mem.write_latency = 800;
    for (int t = 0; t < TAGS; t++)
      foreach (warm_sets[s])
        for (int l = 0; l < 4; l++)
          void'(env.write(env.addr_of(40 + t, warm_sets[s], l), 8, 16'(t), rng.line(), '1));
    env.wait_idle();
    stream_stop = 1'b0;
    fork
      stream(warm_tags, warm_sets, 0, 3, 1'b1);
      begin
        start = env.cycle;
        while (env.far_mem.writes.size() < 4 && env.cycle - start < 5000)
        @(posedge env.slice_vif.clk);
        check(env.far_mem.writes.size() > 0, "no write-back in flight at the reset");
        reset_now("write-backs", 6, 12'h000, 32'h504C_4301);
      end
    join
    env.far_mem.write_latency = 150;

    // A flush walk under traffic
    plant();
    phase("flush walk");
    traffic.stop = 1'b0;
    fork
      traffic.run(1000000);
      begin
        env.wait_cycles(1000);
        env.set_maint_range(env.base_of(1, 0), env.base_of(TAGS + 4, SETS - 1));
        env.reg_write(12'h030, 32'h1);
        while (env.sb.walk_next_set < SETS / 4 && !env.sb.walk_last_seen)
        @(posedge env.slice_vif.clk);
        check(env.sb.walk_active && !env.sb.walk_last_seen, "walk ended before the reset");
        reset_now("a flush walk", 3, 12'h034, 32'h0);
        check_reset_values("a flush walk");
      end
    join

    // APB transfers in flight
    plant();
    phase("APB transfers");
    traffic.stop = 1'b0;
    fork
      traffic.run(1000000);
      begin
        tb_apb_op ops[5];
        bit [11:0] offsets[5] = '{12'h008, 12'h00C, 12'h010, 12'h030, 12'h060};
        bit [31:0] values[5] = '{2, 32'h0001_0101, 32'h3, 32'h2, 32'h1};
        env.wait_cycles(500);
        env.set_maint_range('0, '1);
        foreach (ops[i]) begin
          ops[i] = new();
          ops[i].write = 1'b1;
          ops[i].addr = offsets[i];
          ops[i].wdata = values[i];
          env.apb.queue.push_back(ops[i]);
        end
        start = env.cycle;
        while (env.apb.current != ops[2] && env.cycle - start < 5000) @(posedge env.slice_vif.clk);
        check(env.apb.current == ops[2] && !ops[2].done, "DEFAULT_FP_LO write not in flight");
        reset_now("APB transfers", 2, 12'h008, 32'h0);
        check_reset_values("APB transfers");
      end
    join

    // Traffic on the last reset's state for the final comparison
    phase("traffic after the last reset");
    traffic.stop = 1'b0;
    traffic.run(1500);
  endtask

endclass

// Row switches on the near port with and without per-row batching
class tb_batching_test extends tb_periph_test;

  int ops = 3000;
  longint switches[2];
  longint operations[2];
  longint last_row[2] = '{-1, -1};

  function new(string name, tb_env env);
    int value;
    super.new(name, env);
    if ($value$plusargs("ops=%d", value)) ops = value;
  endfunction

  // Count consecutive AR, and consecutive AW, to different rows
  task watch_near();
    longint row;
    forever begin
      @(negedge env.slice_vif.clk);
      #2;
      if (env.in_reset) continue;
      if (env.near_vif.arvalid && env.near_vif.arready) begin
        row = longint'(env.near_vif.araddr) >> 14;
        if (last_row[0] >= 0 && row != last_row[0]) switches[0]++;
        last_row[0] = row;
        operations[0]++;
      end
      if (env.near_vif.awvalid && env.near_vif.awready) begin
        row = longint'(env.near_vif.awaddr) >> 14;
        if (last_row[1] >= 0 && row != last_row[1]) switches[1]++;
        last_row[1] = row;
        operations[1]++;
      end
    end
  endtask

  // Fills, hits and write-backs over four sets, the same stream for every limit
  task workload(string label, int first_set, output real figure);
    tb_rng stream_rng;
    tb_traffic traffic;
    longint start_switches[2];
    longint start_operations[2];
    bit [31:0] counter_start[2];
    bit [31:0] counter_end[2];
    longint counted[2];

    stream_rng = new(longint'(env.seed) * 4 + 55);
    traffic = new(env, stream_rng);
    for (int s = 0; s < 4; s++) traffic.sets.push_back(first_set + s);
    for (int t = 1; t <= TAGS + 4; t++) traffic.tags.push_back(t);
    traffic.hints = '{16'h0011, 16'h0012, 16'h0013, 16'h0014};
    traffic.write_percent = 40;
    traffic.full_percent = 70;
    traffic.slice_noise_percent = 0;
    traffic.queue_depth = 24;
    traffic.gap_percent = 0;
    traffic.id_count = 64;

    env.reg_read(12'h148, counter_start[0]);
    env.reg_read(12'h14C, counter_start[1]);
    start_switches   = switches;
    start_operations = operations;
    phase($sformatf("%s: %0d requests over sets %0d to %0d", label, ops, first_set, first_set + 3));
    traffic.run(ops);
    env.drain();
    env.reg_read(12'h148, counter_end[0]);
    env.reg_read(12'h14C, counter_end[1]);

    for (int i = 0; i < 2; i++) counted[i] = switches[i] - start_switches[i];
    figure = 100.0 * real'(counted[0] + counted[1]) /
        real'(operations[0] - start_operations[0] + operations[1] - start_operations[1]);
    $display(
        "[%0d] %s: %0d near reads with %0d row switches, %0d near writes with %0d, %0.1f switches per 100 near operations",
        env.cycle, label, operations[0] - start_operations[0], counted[0],
        operations[1] - start_operations[1], counted[1], figure);
    check(counter_end[0] - counter_start[0] == 32'(counted[0]), $sformatf(
          "%s: ROW_SW_RD advanced by %0d, port shows %0d",
          label,
          counter_end[0] - counter_start[0],
          counted[0]
          ));
    check(counter_end[1] - counter_start[1] == 32'(counted[1]), $sformatf(
          "%s: ROW_SW_WR advanced by %0d, port shows %0d",
          label,
          counter_end[1] - counter_start[1],
          counted[1]
          ));
  endtask

  // Give both near channels a row before the first count
  task warm_up();
    bit [31:0] value;
    last_row = '{-1, -1};
    void'(env.read(env.addr_of(1, 0, 0), 0, 16'h0));
    env.wait_idle();
    void'(env.read(env.addr_of(1, 0, 1), 0, 16'h0));
    env.drain();
    env.reg_read(12'h018, value);
    check(value == 32'h8, $sformatf("NEAR_BATCH reads %h after reset", value));
  endtask

  // Both limits run the same stream from reset, so only the limit differs between them
  task body();
    bit [31:0] value;
    real batched;
    real unbatched;

    fork
      watch_near();
    join_none
    env.near_mem.read_jitter = 10;
    env.far_mem.read_jitter  = 40;

    warm_up();
    workload("NEAR_BATCH 8", 8, batched);

    phase("reset, then NEAR_BATCH 1");
    env.apply_reset(4);
    env.wait_reset_done();
    env.wait_cycles(settle);
    warm_up();
    env.reg_write(12'h018, 32'h1);
    env.reg_read(12'h018, value);
    check(value == 32'h1, $sformatf("NEAR_BATCH reads %h after writing 1", value));
    workload("NEAR_BATCH 1", 8, unbatched);

    // Ask for a clear drop so that timing noise alone cannot pass
    phase($sformatf(
          "row switches per 100 near operations: %0.1f batched, %0.1f unbatched", batched, unbatched
          ));
    check(batched <= 0.9 * unbatched, $sformatf(
          "batching lowers row switches by less than 10%% (%0.1f against %0.1f)", batched, unbatched
          ));
    env.reg_write(12'h018, 32'h8);
  endtask

endclass

// Row switches of hits that alternate between two near rows
class tb_batching_rows_test extends tb_batching_test;

  int rounds = 4;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Hits that alternate between two sets, with few near AR slots so that the queue fills
  task alternate(string label, int limit, int first_set, output real figure);
    bit [31:0] value;
    bit [31:0] counter_start;
    bit [31:0] counter_end;
    longint start_switches;
    longint start_operations;
    longint counted;
    longint reads;
    int id;

    env.reg_write(12'h018, 32'(limit));
    env.reg_read(12'h018, value);
    check(value == 32'(limit), $sformatf("NEAR_BATCH reads %h after writing %0d", value, limit));
    env.reg_read(12'h148, counter_start);
    start_switches   = switches[0];
    start_operations = operations[0];

    // Queue the whole stream at once so that the upstream port never waits on the test
    phase($sformatf(
          "%s: %0d hits alternating between sets %0d and %0d",
          label,
          2 * rounds * SB_LINES,
          first_set,
          first_set + 1
          ));
    env.near_mem.ar_ready_percent = 25;
    id = 0;
    for (int r = 0; r < rounds; r++) begin
      for (int l = 0; l < SB_LINES; l++) begin
        for (int s = 0; s < 2; s++) begin
          void'(env.read(env.addr_of(1, first_set + s, l), id, 16'h0021));
          id = (id + 1) % 16;
        end
      end
    end
    env.drain();
    env.near_mem.ar_ready_percent = 100;
    env.reg_read(12'h148, counter_end);

    // Every hit is one near read, so the count also shows that no request missed
    counted = switches[0] - start_switches;
    reads   = operations[0] - start_operations;
    figure  = 100.0 * real'(counted) / real'(reads);
    $display("[%0d] %s: %0d near reads with %0d row switches, %0.1f switches per 100 near reads",
             env.cycle, label, reads, counted, figure);
    check(reads == longint'(2 * rounds * SB_LINES), $sformatf(
          "%s: %0d near reads for %0d hits", label, reads, 2 * rounds * SB_LINES));
    check(
        counter_end - counter_start == 32'(counted), $sformatf(
        "%s: ROW_SW_RD advanced by %0d, port shows %0d", label, counter_end - counter_start, counted
        ));
  endtask

  // Both super-blocks are resident with every line before either stream starts
  task body();
    real batched;
    real unbatched;
    int  first_set;

    if (!needs_default_lines()) return;
    first_set = 6;
    fork
      watch_near();
    join_none
    warm_up();

    phase("fill one full super-block in each of two sets");
    env.set_default_fp(all_lines());
    for (int s = 0; s < 2; s++) send_read(1, first_set + s, 0, 1);
    env.drain();

    alternate("NEAR_BATCH 8", 8, first_set, batched);
    alternate("NEAR_BATCH 1", 1, first_set, unbatched);

    phase($sformatf(
          "row switches per 100 near reads: %0.1f batched, %0.1f unbatched", batched, unbatched));
    check(unbatched >= 50.0, $sformatf(
          "stream does not alternate rows without batching (%0.1f switches per 100)", unbatched));
    check(batched <= 0.5 * unbatched, $sformatf(
          "batching lowers row switches by less than half (%0.1f against %0.1f)", batched, unbatched
          ));
    env.reg_write(12'h018, 32'h8);
  endtask

endclass
