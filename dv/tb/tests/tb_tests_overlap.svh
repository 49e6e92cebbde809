// Decisions overlapping other traffic

class tb_overlap_test extends tb_periph_test;

  tb_kind_scoreboard ksb;
  int window;
  int read_id;

  function new(string name, tb_env env);
    super.new(name, env);
    ksb = new(env.up_vif, env.apb_vif, env.slice_vif, env.near_mem, env.far_mem);
    ksb.keep_traces = 1'b1;
    env.sb = ksb;
  endfunction

  // Pick an aligned window of sets, so that set window + i sits in tag bank i mod 8
  function void pick_window(int size);
    window = int'(rng.range(0, SETS / size - 1)) * size;
  endfunction

  function int bank_of(int set);
    return set % 8;
  endfunction

  // Give the hit latency target, from the AR handshake to the R handshake
  function longint hit_bound();
    return longint'(env.near_mem.read_latency) + 8;
  endfunction

  function bit [63:0] partial_strobes();
    bit [63:0] strb;
    strb = rng.next64() | 64'h1;
    strb[63] = 1'b0;
    return strb;
  endfunction

  // Read on IDs 0 to 127, which no slower request of the test uses
  function tb_axi_txn fast_read(int tag, int set, int line);
    read_id = (read_id + 1) % 128;
    return env.read(env.addr_of(tag, set, line), read_id, env.fresh_hint());
  endfunction

  // Allocate residents under fresh hints, so that every one takes the default footprint
  task allocate(bit [63:0] footprint, int tags[$], int sets[$]);
    env.set_default_fp(footprint);
    foreach (sets[s])
      foreach (tags[t]) void'(env.read(env.addr_of(tags[t], sets[s], 0), 255, env.fresh_hint()));
    env.wait_idle();
  endtask

  // Compare the tag dump of some sets with the model on a drained slice
  task compare_sets(int sets[$]);
    env.drain();
    env.sb.feed_all();
    foreach (sets[i]) env.check_set(sets[i]);
  endtask

  function int model_hits();
    return plc_ref_counter('h100);
  endfunction

endclass

// Block misses of each case with hits to other sets right behind them
class tb_bm_overlap_test extends tb_overlap_test;

  localparam int HIT_SETS = 16;
  localparam int HITS_PER_ROUND = 16;
  localparam int OWN_REQUESTS = 3;
  localparam int ROUNDS_PER_CASE = 12;

  int footprint;
  int next_line[int];
  int rounds;
  int adjacent;
  int measured;
  int late;
  longint worst_same_bank;
  longint worst_other_bank;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function int hit_set(int i);
    return window + i;
  endfunction

  function int grow_set(int i);
    return window + 16 + i % 8;
  endfunction

  function int relocate_set(int i);
    return window + 24 + i % 8;
  endfunction

  function int evict_set(int i);
    return window + 32 + i % 8;
  endfunction

  // Build the layouts: two 12-line residents in every hit set, a 4-line resident alone in
  // each grow set, a 4-line resident with a 1-line neighbor right after it in each relocate
  // set, and a row of TAGS residents with no gap that fits a neighbor in each evict set
  task prepare();
    int hit_sets[$];
    int grow_sets[$];
    int relocate_sets[$];
    int evict_sets[$];
    int evict_tags[$];
    int all_sets[$];

    for (int i = 0; i < HIT_SETS; i++) hit_sets.push_back(hit_set(i));
    for (int i = 0; i < 8; i++) begin
      grow_sets.push_back(grow_set(i));
      relocate_sets.push_back(relocate_set(i));
      evict_sets.push_back(evict_set(i));
      next_line[grow_set(i)] = 4;
      next_line[relocate_set(i)] = 4;
    end
    footprint = 256 / TAGS < SB_LINES ? 256 / TAGS : SB_LINES - 1;
    for (int r = 0; r < TAGS; r++) evict_tags.push_back(8 + r);

    phase($sformatf("hit residents in sets %0d to %0d", hit_set(0), hit_set(HIT_SETS - 1)));
    allocate(lines(0, 11), '{1, 2}, hit_sets);

    phase("grow and relocate residents");
    allocate(lines(0, 3), '{3}, grow_sets);
    allocate(lines(0, 3), '{4}, relocate_sets);
    allocate(lines(0, 0), '{5}, relocate_sets);

    phase($sformatf("%0d residents of %0d lines in each evict set", TAGS, footprint));
    allocate(lines(0, footprint - 1), evict_tags, evict_sets);

    // Dirty line 2 of every neighbor that a block miss evicts in half of the evict sets
    for (int i = 1; i < 8; i += 2)
      for (int r = 1; r < TAGS; r += 2)
        void'(env.write(env.addr_of(8 + r, evict_set(i), 2), 254, 16'h0, rng.line(), '1));
    env.set_default_fp(lines(0, 15));

    phase("layouts against the model");
    all_sets = {grow_sets, relocate_sets, evict_sets};
    compare_sets(all_sets);
  endtask

  // One block miss, then the hits and the requests to its own set, back to back
  task round(trace_kind_e kind, int style, int index);
    int set;
    int tag;
    int line;
    int other_tag;
    int other_line;
    int from;
    int bm_order;
    int order;
    int hits_before;
    int first_follower;
    int first;
    int gap;
    bit traced;
    int order_list[$];
    bit [47:0] addr;
    bit [47:0] hit_addrs[$];
    bit [47:0] own_addr;
    bit [63:0] strb;
    bit [63:0] own_strb;
    longint value;
    longint round_worst;
    trace_t record;
    string style_name;
    string case_name;

    case (kind)
      TRACE_BM_GROW: begin
        set = grow_set(index);
        tag = 3;
        line = next_line[set]++;
        other_tag = 3;
        other_line = 2;
      end
      TRACE_BM_RELOCATE: begin
        set = relocate_set(index);
        tag = 4;
        line = next_line[set]++;
        other_tag = 5;
        other_line = 0;
      end
      default: begin
        set = evict_set(index);
        tag = 8 + 2 * (index / 8);
        line = footprint;
        other_tag = tag + 2;
        other_line = 1;
      end
    endcase
    style_name = style == 0 ? "read" : style == 1 ? "partial write" : "full write";
    case_name  = kind == TRACE_BM_GROW ? "grow" : kind == TRACE_BM_RELOCATE ? "relocate" : "evict";

    // Shuffle the hit sets, with a set of the same tag bank first in every other round
    for (int i = 0; i < HIT_SETS; i++) order_list.push_back(i);
    order_list.shuffle();
    if (rounds % 2 == 0) begin
      first = bank_of(set) + 8 * (rounds / 2 % 2);
      foreach (order_list[i])
      if (order_list[i] == first) begin
        order_list[i] = order_list[0];
        order_list[0] = first;
      end
    end

    // Send the block miss alone, so that it takes the next place in the order
    hits_before = model_hits();
    from = env.sb.entries.size();
    addr = env.addr_of(tag, set, line);
    strb = style == 1 ? partial_strobes() : '1;
    if (style == 0) void'(env.read(addr, 250, env.fresh_hint()));
    else void'(env.write(addr, 250, env.fresh_hint(), rng.line(), strb));
    env.wait_accepted(from + 1);
    bm_order = from;

    // Queue one hit per hit set, with two reads of its own set in between
    foreach (order_list[i]) begin
      addr = env.addr_of(1 + i % 2, hit_set(order_list[i]), (rounds + i) % 12);
      hit_addrs.push_back(addr);
      void'(env.read(addr, (rounds * HITS_PER_ROUND + i) % 128, env.fresh_hint()));
      if (i == 2) void'(env.read(env.addr_of(tag, set, 1), 200, env.fresh_hint()));
      if (i == 10) void'(env.read(env.addr_of(tag, set, line), 202, env.fresh_hint()));
    end

    // Hold the write to its own set back until the first hits are in, because AW would
    // otherwise win the alternation right behind the block miss
    own_addr = env.addr_of(other_tag, set, other_line);
    own_strb = rng.chance(50) ? '1 : partial_strobes();
    fork
      begin
        env.wait_accepted(from + 9);
        void'(env.write(own_addr, 201, env.fresh_hint(), rng.line(), own_strb));
      end
    join_none
    env.wait_accepted(from + 1 + HITS_PER_ROUND + OWN_REQUESTS);
    env.wait_idle();

    // Measure every hit to another set
    round_worst = 0;
    first_follower = -1;
    foreach (hit_addrs[i]) begin
      order = order_of(hit_addrs[i], from + 1);
      check(order > 0, $sformatf("hit to %h not found in the acceptance order", hit_addrs[i]));
      if (order <= 0) continue;
      if (first_follower < 0 || order < first_follower) first_follower = order;
      value = latency(order);
      measured++;
      if (value > round_worst) round_worst = value;
      if (value > hit_bound()) late++;
      if (bank_of(env.sb.set_of(hit_addrs[i])) == bank_of(set)) begin
        if (value > worst_same_bank) worst_same_bank = value;
      end else if (value > worst_other_bank) worst_other_bank = value;
    end
    gap = first_follower == bm_order + 1 ?
        int'(env.sb.entries[first_follower].accept_cycle - env.sb.entries[bm_order].accept_cycle) : -1;
    if (gap == 1) adjacent++;

    // Check the case of the decision and that every request behind it was a hit
    traced = trace_at(bm_order, record);
    check(traced && record.kind == kind && int'(record.set) == set, $sformatf(
          "round %0d: order %0d on set %0d traced %s, expected kind %0d",
          rounds,
          bm_order,
          set,
          traced ? env.sb.trace_text(
              record
          ) : "nothing",
          kind
          ));
    check(model_hits() - hits_before == HITS_PER_ROUND + OWN_REQUESTS, $sformatf(
          "round %0d: %0d of the %0d requests behind the block miss were hits",
          rounds,
          model_hits() - hits_before,
          HITS_PER_ROUND + OWN_REQUESTS
          ));
    $display(
        "[%0d] round %0d: %s %s on set %0d line %0d (order %0d), first hit %0d cycles later, worst hit %0d cycles",
        env.cycle, rounds, case_name, style_name, set, line, bm_order, gap, round_worst);
    rounds++;
  endtask

  // Send one read to each hit set with nothing ahead of it and return the worst latency
  task control_run(output longint worst);
    int from;
    bit [47:0] addrs[$];
    from  = env.sb.entries.size();
    worst = 0;
    for (int i = 0; i < HIT_SETS; i++) begin
      addrs.push_back(env.addr_of(1 + i % 2, hit_set(i), 11 - i % 12));
      void'(env.read(addrs[i], i, env.fresh_hint()));
    end
    env.wait_idle();
    foreach (addrs[i])
      if (latency(order_of(addrs[i], from)) > worst) worst = latency(order_of(addrs[i], from));
  endtask

  task body();
    trace_kind_e kinds[3] = '{TRACE_BM_GROW, TRACE_BM_RELOCATE, TRACE_BM_EVICT};
    int count[trace_kind_e];
    longint control;
    longint worst;

    pick_window(64);
    env.near_mem.read_jitter = 0;
    prepare();

    phase("hits to every hit set with no block miss ahead");
    control_run(control);
    $display("[%0d] worst hit latency %0d cycles (target %0d)", env.cycle, control, hit_bound());
    check(control <= hit_bound(), $sformatf(
          "hits with no block miss ahead take %0d cycles, over the target of %0d",
          control,
          hit_bound()
          ));

    phase($sformatf(
          "%0d block misses with %0d hits to other sets right behind each",
          3 * ROUNDS_PER_CASE,
          HITS_PER_ROUND
          ));
    for (int i = 0; i < ROUNDS_PER_CASE; i++)
      foreach (kinds[k]) begin
        round(kinds[k], (i + k) % 3, count[kinds[k]]);
        count[kinds[k]]++;
      end

    worst = worst_same_bank > worst_other_bank ? worst_same_bank : worst_other_bank;
    phase($sformatf(
          "highest hit latency %0d cycles in the same tag bank, %0d in other banks (target %0d)",
          worst_same_bank,
          worst_other_bank,
          hit_bound()
          ));
    $display(
        "[%0d] %0d of %0d hits over the target, first hit right behind the miss in %0d of %0d rounds",
        env.cycle, late, measured, adjacent, rounds);
    check(measured == rounds * HITS_PER_ROUND, $sformatf(
          "%0d hit latencies measured, expected %0d", measured, rounds * HITS_PER_ROUND));
    check(adjacent * 2 >= rounds, $sformatf(
          "first hit accepted in the cycle after the block miss in only %0d of %0d rounds",
          adjacent,
          rounds
          ));
    check(late == 0, $sformatf(
          "%0d of %0d hits to other sets over near latency + 8 (worst %0d cycles, target %0d)",
          late,
          measured,
          worst,
          hit_bound()
          ));
  endtask

endclass

// Flush and invalidate walks while reads and writes stream in and out of the range
class tb_maint_overlap_test extends tb_overlap_test;

  bit streaming;
  int in_range_tags[$];
  int in_range_sets[$];

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function bit measured_hit(tb_entry entry);
    int set;
    int tag;
    int line;
    set  = env.sb.set_of(entry.addr);
    tag  = env.tag_of(entry.addr);
    line = env.sb.line_of(entry.addr);
    return entry.kind == ENTRY_READ && tag == 1 && line < 4 && set >= window && set < window + 8;
  endfunction

  // Stream requests until the walk ends. Reads of tag 1 lines 0 to 3 are the measured hits,
  // and no write ever touches those lines.
  task stream();
    int pick;
    int id;
    bit [47:0] addr;
    bit [63:0] strb;
    while (streaming) begin
      while (env.master.read_queue.size() + env.master.write_queue.size() >= 8 && streaming)
      @(posedge env.slice_vif.clk);
      if (!streaming) break;
      pick = int'(rng.range(0, 9));
      strb = rng.chance(50) ? '1 : partial_strobes();
      if (pick < 5) begin
        void'(fast_read(1, window + int'(rng.range(0, 7)), int'(rng.range(0, 3))));
      end else if (pick < 7) begin
        addr = env.addr_of(1, window + int'(rng.range(0, 7)), int'(rng.range(4, 7)));
        id   = int'(rng.range(128, 159));
        void'(env.write(addr, id, env.fresh_hint(), rng.line(), strb));
      end else begin
        addr = env.addr_of(
            in_range_tags[rng.range(
                0, in_range_tags.size()-1
            )],
            in_range_sets[rng.range(
                0, in_range_sets.size()-1
            )],
            int'(rng.range(
                0, 7))
        );
        id = int'(rng.range(192, 223));
        if (rng.chance(50)) void'(env.read(addr, id, env.fresh_hint()));
        else void'(env.write(addr, id, env.fresh_hint(), rng.line(), strb));
      end
    end
  endtask

  // Run one walk under traffic, then check its victims and report the hit latency
  task walk(string label, bit flush, bit [47:0] lo, bit [47:0] hi, int expected_victims);
    int from;
    int first_trace;
    int steps;
    int victims;
    int outside;
    int during;
    int count;
    longint worst;
    longint total;
    longint value;
    longint done_cycle;
    bit [47:0] base;
    trace_t record;

    phase(label);
    env.set_maint_range(lo, hi);
    from = env.sb.entries.size();
    first_trace = env.sb.trace_log.size();
    streaming = 1'b1;
    fork
      stream();
      begin
        env.wait_cycles(20);
        env.reg_write(12'h030, flush ? 32'h1 : 32'h2);
        env.wait_maint_done(SETS * 40 + 60000);
        done_cycle = env.cycle;
        streaming  = 1'b0;
      end
    join
    env.wait_idle();

    // Count the steps and check every victim against the range
    steps   = 0;
    victims = 0;
    outside = 0;
    for (int i = first_trace; i < env.sb.trace_log.size(); i++) begin
      record = trace_t'(env.sb.trace_log[i]);
      if (record.kind != TRACE_MAINT) continue;
      steps++;
      for (int v = 0; v < TAGS; v++) begin
        if (!record.evict_mask[v]) continue;
        victims++;
        base = env.base_of(int'(record.evict_tag[v]), int'(record.set));
        if (base < lo || base > hi) outside++;
      end
    end
    during = 0;
    for (int i = from; i < env.sb.entries.size(); i++)
      if (env.sb.entries[i].accept_cycle < done_cycle) during++;
    $display("[%0d] %0d steps evicted %0d residents, %0d requests accepted during the walk",
             env.cycle, steps, victims, during);
    check(steps == SETS, $sformatf("%s: %0d steps traced, expected %0d", label, steps, SETS));
    check(victims == expected_victims, $sformatf(
          "%s: %0d residents evicted, expected %0d", label, victims, expected_victims));
    check(outside == 0, $sformatf("%s: %0d evicted residents outside the range", label, outside));
    check(during > 0, $sformatf("%s: no request accepted during the walk", label));

    // Report the latency of the hits outside the range, which is not a target
    count = 0;
    worst = 0;
    total = 0;
    for (int i = from; i < env.sb.entries.size(); i++) begin
      if (!measured_hit(env.sb.entries[i]) || env.sb.entries[i].accept_cycle >= done_cycle)
        continue;
      value = latency(i);
      count++;
      total += value;
      if (value > worst) worst = value;
    end
    check(count > 0, $sformatf("%s: no hit outside the range during the walk", label));
    $display(
        "[%0d] %0d hits outside the range during the walk, mean %0.1f max %0d cycles (near latency + 8 is %0d)",
        env.cycle, count, count == 0 ? 0.0 : real'(total) / real'(count), worst, hit_bound());
  endtask

  task body();
    int sets[$];
    bit [47:0] addr;
    bit [47:0] lo;
    bit [47:0] hi;

    pick_window(8);
    for (int i = 0; i < 8; i++) sets.push_back(window + i);

    // Fill eight sets with four 8-line residents, with lines 4 and 5 dirty
    phase($sformatf("residents of tags 1 to 4 in sets %0d to %0d", window, window + 7));
    allocate(lines(0, 7), '{1, 2, 3, 4}, sets);
    foreach (sets[s])
      for (int tag = 1; tag <= 4; tag++) begin
        void'(env.write(env.addr_of(tag, sets[s], 4), 254, env.fresh_hint(), rng.line(), '1));
        addr = env.addr_of(tag, sets[s], 5);
        void'(env.write(addr, 254, env.fresh_hint(), rng.line(), partial_strobes()));
      end
    compare_sets(sets);

    // Invalidate tag 2 in four sets
    in_range_tags = '{2};
    in_range_sets = '{window + 2, window + 3, window + 4, window + 5};
    lo = env.base_of(2, window + 2);
    hi = env.base_of(2, window + 5);
    walk("invalidate of tag 2 in four sets", 1'b0, lo, hi, 4);
    compare_sets(sets);

    // Flush tag 3 from the second set up and tag 4 up to the fourth set
    lo = env.base_of(3, window + 1);
    hi = env.base_of(4, window + 3);
    in_range_tags = '{3, 4};
    in_range_sets = '{window + 1, window + 2, window + 3};
    walk("flush of tags 3 and 4 over a range across both", 1'b1, lo, hi, 11);
    compare_sets(sets);
  endtask

endclass

// Random block misses, super-block misses, hits, walks and markers over few sets
class tb_decision_overlap_test extends tb_overlap_test;

  int ops = 3000;
  int walk_victims;
  tb_traffic traffic;
  tb_marker_stream markers;

  function new(string name, tb_env env);
    int value;
    tb_rng marker_rng;
    super.new(name, env);
    if ($value$plusargs("ops=%d", value)) ops = value;
    traffic = new(env, rng);
    marker_rng = new(longint'(env.seed) * 4 + 91);
    markers = new(env, marker_rng);
  endfunction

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

  // Write a random marker now and then. Most footprint changes set a run of nearly 256 / TAGS
  // lines, because only rows close to full make block misses evict a neighbor.
  task write_markers();
    int share;
    share = 256 / TAGS < SB_LINES ? 256 / TAGS : SB_LINES;
    while (!markers.stop) begin
      env.wait_cycles(int'(rng.range(200, 600)));
      if (markers.stop) break;
      case (rng.range(
          0, 5
      ))
        0: env.set_policy(int'(rng.range(0, 2)));
        1: env.set_thresh(int'(rng.range(0, SB_LINES)), int'(rng.range(0, SB_LINES)), 0);
        2: env.set_default_fp(markers.random_footprint());
        default: env.set_default_fp(lines(0, share - 2 - int'(rng.range(0, 3))));
      endcase
    end
  endtask

  function bit [47:0] random_base();
    int tag;
    int set;
    tag = traffic.tags[rng.range(0, traffic.tags.size()-1)];
    set = traffic.sets[rng.range(0, traffic.sets.size()-1)];
    return env.base_of(tag, set);
  endfunction

  // Flush or invalidate the range between two random super-blocks of the traffic
  task maintain();
    bit [47:0] first;
    bit [47:0] second;
    bit flush;
    first  = random_base();
    second = random_base();
    flush  = rng.chance(60);
    if (first > second) {first, second} = {second, first};
    $display("[%0d] %s from %h to %h", env.cycle, flush ? "flush" : "invalidate", first, second);
    env.set_maint_range(first, second);
    env.reg_write(12'h030, flush ? 32'h1 : 32'h2);
    env.wait_maint_done(SETS * 40 + 60000);
  endtask

  // Count the requests accepted right behind a decision or an evicting step
  function void count_overlap(output int same, output int other);
    trace_t record;
    tb_entry next;
    int order;
    same  = 0;
    other = 0;
    foreach (env.sb.trace_log[i]) begin
      record = trace_t'(env.sb.trace_log[i]);
      order  = int'(record.order) + (record.kind == TRACE_MAINT ? 0 : 1);
      if (record.kind == TRACE_MAINT && record.evict_mask == 0) continue;
      if (record.kind == TRACE_MAINT) walk_victims++;
      if (order >= env.sb.entries.size()) continue;
      next = env.sb.entries[order];
      if (next.kind != ENTRY_READ && next.kind != ENTRY_WRITE) continue;
      if (env.sb.set_of(next.addr) == int'(record.set)) same++;
      else other++;
    end
  endfunction

  task body();
    int phases;
    int same;
    int other;

    // Use two sets of one tag bank and two of others
    pick_window(16);
    traffic.sets = '{window, window + 8, window + 1, window + 3};
    for (int t = 0; t < TAGS + 4; t++) traffic.tags.push_back(t * 3 + 1);
    for (int h = 0; h < 8; h++) traffic.hints.push_back(16'(rng.next32()));
    traffic.gap_percent = 5;

    // Give half the requests a hint of their own, so that their misses take the default
    // footprint rather than a short history vector
    traffic.random_hint_percent = 50;
    shuffle_latency();
    env.set_default_fp(lines(0, (256 / TAGS < SB_LINES ? 256 / TAGS : SB_LINES) - 2));

    phases = 4;
    phase($sformatf("%0d requests in %0d phases, each with a walk", ops, phases));
    fork
      write_markers();
      begin
        for (int p = 0; p < phases; p++) begin
          fork
            traffic.run(ops / phases);
            begin
              env.wait_cycles(int'(rng.range(200, 1500)));
              maintain();
            end
          join
          $display("[%0d] phase %0d done, %0d requests issued", env.cycle, p, traffic.issued);
          shuffle_latency();
          phase("tag dump after drain");
          compare_sets(traffic.sets);
        end
        markers.stop = 1'b1;
      end
    join

    count_overlap(same, other);
    phase($sformatf(
          "decisions traced: %0d super-block misses, %0d grow, %0d relocate, %0d evict, %0d maintenance steps with victims",
          ksb.kinds[TRACE_SB_MISS],
          ksb.kinds[TRACE_BM_GROW],
          ksb.kinds[TRACE_BM_RELOCATE],
          ksb.kinds[TRACE_BM_EVICT],
          walk_victims
          ));
    $display("[%0d] requests right behind a decision: %0d to its own set, %0d to another set",
             env.cycle, same, other);
    check(ksb.kinds[TRACE_MAINT] == phases * SETS, $sformatf(
          "%0d maintenance steps traced in %0d walks over %0d sets",
          ksb.kinds[TRACE_MAINT],
          phases,
          SETS
          ));
    check(
        ksb.kinds[TRACE_SB_MISS] != 0 && ksb.kinds[TRACE_BM_GROW] != 0 &&
              ksb.kinds[TRACE_BM_RELOCATE] != 0 && ksb.kinds[TRACE_BM_EVICT] != 0,
        "a decision kind was never traced");
    check(walk_victims != 0, "no maintenance step evicted a resident");
    check(same != 0 && other != 0, $sformatf(
          "requests right behind decisions: %0d to the own set, %0d to other sets", same, other));
  endtask

endclass
