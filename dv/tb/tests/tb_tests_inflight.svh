// Structural decisions in flight together

class tb_inflight_test extends tb_overlap_test;

  tb_stage4_scoreboard ssb;

  // Super-block whose held fill keeps the hold queue full
  int filler_tag = 600;
  bit [47:0] filler_lines[$];
  int filler_orders[$];

  // Requests of the current round by the decision they follow
  int group_orders[string][$];
  bit [47:0] group_addrs[string][$];
  int next_id;

  function new(string name, tb_env env);
    super.new(name, env);
    ssb = new(env.up_vif, env.apb_vif, env.slice_vif, env.near_mem, env.far_mem);
    ssb.keep_traces = 1'b1;
    env.sb = ssb;
    ksb = ssb;
  endfunction

  function bit is_block_miss(trace_kind_e kind);
    return kind inside {TRACE_BM_GROW, TRACE_BM_RELOCATE, TRACE_BM_EVICT};
  endfunction

  // Cycle at which the decision of an order was traced, or -1
  function longint traced_cycle(int order);
    foreach (ssb.traced[i])
    if (int'(ssb.traced[i].order) == order && ssb.traced[i].kind != TRACE_MAINT)
      return ssb.traced_cycle[i];
    return -1;
  endfunction

  // Check the kind and set of the decision at an order
  function void expect_decision(string label, int order, int set, bit block);
    trace_t record;
    bit found;
    found = order >= 0 && trace_at(order, record);
    check(found && int'(record.set) == set && (block ? is_block_miss(record.kind
          ) : record.kind == TRACE_SB_MISS), $sformatf(
          "%s: order %0d traced %s, expected a %s in set %0d",
          label,
          order,
          found ? env.sb.trace_text(
              record
          ) : "nothing",
          block ? "block miss" : "super-block miss",
          set
          ));
  endfunction

  // Number of decisions from an order on that have been traced
  function int traced_from(int order, int count);
    int traced;
    traced = 0;
    for (int i = 0; i < count; i++) if (traced_cycle(order + i) >= 0) traced++;
    return traced;
  endfunction

  // Wait until nothing has been accepted for a number of cycles
  task wait_quiet(int cycles);
    int seen;
    int quiet;
    seen  = env.sb.entries.size();
    quiet = 0;
    while (quiet < cycles) begin
      @(posedge env.slice_vif.clk);
      if (env.sb.entries.size() != seen) begin
        seen  = env.sb.entries.size();
        quiet = 0;
      end else quiet++;
    end
  endtask

  // Wait for the trace of an order, with a limit in cycles
  task wait_traced(int order, int limit, output bit found);
    longint start;
    start = env.cycle;
    while (traced_cycle(
        order
    ) < 0 && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
    found = traced_cycle(order) >= 0;
  endtask

  // Wait until every request of a group is answered, with a limit in cycles
  task wait_group(string group, int limit, output bit done);
    longint start;
    start = env.cycle;
    done  = 1'b0;
    while (!done && env.cycle - start < longint'(limit)) begin
      done = 1'b1;
      foreach (group_orders[group][i])
      if (group_orders[group][i] < 0 || !env.sb.entries[group_orders[group][i]].done) done = 1'b0;
      if (!done) @(posedge env.slice_vif.clk);
    end
  endtask

  function int open_in_group(string group);
    int count;
    count = 0;
    foreach (group_orders[group][i])
    if (group_orders[group][i] < 0 || !env.sb.entries[group_orders[group][i]].done) count++;
    return count;
  endfunction

  // Queue a request that belongs to a group, on an ID of its own
  function void queue_request(string group, int tag, int set, int line, int style);
    bit [47:0] addr;
    addr = env.addr_of(tag, set, line);
    next_id = (next_id + 1) % 128;
    if (style == 0) void'(env.read(addr, next_id, spare_hint()));
    else if (style == 1) void'(env.write(addr, next_id, spare_hint(), rng.line(), '1));
    else void'(env.write(addr, next_id, spare_hint(), rng.line(), partial_strobes()));
    group_addrs[group].push_back(addr);
  endfunction

  // Find the order of every queued request of the round, once all are accepted
  function void resolve_groups(int from);
    int used  [int];
    int order;
    foreach (group_addrs[group]) begin
      group_orders[group] = {};
      foreach (group_addrs[group][i]) begin
        order = -1;
        for (int k = from; k < env.sb.entries.size() && order < 0; k++)
        if ((env.sb.entries[k].kind == ENTRY_READ || env.sb.entries[k].kind == ENTRY_WRITE) &&
            env.sb.entries[k].addr == group_addrs[group][i] && !used.exists(
                k
            ))
          order = k;
        if (order >= 0) used[order] = 1;
        group_orders[group].push_back(order);
      end
    end
  endfunction

  function void clear_groups();
    group_orders.delete();
    group_addrs.delete();
  endfunction

  function int queued_count();
    int count;
    count = 0;
    foreach (group_addrs[group]) count += group_addrs[group].size();
    return count;
  endfunction

  // Fill the hold queue behind a read miss whose far reads are held: a partial write to
  // each of its lines and then a read of that line. A read of a fetched line with no write
  // ahead of it attaches outside the hold queue, so it would not count. A decision behind
  // them then waits to hand its held request until the filler is released.
  task fill_hold_queue(int set);
    int from;
    int open;
    int count;
    filler_lines.delete();
    filler_orders.delete();
    env.set_default_fp(lines(0, 15));
    for (int l = 0; l < 16; l++) begin
      filler_lines.push_back(env.addr_of(filler_tag, set, l));
      env.far_mem.hold_read(filler_lines[l]);
    end
    from  = env.sb.entries.size();
    count = 1 + HOLD_ENTRIES;
    void'(env.read(filler_lines[0], 160, spare_hint()));
    env.wait_accepted(from + 1);
    for (int k = 0; k < HOLD_ENTRIES / 2; k++)
      void'(env.write(filler_lines[1+k%15], 161 + k, spare_hint(), rng.line(), partial_strobes()));
    env.wait_accepted(from + 1 + HOLD_ENTRIES / 2);
    for (int k = 0; k < HOLD_ENTRIES / 2; k++)
      void'(env.read(filler_lines[1+k%15], 161 + k, spare_hint()));
    env.wait_accepted(from + count);
    for (int k = 0; k < count; k++) filler_orders.push_back(from + k);
    env.wait_cycles(30);

    // Check that nothing was answered. Partial writes are acknowledged only once their line
    // is in the slice, and the reads need the held fill.
    open = 0;
    foreach (filler_orders[i]) if (!env.sb.entries[filler_orders[i]].done) open++;
    $display("[%0d] hold queue filler: %0d requests to set %0d open", env.cycle, open, set);
    check(open == count, $sformatf(
          "%0d of %0d filler requests answered while their fill is held", count - open, count));
    filler_tag++;
  endtask

  function void release_filler();
    foreach (filler_lines[i]) env.far_mem.release_read(filler_lines[i]);
  endfunction

  function void hold_lines(int tag, int set, bit [63:0] mask);
    for (int l = 0; l < SB_LINES; l++) if (mask[l]) env.far_mem.hold_read(env.addr_of(tag, set, l));
  endfunction

  function void release_lines(int tag, int set);
    for (int l = 0; l < SB_LINES; l++) env.far_mem.release_read(env.addr_of(tag, set, l));
  endfunction

  // Fill a row with TAGS residents and no free slot, each with line 1 dirty
  task fill_row(int set, int first_tag);
    int share;
    int tags  [$];
    int sets  [$];
    share = 256 / TAGS < SB_LINES ? 256 / TAGS : SB_LINES;
    for (int t = 0; t < TAGS; t++) tags.push_back(first_tag + t);
    sets.push_back(set);
    allocate(lines(0, share - 1), tags, sets);
    for (int t = 0; t < TAGS; t++)
      void'(env.write(env.addr_of(first_tag + t, set, 1), 254, spare_hint(), rng.line(), '1));
    env.wait_idle();
  endtask

  // A resident of 15 lines with line 8 absent and dirty lines above it, so that a read of
  // line 8 is a block miss that shifts them
  task block_miss_layout(int set, int tag, bit neighbor);
    int sets[$];
    sets.push_back(set);
    allocate(lines(0, 15) & ~(64'h1 << 8), '{tag}, sets);
    if (neighbor) allocate(lines(0, 3), '{tag + 1}, sets);
    void'(env.write(env.addr_of(tag, set, 10), 254, spare_hint(), rng.line(), '1));
    void'(env.write(env.addr_of(tag, set, 12), 254, spare_hint(), rng.line(), partial_strobes()));
    if (neighbor) void'(env.write(env.addr_of(tag + 1, set, 1), 254, spare_hint(), rng.line(), '1));
    env.wait_idle();
  endtask

  // Entry of one tag in the slice's tag dump, checked for its level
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

