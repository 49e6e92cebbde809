// Pipeline model counterexamples

class tb_pipe_case_test extends tb_inflight_test;

  // Resident line that stalled near reads go to
  int queue_set;
  int queue_tag = 500;
  int near_depth;

  // Lines whose far reads keep MSHRs busy
  bit [47:0] busy_lines[$];
  int group_tag = 700;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Allocate residents under hints that stay out of the reserved predictor sets
  task allocate_spare(bit [63:0] footprint, int tags[$], int sets[$]);
    env.set_default_fp(footprint);
    foreach (sets[s])
      foreach (tags[t]) void'(env.read(env.addr_of(tags[t], sets[s], 0), 255, spare_hint()));
    env.wait_idle();
  endtask

  // Hint whose line 0 key falls into a given predictor set
  function bit [15:0] hint_in_set(int index);
    bit [15:0] hint;
    do hint = env.fresh_hint(); while (pred_index(hint, 0) != index);
    return hint;
  endfunction

  task wait_answered(int order, int limit, output bit done);
    longint start;
    start = env.cycle;
    while ((env.sb.entries.size() <= order || !env.sb.entries[order].done) &&
           env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
    done = env.sb.entries.size() > order && env.sb.entries[order].done;
  endtask

  // Count the reads the slice takes while the near AR channel is stalled
  task measure_near_depth(int set);
    int first;
    int quiet;
    int seen;
    queue_set = set;
    send_read(queue_tag, queue_set, 0, 10);
    env.drain();
    first = env.sb.entries.size();
    env.near_mem.ar_ready_percent = 0;
    for (int q = 0; q < 24; q++) void'(env.read(env.addr_of(queue_tag, queue_set, 0), 10, 16'h0));
    seen  = 0;
    quiet = 0;
    while (quiet < 30) begin
      @(posedge env.slice_vif.clk);
      if (env.sb.entries.size() - first != seen) quiet = 0;
      else quiet++;
      seen = env.sb.entries.size() - first;
    end
    near_depth = seen;
    env.near_mem.ar_ready_percent = 100;
    env.wait_idle();
    $display("[%0d] %0d reads taken with the near AR channel stalled", env.cycle, near_depth);
    check(near_depth > 4 && near_depth < 24, $sformatf(
          "%0d reads taken with the near AR channel stalled", near_depth));
  endtask

  function void push_queue_reads(int count);
    for (int q = 0; q < count; q++)
      void'(env.read(env.addr_of(queue_tag, queue_set, 0), 10, 16'h0));
  endfunction

  // Keep MSHRs busy with one-line misses whose far reads are held
  task hold_mshrs(int first_set, int count, int tag);
    bit [63:0] footprint;
    longint start;
    int earlier;
    footprint = env.default_fp;
    env.set_default_fp(64'h0);
    earlier = env.far_mem.held_reads();
    for (int m = 0; m < count; m++) begin
      busy_lines.push_back(env.addr_of(tag, first_set + m, 0));
      env.far_mem.hold_read(busy_lines[$]);
      void'(env.read(busy_lines[$], 127, spare_hint()));
    end
    start = env.cycle;
    while (env.far_mem.held_reads() < earlier + count && env.cycle - start < 5000)
      @(posedge env.slice_vif.clk);
    $display("[%0d] %0d far reads held to keep MSHRs busy", env.cycle, env.far_mem.held_reads());
    check(env.far_mem.held_reads() >= earlier + count, $sformatf(
          "only %0d of %0d misses issued their held far read",
          env.far_mem.held_reads() - earlier,
          count
          ));
    env.set_default_fp(footprint);
  endtask

  function void release_mshrs();
    foreach (busy_lines[i]) env.far_mem.release_read(busy_lines[i]);
    busy_lines.delete();
  endfunction

  // Occupy every victim group with a dirty eviction whose far write gets no B. Sets that
  // already took part keep dirty residents, so they only need a new tag. Nothing waits for
  // the slice to drain here, so that MSHRs can be held busy around it.
  task fill_victim_groups(int first_set, bit fresh);
    longint start;
    int earlier;
    int waiting;
    bit [63:0] footprint;
    footprint = env.default_fp;
    if (fresh) for (int g = 0; g < GROUPS; g++) fill_row(first_set + g, 210);
    env.set_default_fp(lines(0, 15));
    env.far_mem.hold_writes = 1'b1;
    earlier = env.far_mem.writes.size();
    for (int g = 0; g < GROUPS; g++)
      void'(env.read(env.addr_of(group_tag, first_set + g, 0), 126, spare_hint()));
    group_tag++;
    start = env.cycle;
    while (env.far_mem.writes.size() < earlier + GROUPS && env.cycle - start < 20000)
      @(posedge env.slice_vif.clk);
    waiting = env.far_mem.writes.size();
    $display("[%0d] %0d far writes wait for B", env.cycle, waiting);
    check(waiting >= earlier + GROUPS, $sformatf(
          "only %0d far writes of %0d dirty evictions waiting for B", waiting - earlier, GROUPS));
    env.set_default_fp(footprint);
  endtask

  // Wait for a number of accepted entries, with a limit in cycles
  task wait_accepted_for(int count, int limit, output bit ok);
    longint start;
    start = env.cycle;
    while (env.sb.entries.size() < count && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
    ok = env.sb.entries.size() >= count;
  endtask

  function bit evicts(trace_t record, int tag);
    for (int i = 0; i < TAGS; i++)
    if (record.evict_mask[i] && int'(record.evict_tag[i]) == tag) return 1'b1;
    return 1'b0;
  endfunction

endclass

// Attached requests of two placements that together would fill the hold queue
class tb_pipe_attach_limit_shared_test extends tb_pipe_case_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    int s_set;
    int t_set;
    int from;
    int accepted;
    int answered;
    int sets[$];
    bit done;

    if (!needs_default_lines()) return;
    pick_window(64);
    s_set = window + 1;
    t_set = window + 2;

    // Dirty rows in both placement sets, so that each placement needs a victim group
    phase("dirty rows and full victim groups");
    fill_row(s_set, 200);
    fill_row(t_set, 220);
    fill_victim_groups(window + 8, 1'b1);

    // Two placements, then 32 reads of their footprints, alternating
    phase("two placements and 32 reads of their footprints");
    env.set_default_fp(lines(0, 15));
    hold_lines(50, s_set, lines(0, 15));
    hold_lines(51, t_set, lines(0, 15));
    clear_groups();
    from = env.sb.entries.size();
    void'(env.read(env.addr_of(50, s_set, 0), 1, spare_hint()));
    void'(env.read(env.addr_of(51, t_set, 0), 2, spare_hint()));
    next_id = 10;
    for (int k = 0; k < 32; k++)
      queue_request(k % 2 == 0 ? "s" : "t", k % 2 == 0 ? 50 : 51, k % 2 == 0 ? s_set : t_set,
                    1 + (k / 2) % 15, 0);
    wait_quiet(300);
    accepted = env.sb.entries.size() - from;
    answered = 0;
    for (int i = from; i < env.sb.entries.size(); i++) if (env.sb.entries[i].done) answered++;
    $display("[%0d] %0d of 34 reads accepted, %0d answered, %0d of 2 placements traced",
             env.cycle, accepted, answered, traced_from(from, 2));
    check(answered == 0, $sformatf("%0d reads answered while their fills are held", answered));

    // Free the victim groups, then the fills
    phase("far B released");
    env.far_mem.hold_writes = 1'b0;
    wait_quiet(300);
    $display("[%0d] %0d of 34 reads accepted, %0d of 2 placements traced with the fills held",
             env.cycle, env.sb.entries.size() - from, traced_from(from, 2));
    release_lines(50, s_set);
    release_lines(51, t_set);
    env.wait_accepted(from + 34);
    resolve_groups(from);
    wait_group("s", 5000, done);
    check(done, $sformatf("%0d reads of set %0d open after the release", open_in_group("s"), s_set
          ));
    wait_group("t", 5000, done);
    check(done, $sformatf("%0d reads of set %0d open after the release", open_in_group("t"), t_set
          ));
    env.wait_idle();
    expect_decision("placement of S1", order_of(env.addr_of(50, s_set, 0), from), s_set, 1'b0);
    expect_decision("placement of S2", order_of(env.addr_of(51, t_set, 0), from), t_set, 1'b0);
    sets = '{s_set, t_set};
    compare_sets(sets);
  endtask

endclass

// Attached read that is decided after its placement's MSHR has retired
class tb_pipe_attacher_after_retire_test extends tb_pipe_case_test;

  int crossings[$] = '{3, 2, 4};

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A placement waits for a victim group while a block miss waits for an MSHR behind it,
  // and hits that cross T2 fill the update queue, so the attached read waits in stage 3
  // for a record until the block miss takes the placement's retired MSHR.
  task round(int r, bit fresh_groups);
    int s_set;
    int u_set;
    int hit_first;
    int from;
    int order_p;
    int order_b;
    int order_x;
    bit done;
    bit [47:0] block_addr;

    s_set = window + 1 + 2 * r;
    u_set = window + 2 + 2 * r;
    hit_first = window + 24 + 8 * r;
    block_addr = env.addr_of(31, u_set, 4);
    phase($sformatf(
          "round %0d: placement in set %0d, block miss in set %0d, %0d crossings",
          r,
          s_set,
          u_set,
          crossings[r]
          ));
    fill_row(s_set, 200);
    allocate_spare(lines(0, 3), '{31}, '{u_set});
    for (int h = 0; h < crossings[r]; h++) allocate_spare(lines(0, 3), '{30}, '{hit_first + h});
    if (fresh_groups) for (int g = 0; g < GROUPS; g++) fill_row(window + 8 + g, 210);

    // Hold all MSHRs but one, then fill the victim groups through the free one
    hold_mshrs(window + 48, MSHRS - 1, 240 + r);
    fill_victim_groups(window + 8, 1'b0);
    env.set_default_fp(lines(0, 1));
    env.far_mem.hold_read(block_addr);

    from = env.sb.entries.size();
    void'(env.read(env.addr_of(50, s_set, 0), 1, spare_hint()));
    void'(env.read(block_addr, 2, spare_hint()));
    for (int h = 0; h < crossings[r]; h++)
      void'(env.read(env.addr_of(30, hit_first + h, 1), 20 + h, spare_hint()));
    void'(env.read(env.addr_of(50, s_set, 1), 9, spare_hint()));
    wait_accepted_for(from + 3 + crossings[r], 300, done);
    wait_quiet(200);
    $display("[%0d] %0d of %0d requests accepted and %0d of 2 decisions traced with the victim groups full",
             env.cycle, env.sb.entries.size() - from, 3 + crossings[r], traced_from(from, 2));

    // Free the victim groups. The attached read must not wait for the block miss's fill.
    env.far_mem.hold_writes = 1'b0;
    env.wait_accepted(from + 3 + crossings[r]);
    order_p = order_of(env.addr_of(50, s_set, 0), from);
    order_b = order_of(block_addr, from);
    order_x = order_of(env.addr_of(50, s_set, 1), from);
    check(order_p == from && order_b == from + 1 && order_x == from + 2 + crossings[r], $sformatf(
          "round %0d: orders %0d, %0d and %0d are not the planned ones", r, order_p, order_b, order_x
          ));
    wait_answered(order_x, 4000, done);
    check(done, $sformatf(
          "round %0d: attached read of line 1 not answered while the block miss's far read is held",
          r
          ));
    check(!env.sb.entries[order_b].done, $sformatf(
          "round %0d: block miss answered with its far read held", r));
    $display("[%0d] round %0d: placement traced at +%0d, block miss at +%0d, attached read done at +%0d",
             env.cycle, r, traced_cycle(order_p) - env.sb.entries[from].accept_cycle,
             traced_cycle(order_b) - env.sb.entries[from].accept_cycle,
             env.sb.entries[order_x].done_cycle - env.sb.entries[from].accept_cycle);
    env.far_mem.release_read(block_addr);
    wait_answered(order_b, 4000, done);
    check(done, $sformatf("round %0d: block miss not answered after its release", r));
    release_mshrs();
    env.wait_idle();
    expect_decision($sformatf("round %0d placement", r), order_p, s_set, 1'b0);
    expect_decision($sformatf("round %0d block miss", r), order_b, u_set, 1'b1);
  endtask

  task body();
    int sets[$];
    if (!needs_default_lines()) return;
    pick_window(64);
    env.set_thresh(1, 2, 0);
    foreach (crossings[r]) round(r, r == 0);
    for (int r = 0; r < crossings.size(); r++) begin
      sets.push_back(window + 1 + 2 * r);
      sets.push_back(window + 2 + 2 * r);
    end
    compare_sets(sets);
  endtask

endclass

// Attached full write still in stage 3 when its placement hands off
class tb_pipe_attacher_merged_test extends tb_pipe_case_test;

  int stall = 200;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    int t_set;
    int s_set;
    int ahead;
    int from;
    int order_s;
    int order_w;
    int read_back;
    int rounds;
    bit late;
    bit done;
    int sets[$];
    bit [47:0] write_addr;

    if (!needs_default_lines()) return;
    pick_window(64);
    t_set = window + 1;
    allocate_spare(lines(0, 3), '{20}, '{t_set});
    measure_near_depth(window + 2);
    rounds = 0;
    for (int a = near_depth - 9; a <= near_depth - 3; a++) begin
      for (int w = 0; w < 2; w++) begin
        s_set = window + 8 + rounds;
        late = w == 1;
        ahead = a < 0 ? 0 : a;
        phase($sformatf(
              "round %0d: %0d stalled reads, miss in set %0d, hit in set %0d, write sent %s the hit",
              rounds,
              ahead,
              s_set,
              t_set,
              pick(
                  late, "after", "with"
              )
              ));
        env.set_default_fp(lines(0, 3));
        write_addr = env.addr_of(60 + rounds, s_set, 1);

        // Stall the near reads, then the miss, the hit and the full write
        env.near_mem.ar_ready_percent = 0;
        from = env.sb.entries.size();
        push_queue_reads(ahead);
        void'(env.read(env.addr_of(60 + rounds, s_set, 0), 1, spare_hint()));
        void'(env.read(env.addr_of(20, t_set, 1), 2, spare_hint()));
        wait_accepted_for(from + ahead + (late ? 2 : 1), stall, done);
        void'(env.write(write_addr, 3, spare_hint(), rng.line(), '1));
        env.wait_cycles(stall);
        env.near_mem.ar_ready_percent = 100;
        env.wait_idle();
        order_s = order_of(env.addr_of(60 + rounds, s_set, 0), from);
        order_w = order_of(write_addr, from);
        $display("[%0d] round %0d: miss at order %0d, write at %0d, miss traced at +%0d", env.cycle,
                 rounds, order_s, order_w, traced_cycle(order_s
                 ) - env.sb.entries[order_s].accept_cycle);
        check(order_w > order_s, $sformatf(
              "round %0d: write accepted at order %0d ahead of its miss at %0d",
              rounds,
              order_w,
              order_s
              ));
        expect_decision($sformatf("round %0d miss", rounds), order_s, s_set, 1'b0);

        // Line 1 must be dirty in the written layout, and its data must survive an eviction
        sets = '{s_set};
        compare_sets(sets);
        check_footprint($sformatf("round %0d", rounds), s_set, 60 + rounds, lines(0, 3));
        env.set_default_fp(lines(0, 0));
        for (int k = 1; k <= TAGS; k++)
          void'(env.read(env.addr_of(60 + rounds + 64 * k, s_set, 0), 4, spare_hint()));
        env.wait_idle();
        read_back = env.sb.entries.size();
        void'(env.read(write_addr, 5, spare_hint()));
        wait_answered(read_back, 4000, done);
        check(done, $sformatf("round %0d: read of line 1 after the eviction not answered", rounds));
        env.drain();
        env.sb.feed_all();
        check(env.sb.entries[read_back].expected_data == env.sb.entries[order_w].wdata, $sformatf(
              "round %0d: model does not return the written line 1 after the eviction", rounds));
        rounds++;
      end
    end
  endtask

endclass

// Predictor lookup behind a queued early update of its own history set
class tb_pipe_lookup_history_test extends tb_pipe_case_test;

  int instances = 3;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // K2 to K5 are written after K1, so K2 is the oldest way of the history set and K1 is out
  // of it. The early update of K1 queued behind the block miss's unfilled record then
  // replaces K2, and the miss under K2 must take the default footprint, not line 0 alone.
  task body();
    bit [15:0] hints[$];
    int index;
    int s_set;
    int t_set;
    int u_set;
    int from;
    int order_m;
    int order_h;
    int spacer;
    int sets[$];
    bit [63:0] footprint;

    if (!needs_default_lines()) return;
    pick_window(64);
    env.set_thresh(1, 2, 0);
    footprint = lines(0, 15);
    for (int j = 0; j < instances; j++) begin
      hints.delete();
      hints.push_back(reserve_hint());
      index = pred_index(hints[0], 0);
      for (int k = 1; k < 5; k++) hints.push_back(hint_in_set(index));
      s_set = window + 1 + j;
      t_set = window + 8 + j;
      u_set = window + 16 + j;
      spacer = j;
      phase($sformatf(
            "instance %0d: history set %0d, R1 in set %0d, miss under K2 in set %0d, %0d between",
            j,
            index,
            s_set,
            t_set,
            spacer
            ));

      // R1 under K1, then residents under K2 to K5 in other sets
      env.set_default_fp(footprint);
      void'(env.read(env.addr_of(20, s_set, 0), 1, hints[0]));
      env.wait_idle();
      for (int k = 1; k < 5; k++) begin
        void'(env.read(env.addr_of(21 + j, window + 24 + 4 * j + k - 1, 0), 1, hints[k]));
        env.wait_idle();
      end
      allocate_spare(lines(0, 3), '{31}, '{u_set});
      env.drain();

      // Keep every MSHR busy, so that the block miss's record stays unfilled
      hold_mshrs(window + 40, MSHRS, 240 + j);
      env.set_default_fp(footprint);
      from = env.sb.entries.size();
      void'(env.read(env.addr_of(31, u_set, 4), 2, spare_hint()));
      void'(env.read(env.addr_of(20, s_set, 1), 3, spare_hint()));
      for (int k = 0; k < spacer; k++)
        void'(env.read(env.addr_of(20, s_set, 0), 4, spare_hint()));
      void'(env.read(env.addr_of(22, t_set, 0), 5, hints[1]));
      env.wait_accepted(from + 3 + spacer);
      wait_quiet(200);
      order_h = order_of(env.addr_of(20, s_set, 1), from);
      order_m = order_of(env.addr_of(22, t_set, 0), from);
      check(order_h == from + 1 && order_m == from + 2 + spacer, $sformatf(
            "instance %0d: crossing at order %0d and miss at %0d are not the planned ones",
            j,
            order_h,
            order_m
            ));
      release_mshrs();
      env.drain();
      expect_decision($sformatf("instance %0d miss under K2", j), order_m, t_set, 1'b0);
      check_footprint($sformatf("instance %0d miss under K2", j), t_set, 22, footprint);
      sets = '{s_set, t_set, u_set};
      compare_sets(sets);
    end
  endtask

endclass

// Predictor lookup behind a placement whose eviction update hits the looked-up history set
class tb_pipe_lookup_victim_test extends tb_pipe_case_test;

  int instances = 4;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // V is the oldest resident of a full row and is written to the history set before KM,
  // K3, K4 and K5, which push KV out and leave KM oldest. The eviction update of V then
  // replaces KM, and the miss under KM right behind must take the default footprint.
  task body();
    bit [15:0] hints[$];
    int share;
    int index;
    int s_set;
    int t_set;
    int from;
    int order_s;
    int order_m;
    int spacer;
    int tags[$];
    int sets[$];
    bit [63:0] footprint;
    trace_t record;

    pick_window(64);
    env.set_thresh(1, 0, 0);
    env.set_policy(0);
    share = 256 / TAGS < SB_LINES ? 256 / TAGS : SB_LINES;
    footprint = lines(0, share - 1);
    for (int j = 0; j < instances; j++) begin
      hints.delete();
      hints.push_back(reserve_hint());
      index = pred_index(hints[0], 0);
      for (int k = 1; k < 5; k++) hints.push_back(hint_in_set(index));
      s_set = window + 1 + j;
      t_set = window + 8 + j;
      spacer = j;
      phase($sformatf(
            "instance %0d: history set %0d, V in set %0d, miss under KM in set %0d, %0d between",
            j,
            index,
            s_set,
            t_set,
            spacer
            ));

      // V first, then the rest of its row, then residents under KM, K3, K4 and K5
      env.set_default_fp(footprint);
      void'(env.read(env.addr_of(40, s_set, 0), 1, hints[0]));
      env.wait_idle();
      tags.delete();
      for (int t = 1; t < TAGS; t++) tags.push_back(40 + t);
      allocate_spare(footprint, tags, '{s_set});
      for (int k = 1; k < 5; k++) begin
        void'(env.read(env.addr_of(60 + j, window + 24 + 4 * j + k - 1, 0), 1, hints[k]));
        env.wait_idle();
      end
      env.drain();

      from = env.sb.entries.size();
      void'(env.read(env.addr_of(70, s_set, 0), 2, spare_hint()));
      for (int k = 0; k < spacer; k++)
        void'(env.read(env.addr_of(60 + j, window + 24 + 4 * j, 0), 3, spare_hint()));
      void'(env.read(env.addr_of(71, t_set, 0), 4, hints[1]));
      env.wait_accepted(from + 2 + spacer);
      env.drain();
      order_s = order_of(env.addr_of(70, s_set, 0), from);
      order_m = order_of(env.addr_of(71, t_set, 0), from);
      check(order_s == from && order_m == from + 1 + spacer, $sformatf(
            "instance %0d: misses at orders %0d and %0d are not the planned ones",
            j,
            order_s,
            order_m
            ));
      check(trace_at(order_s, record) && record.kind == TRACE_SB_MISS && evicts(record, 40),
            $sformatf("instance %0d: miss in set %0d did not evict V", j, s_set));
      expect_decision($sformatf("instance %0d miss under KM", j), order_m, t_set, 1'b0);
      check_footprint($sformatf("instance %0d miss under KM", j), t_set, 71, footprint);
      sets = '{s_set, t_set};
      compare_sets(sets);
    end
  endtask

endclass

// Super-block miss right behind a block miss that waits for an MSHR
class tb_pipe_mshr_order_test extends tb_pipe_case_test;

  int gaps[$] = '{0, 1, 2, 4};

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    int t_set;
    int s_set;
    int from;
    int order_b;
    int order_s;
    bit done;
    bit [47:0] block_addr;
    bit [47:0] miss_addr;

    if (!needs_default_lines()) return;
    pick_window(64);
    foreach (gaps[j]) begin
      t_set = window + 1 + j;
      s_set = window + 8 + j;
      block_addr = env.addr_of(31, t_set, 4);
      miss_addr = env.addr_of(50, s_set, 0);
      phase($sformatf(
            "instance %0d: block miss in set %0d, miss in set %0d %0d cycles later, one MSHR free",
            j,
            t_set,
            s_set,
            gaps[j]
            ));
      allocate_spare(lines(0, 3), '{31}, '{t_set});
      env.drain();
      hold_mshrs(window + 16 + 16 * (j % 2), MSHRS - 1, 240 + j);
      env.set_default_fp(lines(0, 3));

      // The block miss must take the free MSHR and finish while the miss, whose fill is
      // held, waits for it
      hold_lines(50, s_set, lines(0, 3));
      from = env.sb.entries.size();
      void'(env.read(block_addr, 1, spare_hint()));
      env.wait_cycles(gaps[j]);
      void'(env.read(miss_addr, 2, spare_hint()));
      env.wait_accepted(from + 2);
      order_b = order_of(block_addr, from);
      order_s = order_of(miss_addr, from);
      wait_answered(order_b, 1000, done);
      check(done, $sformatf(
            "instance %0d: block miss not answered with one MSHR free and the later miss held", j));
      check(!env.sb.entries[order_s].done, $sformatf(
            "instance %0d: miss answered with its fill held", j));
      $display("[%0d] instance %0d: block miss traced at +%0d and answered at +%0d, %0d far reads held",
               env.cycle, j, traced_cycle(order_b) - env.sb.entries[from].accept_cycle,
               env.sb.entries[order_b].done_cycle - env.sb.entries[from].accept_cycle,
               env.far_mem.held_reads());
      release_lines(50, s_set);
      release_mshrs();
      env.wait_idle();
      expect_decision($sformatf("instance %0d block miss", j), order_b, t_set, 1'b1);
      expect_decision($sformatf("instance %0d miss", j), order_s, s_set, 1'b0);
    end
    env.drain();
  endtask

endclass

// Super-block miss right behind a hit of its victim that waits in stage 4
class tb_pipe_placement_s4_test extends tb_pipe_case_test;

  // Ranks by position. Under MAX_AVG the run of positions 0 to 3, which holds R at
  // position 2, has the largest rank sum (42) of every run of four.
  int rank_at[16] = '{13, 15, 0, 14, 1, 12, 2, 11, 3, 10, 4, 9, 5, 8, 6, 7};
  int stall = 300;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Sixteen 16-line residents in slot order, touched so that they take the ranks above,
  // with R last by a full write of its line 1
  task build_row(int set, int first_tag);
    int tags[$];
    for (int p = 0; p < 16; p++) begin
      tags = '{first_tag + p};
      allocate_spare(lines(0, 15), tags, '{set});
    end
    for (int rank = 15; rank >= 1; rank--)
      for (int p = 0; p < 16; p++)
        if (rank_at[p] == rank) void'(env.read(env.addr_of(first_tag + p, set, 0), 7, spare_hint()));
    env.wait_idle();
    void'(env.write(env.addr_of(first_tag + 2, set, 1), 8, spare_hint(), rng.line(), '1));
    env.drain();
  endtask

  task body();
    int s_set;
    int first_tag;
    int ahead;
    int from;
    int order_h;
    int order_s;
    int waited;
    int rounds;
    int sets[$];
    bit ok;
    longint release_cycle;
    trace_t record;

    if (TAGS != 16 || SB_LINES != 64) begin
      check(1'b0, $sformatf("%s needs TAGS = 16 and SB_LINES = 64", name));
      return;
    end
    pick_window(64);
    env.set_policy(1);
    measure_near_depth(window + 1);
    waited = 0;
    rounds = 0;
    for (int a = near_depth - 7; a <= near_depth; a++) begin
      s_set = window + 8 + rounds;
      first_tag = 100 + 20 * rounds;
      ahead = a < 0 ? 0 : a;
      phase($sformatf(
            "round %0d: %0d stalled reads, then a hit of R and a miss evicting it in set %0d",
            rounds,
            ahead,
            s_set
            ));
      build_row(s_set, first_tag);
      env.set_default_fp(all_lines());

      env.near_mem.ar_ready_percent = 0;
      from = env.sb.entries.size();
      push_queue_reads(ahead);
      void'(env.read(env.addr_of(first_tag + 2, s_set, 1), 4, spare_hint()));
      void'(env.read(env.addr_of(first_tag + 40, s_set, 0), 6, spare_hint()));
      env.wait_cycles(stall);
      release_cycle = env.cycle;
      env.near_mem.ar_ready_percent = 100;
      env.wait_idle();

      order_h = order_of(env.addr_of(first_tag + 2, s_set, 1), from);
      order_s = order_of(env.addr_of(first_tag + 40, s_set, 0), from);
      ok = trace_at(order_s, record) && record.kind == TRACE_SB_MISS;
      for (int p = 0; p < 4; p++) ok &= ok && evicts(record, first_tag + p);
      check(ok, $sformatf(
            "round %0d: miss at order %0d did not evict positions 0 to 3 of set %0d",
            rounds,
            order_s,
            s_set
            ));
      check(order_h >= 0 && order_s == order_h + 1, $sformatf(
            "round %0d: hit at order %0d and miss at %0d not back to back", rounds, order_h, order_s
            ));
      if (traced_cycle(order_s) > release_cycle) waited++;
      $display("[%0d] round %0d: miss traced %0d cycles after the near reads were released",
               env.cycle, rounds, traced_cycle(order_s) - release_cycle);
      sets = '{s_set};
      compare_sets(sets);
      rounds++;
    end
    $display("[%0d] %0d of %0d misses traced after the release of the near reads", env.cycle,
             waited, rounds);
  endtask

endclass

// Requests to a set whose placement has built its layout but not handed off
class tb_pipe_set_held_test extends tb_pipe_case_test;

  int gaps[$] = '{2, 3, 4, 5, 6, 7};
  int held_gaps[$] = '{4, 6, 8, 12};

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // R is the oldest resident of a full row, so the miss of S evicts it, and both reads of
  // R must then miss
  task build_row(int set, int first_tag, int share);
    int tags[$];
    env.set_default_fp(lines(0, share - 1));
    void'(env.read(env.addr_of(first_tag, set, 0), 1, spare_hint()));
    env.wait_idle();
    for (int t = 1; t < TAGS; t++) tags.push_back(first_tag + t);
    allocate_spare(lines(0, share - 1), tags, '{set});
    env.drain();
  endtask

  task instance_run(int j, int gap, bit blocked);
    int share;
    int s_set;
    int u_set;
    int first_tag;
    int from;
    int order_p;
    int order_s;
    int order_r;
    int sets[$];
    trace_t record;

    share = 256 / TAGS < SB_LINES ? 256 / TAGS : SB_LINES;
    s_set = window + 1 + j;
    u_set = window + 24 + j;
    first_tag = 100 + 20 * j;
    phase($sformatf(
          "instance %0d: miss of S in set %0d, reads of R %0d cycles later, %s",
          j,
          s_set,
          gap,
          pick(
              blocked, "behind a placement that waits for a victim group", "no older placement"
          )
          ));
    build_row(s_set, first_tag, share);
    if (blocked) begin
      fill_row(u_set, 300);
      fill_victim_groups(window + 40, j == gaps.size());
    end
    env.set_default_fp(lines(0, share - 1));
    hold_lines(first_tag + 50, s_set, lines(0, share - 1));

    from = env.sb.entries.size();
    if (blocked) void'(env.read(env.addr_of(400 + j, u_set, 0), 1, spare_hint()));
    void'(env.read(env.addr_of(first_tag + 50, s_set, 0), 2, spare_hint()));
    env.wait_accepted(from + (blocked ? 2 : 1));
    env.wait_cycles(gap);
    void'(env.read(env.addr_of(first_tag, s_set, 0), 3, spare_hint()));
    void'(env.read(env.addr_of(first_tag, s_set, 1), 4, spare_hint()));
    env.wait_accepted(from + (blocked ? 4 : 3));
    if (blocked) begin
      wait_quiet(300);
      env.far_mem.hold_writes = 1'b0;
    end
    env.wait_cycles(300);
    release_lines(first_tag + 50, s_set);
    env.wait_idle();

    order_s = order_of(env.addr_of(first_tag + 50, s_set, 0), from);
    order_r = order_of(env.addr_of(first_tag, s_set, 0), from);
    check(trace_at(order_s, record) && record.kind == TRACE_SB_MISS && evicts(record, first_tag),
          $sformatf("instance %0d: miss of S did not evict R", j));
    expect_decision($sformatf("instance %0d read of R", j), order_r, s_set, 1'b0);
    if (blocked) begin
      order_p = order_of(env.addr_of(400 + j, u_set, 0), from);
      expect_decision($sformatf("instance %0d older placement", j), order_p, u_set, 1'b0);
    end
    $display("[%0d] instance %0d: S traced at +%0d, R at +%0d cycles after S was accepted",
             env.cycle, j, traced_cycle(order_s) - env.sb.entries[order_s].accept_cycle,
             traced_cycle(order_r) - env.sb.entries[order_s].accept_cycle);
    sets = '{s_set};
    compare_sets(sets);
  endtask

  task body();
    if (!needs_default_lines()) return;
    pick_window(64);
    env.set_policy(0);
    foreach (gaps[j]) instance_run(j, gaps[j], 1'b0);
    foreach (held_gaps[j]) instance_run(gaps.size() + j, held_gaps[j], 1'b1);
  endtask

endclass

// Early update of a hit right behind a block miss that updates the same key
class tb_pipe_update_order_test extends tb_pipe_case_test;

  int spacers[$] = '{0, 1, 2, 0};

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // With T1 = 3, R and D are allocated under one key K and each hold two used lines. The
  // block miss on line 9 of R and the hit on line 3 of D both cross T1, so the table must
  // end with the vector of D, which a later miss under K fetches.
  task body();
    bit [15:0] hint;
    int s_set;
    int t_set;
    int c_set;
    int from;
    int order_b;
    int order_d;
    bit blocked;
    bit [63:0] expected;
    int sets[$];

    if (!needs_default_lines()) return;
    pick_window(64);
    env.set_thresh(3, 0, 0);
    expected = lines(0, 0) | lines(2, 3);
    foreach (spacers[j]) begin
      hint = reserve_hint();
      s_set = window + 1 + j;
      t_set = window + 8 + j;
      c_set = window + 16 + j;
      blocked = j == spacers.size() - 1;
      phase($sformatf(
            "instance %0d: block miss of R in set %0d, crossing of D in set %0d, %0d between%s",
            j,
            s_set,
            t_set,
            spacers[j],
            pick(
                blocked, ", every MSHR busy", ""
            )
            ));

      // R and D under K, each with two used lines
      env.set_default_fp(lines(0, 7));
      void'(env.read(env.addr_of(20, s_set, 0), 1, hint));
      env.wait_idle();
      void'(env.read(env.addr_of(20, s_set, 1), 1, spare_hint()));
      void'(env.read(env.addr_of(21, t_set, 0), 2, hint));
      env.wait_idle();
      void'(env.read(env.addr_of(21, t_set, 2), 2, spare_hint()));
      env.drain();
      check_footprint($sformatf("instance %0d D", j), t_set, 21, lines(0, 7));

      if (blocked) hold_mshrs(window + 32, MSHRS, 240 + j);
      from = env.sb.entries.size();
      void'(env.read(env.addr_of(20, s_set, 9), 3, spare_hint()));
      for (int k = 0; k < spacers[j]; k++)
        void'(env.read(env.addr_of(21, t_set, 0), 4, spare_hint()));
      void'(env.read(env.addr_of(21, t_set, 3), 5, spare_hint()));
      env.wait_accepted(from + 2 + spacers[j]);
      if (blocked) begin
        wait_quiet(200);
        check(env.sb.entries[from + 1 + spacers[j]].done, $sformatf(
              "instance %0d: hit of D not answered while the block miss waits for an MSHR", j));
        release_mshrs();
      end
      env.drain();
      order_b = order_of(env.addr_of(20, s_set, 9), from);
      order_d = order_of(env.addr_of(21, t_set, 3), from);
      check(order_b == from && order_d == from + 1 + spacers[j], $sformatf(
            "instance %0d: block miss at order %0d and hit at %0d are not the planned ones",
            j,
            order_b,
            order_d
            ));
      expect_decision($sformatf("instance %0d block miss", j), order_b, s_set, 1'b1);

      // A miss under K fetches the vector of D
      void'(env.read(env.addr_of(22, c_set, 0), 6, hint));
      env.drain();
      check_footprint($sformatf("instance %0d miss under K", j), c_set, 22, expected);
      sets = '{s_set, t_set, c_set};
      compare_sets(sets);
    end
  endtask

endclass