endclass

// Two placements on different sets back to back, each with attached reads and writes
class tb_two_placements_test extends tb_inflight_test;

  int rounds = 8;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task round(int r);
    int filler_set;
    int x_set;
    int y_set;
    int tag_a;
    int tag_b;
    int from;
    int order_a;
    int order_b;
    int accepted;
    int sets[$];
    bit found;
    bit done;
    bit [47:0] miss_a;
    bit [47:0] miss_b;
    bit [63:0] footprint;

    filler_set = window + r;
    x_set = window + 16 + r;
    y_set = r % 2 == 0 ? window + 32 + r : window + 48 + (r + 3) % 16;
    tag_a = 40 + 2 * r;
    tag_b = 41 + 2 * r;
    footprint = lines(0, 15);
    phase($sformatf(
          "round %0d: placements in sets %0d and %0d, %s victims",
          r,
          x_set,
          y_set,
          pick(
              r % 2 == 0, "the first with dirty", "the second with dirty"
          )
          ));
    if (r % 2 == 0) fill_row(x_set, 200);
    else fill_row(y_set, 200);

    // Hold both fills and fill the hold queue
    hold_lines(tag_a, x_set, footprint);
    hold_lines(tag_b, y_set, footprint);
    fill_hold_queue(filler_set);
    clear_groups();

    // Send both misses back to back, then reads of both footprints
    from   = env.sb.entries.size();
    miss_a = env.addr_of(tag_a, x_set, 0);
    miss_b = env.addr_of(tag_b, y_set, 2);
    if (r % 4 == 3) void'(env.write(miss_a, 1, spare_hint(), rng.line(), '1));
    else void'(env.read(miss_a, 1, spare_hint()));
    void'(env.read(miss_b, 2, spare_hint()));
    next_id = 10;
    for (int k = 0; k < 4; k++) begin
      queue_request("a", tag_a, x_set, 1 + k, 0);
      queue_request("b", tag_b, y_set, 3 + k, 0);
    end

    // Queue the writes once both misses are in, because AW would otherwise win the alternation
    env.wait_accepted(from + 2);
    queue_request("a", tag_a, x_set, 6, 1);
    queue_request("a", tag_a, x_set, 7, 2);
    queue_request("b", tag_b, y_set, 8, 1);
    queue_request("b", tag_b, y_set, 9, 2);
    queue_request("a", tag_a, x_set, 6, 0);
    queue_request("a", tag_a, x_set, 7, 0);
    queue_request("b", tag_b, y_set, 8, 0);
    queue_request("b", tag_b, y_set, 9, 0);
    queue_request("a", tag_a, x_set, 1, 0);

    wait_quiet(200);
    accepted = env.sb.entries.size() - from;
    $display("[%0d] %0d of %0d requests accepted and %0d of 2 misses traced with the filler held",
             env.cycle, accepted, 2 + queued_count(), traced_from(from, 2));
    release_filler();
    env.wait_accepted(from + 2 + queued_count());
    resolve_groups(from);
    order_a = order_of(miss_a, from);
    order_b = order_of(miss_b, from);
    check(order_a >= from && order_b >= from && order_a + order_b == 2 * from + 1, $sformatf(
          "round %0d: misses accepted at orders %0d and %0d, expected %0d and %0d",
          r,
          order_a,
          order_b,
          from,
          from + 1
          ));
    wait_traced(from + 1, 5000, found);
    check(found, $sformatf("round %0d: younger placement not traced after the release", r));

    // Release the fill of B alone. Its requests must finish while the first four reads of A,
    // which only the held fill can answer, stay open.
    release_lines(tag_b, y_set);
    wait_group("b", 4000, done);
    check(done, $sformatf(
          "round %0d: %0d requests of placement B open while only the fill of A is held",
          r,
          open_in_group(
              "b"
          )
          ));
    for (int i = 0; i < 4; i++) begin
      if (group_orders["a"][i] < 0) continue;
      check(!env.sb.entries[group_orders["a"][i]].done, $sformatf(
            "round %0d: read at order %0d of placement A answered with its fill held",
            r,
            group_orders["a"][i]
            ));
    end
    release_lines(tag_a, x_set);
    env.wait_idle();

    expect_decision($sformatf("round %0d placement A", r), order_a, x_set, 1'b0);
    expect_decision($sformatf("round %0d placement B", r), order_b, y_set, 1'b0);
    $display("[%0d] round %0d: misses accepted %0d cycle(s) apart, traced at +%0d and +%0d",
             env.cycle, r, env.sb.entries[from+1].accept_cycle - env.sb.entries[from].accept_cycle,
             traced_cycle(from) - env.sb.entries[from].accept_cycle, traced_cycle(from + 1
             ) - env.sb.entries[from].accept_cycle);
    sets = '{filler_set, x_set, y_set};
    compare_sets(sets);
  endtask

  task body();
    if (!needs_default_lines()) return;
    pick_window(64);
    for (int r = 0; r < rounds; r++) round(r);
  endtask

endclass

// A placement and a block miss of another set in flight together, with requests to each
// set queued behind them
class tb_placement_block_miss_test extends tb_inflight_test;

  int rounds = 8;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task round(int r);
    int filler_set;
    int x_set;
    int z_set;
    int tag_a;
    int tag_s;
    int tag_v;
    int from;
    int order_a;
    int order_c;
    int sets[$];
    bit placement_first;
    bit neighbor;
    bit write_miss;
    bit found;
    bit done;
    bit [47:0] miss_a;
    bit [47:0] miss_c;

    filler_set = window + r;
    x_set = window + 16 + r;
    z_set = r % 2 == 0 ? window + 32 + r : window + 48 + (r + 3) % 16;
    tag_a = 60 + r;
    tag_s = 80;
    tag_v = 90;
    placement_first = r % 2 == 0;
    neighbor = r % 4 >= 2;
    write_miss = r % 4 == 1 || r % 4 == 2;
    phase($sformatf(
          "round %0d: placement in set %0d, block miss %s in set %0d (%s), %s first",
          r,
          x_set,
          pick(
              write_miss, "by a partial write", "by a read"
          ),
          z_set,
          pick(
              neighbor, "relocation", "growth"
          ),
          pick(
              placement_first, "placement", "block miss"
          )
          ));

    // Place a dirty resident beside the placement and build the block-miss layout
    sets = '{x_set};
    allocate(lines(0, 15), '{tag_v}, sets);
    void'(env.write(env.addr_of(tag_v, x_set, 3), 254, spare_hint(), rng.line(), '1));
    block_miss_layout(z_set, tag_s, neighbor);
    env.set_default_fp(lines(0, 15));

    // Hold the placement's fill and the block miss's far read, then fill the hold queue
    hold_lines(tag_a, x_set, lines(0, 15));
    env.far_mem.hold_read(env.addr_of(tag_s, z_set, 8));
    fill_hold_queue(filler_set);
    clear_groups();

    from   = env.sb.entries.size();
    miss_a = env.addr_of(tag_a, x_set, 0);
    miss_c = env.addr_of(tag_s, z_set, 8);
    if (placement_first) void'(env.read(miss_a, 1, spare_hint()));
    if (write_miss) void'(env.write(miss_c, 2, spare_hint(), rng.line(), partial_strobes()));
    else void'(env.read(miss_c, 2, spare_hint()));
    if (!placement_first) void'(env.read(miss_a, 1, spare_hint()));
    next_id = 10;
    queue_request("x", tag_v, x_set, 3, 0);
    queue_request("z", tag_s, z_set, 12, 0);
    queue_request("x", tag_a, x_set, 2, 0);
    queue_request("z", tag_s, z_set, 8, 0);
    queue_request("x", tag_v, x_set, 5, 0);
    queue_request("z", tag_s, z_set, 14, 0);
    if (neighbor) queue_request("z", tag_s + 1, z_set, 1, 0);

    // Queue writes to both sets once the two decisions are in
    env.wait_accepted(from + 2);
    queue_request("x", tag_v, x_set, 4, 1);
    queue_request("z", tag_s, z_set, 13, 2);
    queue_request("z", tag_s, z_set, 10, 1);
    queue_request("x", tag_v, x_set, 4, 0);
    queue_request("z", tag_s, z_set, 13, 0);
    queue_request("z", tag_s, z_set, 10, 0);

    wait_quiet(200);
    $display("[%0d] %0d of %0d requests accepted with the filler held", env.cycle,
             env.sb.entries.size() - from, 2 + queued_count());
    release_filler();
    env.wait_accepted(from + 2 + queued_count());
    resolve_groups(from);
    order_a = order_of(miss_a, from);
    order_c = order_of(miss_c, from);
    check(order_a >= from && order_c >= from && order_a + order_c == 2 * from + 1, $sformatf(
          "round %0d: placement at order %0d and block miss at %0d, expected the first two orders",
          r,
          order_a,
          order_c
          ));
    wait_traced(from + 1, 5000, found);
    check(found, $sformatf("round %0d: second decision not traced after the release", r));

    // Release the block miss alone and expect its set to finish before the placement's fill
    env.far_mem.release_read(miss_c);
    wait_group("z", 4000, done);
    check(done, $sformatf(
          "round %0d: %0d requests of set %0d open while only the placement's fill is held",
          r,
          open_in_group(
              "z"
          ),
          z_set
          ));
    check(!env.sb.entries[order_a].done, $sformatf(
          "round %0d: placement's read answered with its fill held", r));
    release_lines(tag_a, x_set);
    env.wait_idle();

    expect_decision($sformatf("round %0d placement", r), order_a, x_set, 1'b0);
    expect_decision($sformatf("round %0d block miss", r), order_c, z_set, 1'b1);
    $display("[%0d] round %0d: placement traced at +%0d, block miss at +%0d cycles", env.cycle, r,
             traced_cycle(order_a) - env.sb.entries[from].accept_cycle, traced_cycle(order_c
             ) - env.sb.entries[from].accept_cycle);
    sets = '{filler_set, x_set, z_set};
    compare_sets(sets);
  endtask

  task body();
    if (!needs_default_lines()) return;
    pick_window(64);
    for (int r = 0; r < rounds; r++) round(r);
  endtask

endclass

// Decisions handed off while the hold queue, the victim groups or the MSHRs are full
class tb_handoff_full_test extends tb_inflight_test;

  int hit_tag = 30;
  int hit_sets[$];
  int from;
  int order_a;
  int order_b;
  int order_c;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Placement A, block miss C and placement B back to back, then hits to other sets and
  // requests to the three sets
  task send_trio(int x_set, int y_set, int z_set, int tag_a, int tag_b, int tag_s);
    clear_groups();
    from = env.sb.entries.size();
    void'(env.read(env.addr_of(tag_a, x_set, 0), 1, spare_hint()));
    void'(env.read(env.addr_of(tag_s, z_set, 8), 2, spare_hint()));
    void'(env.read(env.addr_of(tag_b, y_set, 4), 3, spare_hint()));
    next_id = 10;
    foreach (hit_sets[i]) begin
      queue_request("hit", hit_tag, hit_sets[i], i % 8, 0);
      if (i == 1) queue_request("x", tag_a, x_set, 3, 0);
      if (i == 3) queue_request("z", tag_s, z_set, 12, 0);
      if (i == 5) queue_request("y", tag_b, y_set, 5, 0);
      if (i == 7) queue_request("z", tag_s, z_set, 8, 0);
    end
    env.wait_accepted(from + 3);
    queue_request("x", tag_a, x_set, 3, 2);
    queue_request("y", tag_b, y_set, 5, 1);
    queue_request("z", tag_s, z_set, 13, 1);
    queue_request("x", tag_a, x_set, 3, 0);
    queue_request("y", tag_b, y_set, 5, 0);
    queue_request("z", tag_s, z_set, 13, 0);
  endtask

  task check_trio(string label, int x_set, int y_set, int z_set, int tag_a, int tag_b, int tag_s);
    int sets[$];
    env.wait_accepted(from + 3 + queued_count());
    env.wait_idle();
    resolve_groups(from);
    order_a = order_of(env.addr_of(tag_a, x_set, 0), from);
    order_c = order_of(env.addr_of(tag_s, z_set, 8), from);
    order_b = order_of(env.addr_of(tag_b, y_set, 4), from);
    check(order_a == from && order_c == from + 1 && order_b == from + 2, $sformatf(
          "%s: decisions at orders %0d, %0d and %0d, expected %0d to %0d",
          label,
          order_a,
          order_c,
          order_b,
          from,
          from + 2
          ));
    expect_decision({label, " placement A"}, order_a, x_set, 1'b0);
    expect_decision({label, " block miss C"}, order_c, z_set, 1'b1);
    expect_decision({label, " placement B"}, order_b, y_set, 1'b0);
    $display("[%0d] %s: traced at +%0d, +%0d and +%0d cycles after A was accepted", env.cycle,
             label, traced_cycle(order_a) - env.sb.entries[from].accept_cycle, traced_cycle(order_c
             ) - env.sb.entries[from].accept_cycle, traced_cycle(order_b
             ) - env.sb.entries[from].accept_cycle);
    sets = '{x_set, y_set, z_set};
    compare_sets(sets);
  endtask

  // Full hold queue: every decision waits to hand its held request
  task hold_queue_phase(int base);
    phase("hold queue full");
    fill_row(base + 1, 200);
    block_miss_layout(base + 3, 80, 1'b0);
    env.set_default_fp(lines(0, 15));
    fill_hold_queue(base);
    send_trio(base + 1, base + 2, base + 3, 50, 51, 80);
    wait_quiet(200);
    $display("[%0d] %0d decisions traced with the hold queue full", env.cycle, traced_from(from, 3
             ));
    release_filler();
    check_trio("hold queue full", base + 1, base + 2, base + 3, 50, 51, 80);
  endtask

  // Full victim groups: 16 evictions of dirty residents whose far writes get no B
  task victim_group_phase(int base);
    int group_sets[$];
    int waiting;
    longint start;
    phase("victim groups full");
    for (int g = 0; g < GROUPS; g++) begin
      group_sets.push_back(base + 4 + g);
      fill_row(base + 4 + g, 210);
    end
    fill_row(base + 1, 200);
    fill_row(base + 2, 220);
    block_miss_layout(base + 3, 82, 1'b1);
    env.set_default_fp(lines(0, 15));
    env.drain();

    env.far_mem.hold_writes = 1'b1;
    foreach (group_sets[g]) void'(env.read(env.addr_of(230, group_sets[g], 0), 4, spare_hint()));
    start = env.cycle;
    while (env.far_mem.writes.size() < GROUPS && env.cycle - start < 20000)
      @(posedge env.slice_vif.clk);
    waiting = env.far_mem.writes.size();
    $display("[%0d] %0d far writes wait for B", env.cycle, waiting);
    check(waiting >= GROUPS, $sformatf(
          "only %0d far writes of %0d dirty evictions waiting for B", waiting, GROUPS));
    send_trio(base + 1, base + 2, base + 3, 52, 53, 82);
    wait_quiet(300);
    $display("[%0d] %0d decisions traced with every far B held", env.cycle, traced_from(from, 3));
    env.far_mem.hold_writes = 1'b0;
    check_trio("victim groups full", base + 1, base + 2, base + 3, 52, 53, 82);
    compare_sets(group_sets);
  endtask

  // Full MSHRs: 16 misses whose far reads are held, released youngest first
  task mshr_phase(int base);
    int miss_sets[$];
    longint start;
    phase("MSHRs full");
    block_miss_layout(base + 3, 84, 1'b0);
    env.set_default_fp(64'h0);
    for (int m = 0; m < MSHRS; m++) begin
      miss_sets.push_back(base + 4 + m);
      env.far_mem.hold_read(env.addr_of(240, base + 4 + m, 0));
      void'(env.read(env.addr_of(240, base + 4 + m, 0), 5, spare_hint()));
    end
    start = env.cycle;
    while (env.far_mem.reads.size() < MSHRS && env.cycle - start < 5000)
      @(posedge env.slice_vif.clk);
    $display("[%0d] %0d far reads held", env.cycle, env.far_mem.reads.size());
    check(env.far_mem.reads.size() >= MSHRS, $sformatf(
          "only %0d of %0d misses issued their far read", env.far_mem.reads.size(), MSHRS));
    send_trio(base + 1, base + 2, base + 3, 54, 55, 84);
    wait_quiet(200);
    $display("[%0d] %0d decisions traced with every MSHR busy", env.cycle, traced_from(from, 3));
    for (int m = MSHRS - 1; m >= 0; m--) begin
      env.far_mem.release_read(env.addr_of(240, miss_sets[m], 0));
      env.wait_cycles(20);
    end
    check_trio("MSHRs full", base + 1, base + 2, base + 3, 54, 55, 84);
    compare_sets(miss_sets);
  endtask

  task body();
    if (!needs_default_lines()) return;
    pick_window(64);

    // Place residents for the hits to other sets
    for (int i = 0; i < 8; i++) hit_sets.push_back(window + 56 + i);
    allocate(lines(0, 11), '{hit_tag}, hit_sets);
    hold_queue_phase(window);
    victim_group_phase(window + 8);
    mshr_phase(window + 32);
  endtask

endclass

// A threshold crossing attached to the older of two placements that share a key
class tb_threshold_older_test extends tb_inflight_test;

  int instances = 4;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // With T1 = 1 and T2 = 2, A allocates and updates the key with line 0, B under the same key
  // fetches only line 0, the crossing on A line 5 updates the key with lines 0 and 5, and D
  // right behind it fetches both and writes line 0 alone again.
  task body();
    bit [15:0] hint;
    int filler_set;
    int x_set;
    int y_set;
    int d_set;
    int c_set;
    int from;
    int order_a;
    int order_b;
    int order_x;
    int order_d;
    int spacer;
    bit by_write;
    bit [47:0] crossing;
    bit [63:0] both;

    if (!needs_default_lines()) return;
    pick_window(64);
    allocate(lines(0, 3), '{30}, '{window + 56});
    env.set_thresh(1, 2, 0);
    both = lines(0, 0) | lines(5, 5);
    for (int j = 0; j < instances; j++) begin
      filler_set = window + j;
      x_set = window + 8 + j;
      y_set = window + 16 + j;
      d_set = window + 24 + j;
      c_set = window + 32 + j;
      by_write = j % 2 == 1;
      spacer = j >= 2 ? 1 : 0;
      hint = reserve_hint();
      phase($sformatf(
            "instance %0d: placements in sets %0d and %0d under hint %h, %s crossing %0d behind",
            j,
            x_set,
            y_set,
            hint,
            pick(
                by_write, "write", "read"
            ),
            1 + spacer
            ));
      hold_lines(400, x_set, lines(0, 15));
      fill_hold_queue(filler_set);

      from = env.sb.entries.size();
      crossing = env.addr_of(400, x_set, 5);
      void'(env.read(env.addr_of(400, x_set, 0), 1, hint));
      void'(env.read(env.addr_of(401, y_set, 0), 2, hint));
      if (spacer != 0) void'(env.read(env.addr_of(30, window + 56, 1), 3, spare_hint()));
      if (by_write) begin
        env.wait_accepted(from + 2 + spacer);
        void'(env.write(crossing, 4, spare_hint(), rng.line(), '1));
        env.wait_accepted(from + 3 + spacer);
      end else begin
        void'(env.read(crossing, 4, spare_hint()));
      end
      void'(env.read(env.addr_of(402, d_set, 0), 5, hint));
      wait_quiet(200);
      release_filler();
      env.wait_accepted(from + 4 + spacer);
      release_lines(400, x_set);
      env.drain();

      order_a = order_of(env.addr_of(400, x_set, 0), from);
      order_b = order_of(env.addr_of(401, y_set, 0), from);
      order_x = order_of(crossing, from);
      order_d = order_of(env.addr_of(402, d_set, 0), from);
      $display("[%0d] orders: A %0d, B %0d, crossing %0d, D %0d", env.cycle, order_a, order_b,
               order_x, order_d);
      check(
          order_a == from && order_b == from + 1 && order_x == from + 2 + spacer &&
                order_d == order_x + 1,
          $sformatf(
          "instance %0d: orders %0d, %0d, %0d and %0d are not the planned ones",
          j,
          order_a,
          order_b,
          order_x,
          order_d
          ));
      expect_decision($sformatf("instance %0d A", j), order_a, x_set, 1'b0);
      expect_decision($sformatf("instance %0d B", j), order_b, y_set, 1'b0);
      expect_decision($sformatf("instance %0d D", j), order_d, d_set, 1'b0);

      // Check the predictor state through the tag dump and a later lookup under the key
      check_footprint($sformatf("instance %0d B", j), y_set, 401, lines(0, 0));
      check_footprint($sformatf("instance %0d D", j), d_set, 402, both);
      check_footprint($sformatf("instance %0d A", j), x_set, 400, lines(0, 15));
      check_level($sformatf("instance %0d A", j), x_set, 400, 2);
      check_level($sformatf("instance %0d B", j), y_set, 401, 1);
      check_level($sformatf("instance %0d D", j), d_set, 402, 1);
      void'(env.read(env.addr_of(403, c_set, 0), 6, hint));
      env.drain();
      check_footprint($sformatf("instance %0d lookup after drain", j), c_set, 403, lines(0, 0));
    end
  endtask

endclass

// Reset while two placements and a block miss are in flight, then a clean run
class tb_reset_inflight_test extends tb_inflight_test;

  tb_traffic traffic;

  function new(string name, tb_env env);
    super.new(name, env);
    traffic = new(env, rng);
  endfunction

  // Placements A and B and block miss C with requests behind them
  task send_decisions(int x_set, int y_set, int z_set, output int first);
    clear_groups();
    first = env.sb.entries.size();
    void'(env.read(env.addr_of(70, x_set, 0), 1, spare_hint()));
    void'(env.read(env.addr_of(71, y_set, 1), 2, spare_hint()));
    void'(env.read(env.addr_of(80, z_set, 8), 3, spare_hint()));
    next_id = 10;
    for (int k = 0; k < 3; k++) begin
      queue_request("x", 70, x_set, 2 + k, 0);
      queue_request("y", 71, y_set, 5 + k, 0);
      queue_request("z", 80, z_set, 12 + k, 0);
    end
    env.wait_accepted(first + 3);
    queue_request("x", 70, x_set, 2, 1);
    queue_request("z", 80, z_set, 13, 2);
    queue_request("x", 70, x_set, 2, 0);
  endtask

  task prepare(int x_set, int z_set);
    fill_row(x_set, 200);
    block_miss_layout(z_set, 80, 1'b0);
    env.set_default_fp(lines(0, 15));
  endtask

  task body();
    int filler_set;
    int x_set;
    int y_set;
    int z_set;
    int first;
    int open;
    int hold;
    int delay;
    int bound;
    int read_order;
    int sets[$];
    bit [47:0] probe;
    bit found;

    if (!needs_default_lines()) return;
    pick_window(64);
    filler_set = window;
    x_set = window + 1;
    y_set = window + 10;
    z_set = window + 3;

    phase("decisions held in flight");
    prepare(x_set, z_set);
    hold_lines(70, x_set, lines(0, 15));
    hold_lines(71, y_set, lines(0, 15));
    env.far_mem.hold_read(env.addr_of(80, z_set, 8));
    fill_hold_queue(filler_set);
    send_decisions(x_set, y_set, z_set, first);
    wait_quiet(100);
    delay = int'(rng.range(0, 40));
    hold  = int'(rng.range(1, 8));
    env.wait_cycles(delay);
    open = env.sb.open_requests;
    phase($sformatf(
          "reset for %0d cycles with %0d requests open, %0d traces since the first decision",
          hold,
          open,
          traced_from(
              first, 3
          )
          ));
    check(open >= HOLD_ENTRIES, $sformatf("only %0d requests open at the reset", open));
    env.apply_reset(hold);

    // Queue a read during reset, which must be the first entry after the array walk
    probe = env.addr_of(72, y_set, 0);
    void'(env.read(probe, 6, spare_hint()));
    env.wait_reset_done();
    env.sb.trace_log.delete();
    env.wait_accepted(1);
    bound = SETS / 8 + 520 + 2;
    $display("[%0d] first read accepted %0d cycles after reset (bound %0d)", env.cycle,
             env.sb.entries[0].accept_cycle - env.reset_release_cycle, bound);
    check(
        env.sb.entries[0].addr == probe &&
              env.sb.entries[0].accept_cycle - env.reset_release_cycle <= longint'(bound),
        "first read after reset not accepted within the array walk bound");
    env.wait_idle();

    // Repeat the decisions on the fresh slice, held in flight and then released
    phase("the same decisions after the reset");
    prepare(x_set, z_set);
    hold_lines(70, x_set, lines(0, 15));
    fill_hold_queue(filler_set);
    send_decisions(x_set, y_set, z_set, first);
    wait_quiet(100);
    release_filler();
    env.wait_accepted(first + 3 + queued_count());
    env.wait_cycles(200);
    release_lines(70, x_set);
    env.wait_idle();
    read_order = order_of(env.addr_of(70, x_set, 0), first);
    expect_decision("placement A", read_order, x_set, 1'b0);
    expect_decision("placement B", order_of(env.addr_of(71, y_set, 1), first), y_set, 1'b0);
    expect_decision("block miss C", order_of(env.addr_of(80, z_set, 8), first), z_set, 1'b1);
    sets = '{filler_set, x_set, y_set, z_set};
    compare_sets(sets);

    phase("random traffic after the reset");
    traffic.sets = '{x_set, y_set, z_set, window + 4};
    for (int t = 0; t < TAGS + 4; t++) traffic.tags.push_back(70 + t);
    for (int h = 0; h < 6; h++) traffic.hints.push_back(16'(rng.next32()));
    traffic.run(1000);
    env.wait_idle();
  endtask

endclass

// Traffic whose read-only super-blocks never turn dirty, so that far read errors armed on
// them are never served from the write-back buffer
class tb_read_only_traffic extends tb_traffic;

  int read_only_tags[$];

  function new(tb_env env, tb_rng rng);
    super.new(env, rng);
  endfunction

  virtual function tb_axi_txn make();
    tb_axi_txn txn;
    int tag;
    txn = super.make();
    tag = env.tag_of(txn.addr);
    foreach (read_only_tags[i]) begin
      if (read_only_tags[i] != tag || !txn.write) continue;
      txn.write = 1'b0;
      txn.data.delete();
      txn.strb.delete();
    end
    return txn;
  endfunction

endclass

// Random decisions over few sets with backpressure on every channel and far read errors
class tb_overlap_random_test extends tb_decision_overlap_test;

  tb_read_only_traffic ro_traffic;
  int error_phases = 2;
  int armed;

  function new(string name, tb_env env);
    int value;
    super.new(name, env);
    ro_traffic = new(env, rng);
    traffic = ro_traffic;
    if (!$value$plusargs("ops=%d", value)) ops = 2400;
  endfunction

  function bit resident(int set, int tag);
    int data0;
    int entry_tag;
    int start;
    int key;
    bit [127:0] state;
    for (int i = 0; plc_ref_dump(set, i, data0, entry_tag, start, key, state) != 0; i++)
    if (entry_tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Arm far read errors on lines of read-only super-blocks that are not resident, on a
  // drained slice, so that the next far read of each line comes from a later decision
  task arm_errors(int count);
    int set;
    int tag;
    bit [47:0] addr;
    env.drain();
    env.sb.feed_all();
    for (int tries = 0; tries < 64 && count > 0; tries++) begin
      set  = traffic.sets[rng.range(0, traffic.sets.size()-1)];
      tag  = ro_traffic.read_only_tags[rng.range(0, ro_traffic.read_only_tags.size()-1)];
      addr = env.addr_of(tag, set, int'(rng.range(0, SB_LINES - 1)));
      if (resident(set, tag) || has_fault(longint'(addr) >> 6)) continue;
      ksb.fail_far_read(addr);
      armed++;
      count--;
    end
  endtask

  function bit has_fault(longint line_addr);
    foreach (env.far_mem.faults[i]) if (env.far_mem.faults[i].line_addr == line_addr) return 1'b1;
    return 1'b0;
  endfunction

  // Read every line whose armed error the traffic did not reach
  task use_errors();
    for (int attempt = 0; attempt < 3 && env.far_mem.armed_faults() != 0; attempt++) begin
      foreach (env.far_mem.faults[i])
      void'(env.read(48'(env.far_mem.faults[i].line_addr << 6), 200, 16'(rng.next32())));
      env.drain();
    end
  endtask

  task body();
    int phases;
    int same;
    int other;

    pick_window(16);
    traffic.sets = '{window, window + 8, window + 1, window + 3};
    for (int t = 0; t < TAGS + 4; t++) traffic.tags.push_back(t * 3 + 1);
    for (int t = 0; t < 4; t++) ro_traffic.read_only_tags.push_back(traffic.tags[2*t+1]);
    for (int h = 0; h < 8; h++) traffic.hints.push_back(16'(rng.next32()));
    traffic.gap_percent = 3;
    traffic.queue_depth = 16;
    traffic.random_hint_percent = 50;
    env.far_mem.fault_oldest_read = 1'b1;

    // Apply random ready on every channel and upstream R and B backpressure
    env.master.rready_percent = 50;
    env.master.bready_percent = 50;
    env.master.skew_percent = 40;
    env.near_mem.ar_ready_percent = 70;
    env.near_mem.aw_ready_percent = 60;
    env.near_mem.w_ready_percent = 70;
    env.far_mem.ar_ready_percent = 60;
    env.far_mem.aw_ready_percent = 70;
    env.far_mem.w_ready_percent = 60;
    shuffle_latency();
    env.set_default_fp(lines(0, (256 / TAGS < SB_LINES ? 256 / TAGS : SB_LINES) - 2));

    phases = 4;
    phase($sformatf(
          "%0d requests in %0d phases, far read errors in the last %0d", ops, phases, error_phases
          ));
    fork
      write_markers();
      begin
        for (int p = 0; p < phases; p++) begin
          if (p >= phases - error_phases) begin
            env.compare_dump = 1'b0;
            arm_errors(4);
            $display("[%0d] %0d far read errors armed so far", env.cycle, armed);
          end
          fork
            traffic.run(ops / phases);
            begin
              env.wait_cycles(int'(rng.range(200, 1500)));
              maintain();
            end
          join
          $display("[%0d] phase %0d done, %0d requests issued", env.cycle, p, traffic.issued);
          shuffle_latency();
          if (env.compare_dump) begin
            phase("tag dump after drain");
            compare_sets(traffic.sets);
          end else begin
            use_errors();
          end
        end
        markers.stop = 1'b1;
      end
    join

    // Check that every armed error was given, decided and repaired
    env.drain();
    env.sb.feed_all();
    $display("[%0d] far read errors: %0d armed, %0d given, %0d repair steps, %0d SLVERR reads",
             env.cycle, armed, env.far_mem.read_errors, ksb.repairs, ksb.slverr_reads);
    check(armed != 0 && env.far_mem.read_errors == longint'(armed), $sformatf(
          "%0d far read errors given of %0d armed", env.far_mem.read_errors, armed));
    check(plc_ref_armed_far_reads() == 0, $sformatf(
          "%0d armed far read errors on lines no decision read", plc_ref_armed_far_reads()));
    check(plc_ref_repairs_pending() == 0, $sformatf(
          "%0d far read errors without a repair step", plc_ref_repairs_pending()));
    check(ksb.repairs != 0, "no repair step traced");
    env.counter_adjust['h13C] = int'(env.far_mem.read_errors);

    count_overlap(same, other);
    phase($sformatf(
          "decisions traced: %0d super-block misses, %0d grow, %0d relocate, %0d evict, %0d repair",
          ksb.kinds[TRACE_SB_MISS],
          ksb.kinds[TRACE_BM_GROW],
          ksb.kinds[TRACE_BM_RELOCATE],
          ksb.kinds[TRACE_BM_EVICT],
          ksb.kinds[TRACE_REPAIR]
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
    check(same != 0 && other != 0, $sformatf(
          "requests right behind decisions: %0d to the own set, %0d to other sets", same, other));
  endtask

endclass

// Block misses over many sets, reported as decisions per 100 cycles
class tb_bm_stream_test extends tb_inflight_test;

  int sets[$];
  int passes = 2;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Send passes of block misses on growing line numbers and return their rate
  task stream(string label, bit full_write, int first_line, output real rate);
    int first_trace;
    int traced;
    longint first_cycle;
    longint last_cycle;
    bit [47:0] addr;
    trace_t record;

    phase($sformatf("%0d block misses by %s, %0d per set", passes * sets.size(), label, passes));
    first_trace = ssb.traced.size();
    for (int p = 0; p < passes; p++)
      foreach (sets[s]) begin
        addr = env.addr_of(9, sets[s], first_line + p);
        if (full_write) void'(env.write(addr, (s + p) % 128, 16'h0, rng.line(), '1));
        else void'(env.read(addr, (s + p) % 128, 16'h0));
      end
    env.wait_idle();

    traced = 0;
    first_cycle = -1;
    last_cycle = -1;
    for (int i = first_trace; i < ssb.traced.size(); i++) begin
      record = ssb.traced[i];
      check(record.kind == TRACE_BM_GROW, $sformatf(
            "stream decision traced %s, expected a growth", env.sb.trace_text(record)));
      traced++;
      if (first_cycle < 0) first_cycle = ssb.traced_cycle[i];
      last_cycle = ssb.traced_cycle[i];
    end
    rate = traced < 2 ? 0.0 : 100.0 * real'(traced - 1) / real'(last_cycle - first_cycle);
    phase($sformatf(
          "%0d block misses by %s decided in %0d cycles, %0.2f per 100 cycles",
          traced,
          label,
          last_cycle - first_cycle,
          rate
          ));
    check(traced == passes * sets.size(), $sformatf(
          "%0d block misses by %s traced, expected %0d", traced, label, passes * sets.size()));
    check(rate >= 1.0, $sformatf("%0.2f block misses by %s per 100 cycles, below 1", rate, label));
  endtask

  task body();
    real read_rate;
    real write_rate;

    if (!needs_default_lines()) return;
    for (int s = 0; s < (SETS < 512 ? SETS : 512); s++) sets.push_back(s);
    phase($sformatf("4-line residents in %0d sets", sets.size()));
    allocate(lines(0, 3), '{9}, sets);
    env.drain();

    // Measure reads, which fetch their line, and full writes, which need no far read
    stream("reads", 1'b0, 4, read_rate);
    stream("full writes", 1'b1, 4 + passes, write_rate);
    phase($sformatf(
          "block misses per 100 cycles: %0.2f by reads, %0.2f by full writes", read_rate, write_rate
          ));
  endtask

endclass
