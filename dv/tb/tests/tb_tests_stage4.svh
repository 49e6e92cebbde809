// Stage 4 hand-off tests

// Scoreboard that keeps the cycle of every traced decision
class tb_stage4_scoreboard extends tb_kind_scoreboard;

  trace_t traced[$];
  longint traced_cycle[$];

  function new(virtual tb_axi_if up, virtual tb_apb_if apb, virtual tb_slice_if slice,
               tb_mem_model near_mem, tb_mem_model far_mem);
    super.new(up, apb, slice, near_mem, far_mem);
  endfunction

  virtual function void reset();
    super.reset();
    traced.delete();
    traced_cycle.delete();
  endfunction

  virtual function void on_trace(bit [TRACE_W-1:0] bits);
    traced.push_back(trace_t'(bits));
    traced_cycle.push_back(cycle);
    super.on_trace(bits);
  endfunction

endclass

class tb_stage4_test extends tb_corner_test;

  tb_stage4_scoreboard ssb;

  // Resident line that the stalled near reads go to
  int queue_set = 1;
  int queue_tag = 401;

  function new(string name, tb_env env);
    super.new(name, env);
    ssb = new(env.up_vif, env.apb_vif, env.slice_vif, env.near_mem, env.far_mem);
    env.sb = ssb;
    ksb = ssb;
  endfunction

  // Issue a read without waiting for its acceptance
  function void push_read(int tag, int set, int line, int id);
    void'(env.read(env.addr_of(tag, set, line), id, env.fresh_hint()));
  endfunction

  task wait_done(int order);
    while (env.sb.entries.size() <= order || !env.sb.entries[order].done)
      @(posedge env.slice_vif.clk);
  endtask

  // Let exactly one near read through the stalled AR channel
  task pulse_near_ar();
    longint reads_seen;
    reads_seen = env.near_mem.ar_count;
    @(posedge env.slice_vif.clk);
    env.near_mem.ar_ready_percent = 100;
    @(posedge env.slice_vif.clk);
    env.near_mem.ar_ready_percent = 0;
    check(env.near_mem.ar_count == reads_seen + 1, $sformatf(
          "near AR pulse let %0d reads through", env.near_mem.ar_count - reads_seen));
  endtask

  // Count the reads the slice takes while the near AR channel is stalled
  task measure_depth(output int depth);
    int first;
    int quiet;
    int seen;
    first = env.sb.entries.size();
    env.near_mem.ar_ready_percent = 0;
    for (int q = 0; q < 24; q++) push_read(queue_tag, queue_set, 0, 10);
    seen  = 0;
    quiet = 0;
    while (quiet < 30) begin
      @(posedge env.slice_vif.clk);
      if (env.sb.entries.size() - first != seen) quiet = 0;
      else quiet++;
      seen = env.sb.entries.size() - first;
    end
    depth = seen;
    env.near_mem.ar_ready_percent = 100;
    env.wait_idle();
    $display("[%0d] %0d reads taken with the near AR channel stalled", env.cycle, depth);
    check(depth > 8 && depth < 24, $sformatf("%0d reads taken with near AR stalled", depth));
  endtask

  // Cycle of the first block-miss decision traced for a set from a given index on
  function longint block_miss_cycle(int set, int from);
    for (int i = from; i < ssb.traced.size(); i++)
    if (int'(ssb.traced[i].set) == set && ssb.traced[i].kind inside {TRACE_BM_GROW,
                                                                        TRACE_BM_RELOCATE,
                                                                        TRACE_BM_EVICT})
      return ssb.traced_cycle[i];
    return -1;
  endfunction

endclass

class tb_m5_reuse_test extends tb_stage4_test;

  int rounds = 30;
  int fill_latency = 150;
  int block_latency = 800;
  int filler_latency = 60000;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A held-hit read whose MSHR retires and is taken by a block miss while it waits
  task body();
    int depth;
    int s_set;
    int t_set;
    int block_line;
    int queued;
    int gap;
    int first;
    int step1;
    int step2;
    int step3;
    int trace_from;
    int reused;
    int attached;
    longint far_line;
    longint fill_cycle;
    longint first_pulse;
    longint second_pulse;
    longint release_cycle;
    longint taken_cycle;
    longint bound;
    longint reads_seen;
    if (!needs_default_lines()) return;
    reused = 0;
    attached = 0;
    env.watchdog_limit = filler_latency + 20000;
    env.set_default_fp(64'h0);

    // Make the queue line and the block-miss residents present
    phase("residents for the near queue and the block misses");
    send_read(queue_tag, queue_set, 0, 10);
    for (int t = 0; t < 15; t++) send_read(421, 47 + t, 0, 2);
    env.drain();
    measure_depth(depth);

    // Keep 15 MSHRs busy so that one is free at a time
    phase("15 misses hold their MSHRs for the whole test");
    env.far_mem.read_latency = filler_latency;
    reads_seen = env.far_mem.ar_count;
    for (int f = 0; f < 15; f++) send_read(431, 2 + f, 0, 20 + f);
    while (env.far_mem.ar_count < reads_seen + 15) @(posedge env.slice_vif.clk);

    for (int k = 0; k < rounds; k++) begin
      s_set      = 17 + k;
      t_set      = 47 + k % 15;
      block_line = 4 + k / 15;
      queued     = depth - 5 + k % 3;
      gap        = k / 3;
      phase($sformatf(
            "round %0d: S in set %0d, block miss in set %0d, %0d reads ahead, gap %0d",
            k,
            s_set,
            t_set,
            queued,
            gap
            ));

      // Take the free MSHR with step 1
      env.far_mem.read_latency = fill_latency;
      reads_seen = env.far_mem.ar_count;
      step1 = env.sb.entries.size();
      send_read(441, s_set, 1, 1);
      while (env.far_mem.ar_count == reads_seen) @(posedge env.slice_vif.clk);
      far_line = line_addr(441, s_set, 1);

      // Send the block miss, which waits in the decision entry for that MSHR
      env.far_mem.read_latency = block_latency;
      trace_from = ssb.traced.size();
      step2 = env.sb.entries.size();
      send_read(421, t_set, block_line, 2);
      env.wait_cycles(12);

      // Fill the near queue and the pipeline, with step 3 behind the queued reads
      env.near_mem.ar_ready_percent = 0;
      first = env.sb.entries.size();
      for (int q = 0; q < queued; q++) push_read(queue_tag, queue_set, 0, 10);
      push_read(441, s_set, 1, 3);
      step3 = first + queued;
      while (env.far_mem.line_reads.exists(far_line)) @(posedge env.slice_vif.clk);
      fill_cycle = env.cycle;
      env.wait_cycles(20);

      // Admit the fill write, then the stage 4 request after a gap
      first_pulse = env.cycle;
      pulse_near_ar();
      env.wait_cycles(gap);
      second_pulse = env.cycle;
      pulse_near_ar();
      env.wait_cycles(60);
      release_cycle = env.cycle;
      env.near_mem.ar_ready_percent = 100;

      wait_done(step3);
      wait_done(step2);
      taken_cycle = block_miss_cycle(t_set, trace_from);
      $display(
          "[%0d] round %0d: step 3 accepted %0d, fill %0d, pulses %0d %0d, taken %0d, released %0d, answered %0d",
          env.cycle, k, env.sb.entries[step3].accept_cycle, fill_cycle, first_pulse, second_pulse,
          taken_cycle, release_cycle, env.sb.entries[step3].done_cycle);
      check(env.sb.entries[step3].accept_cycle < fill_cycle,
            "step 3 was not accepted before the fill of step 1 returned");

      // Count the rounds where the block miss took the MSHR before step 3 could move on
      if (taken_cycle >= 0 && taken_cycle <= second_pulse &&
          env.sb.entries[step3].done_cycle > release_cycle)
        reused++;
      if (env.sb.entries[step3].done_cycle < release_cycle) attached++;

      // Check that step 3 did not wait for the unrelated operation. The bound leaves 64
      // cycles for the reads queued ahead of it.
      bound = release_cycle + longint'(env.near_mem.read_latency) + 64;
      check(env.sb.entries[step3].done_cycle <= bound, $sformatf(
            "step 3 answered at %0d, after the bound %0d", env.sb.entries[step3].done_cycle, bound
            ));
      check(env.sb.entries[step3].done_cycle < env.sb.entries[step2].done_cycle,
            "step 3 answered after the block miss that took its MSHR");
      check(env.sb.entries[step1].done, "step 1 not answered");
    end

    // Require at least one round with the reuse while step 3 waited
    $display(
        "[%0d] %0d of %0d rounds reused the MSHR while step 3 waited, %0d answered from the fill",
        env.cycle, reused, rounds, attached);
    check(reused != 0, "no round reused the MSHR while step 3 waited");
    env.far_mem.read_latency = fill_latency;
    phase("waiting for the long misses");
    env.wait_idle();
  endtask

endclass

class tb_dec_stage4_test extends tb_stage4_test;

  int rounds = 15;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Find the most stalled reads behind which a block miss is still decided before the
  // release. A block miss leaves stage 3 only once stage 4 and the near output buffer are
  // empty, so with one read more the last read waits in one of them.
  task measure_room(int depth, output int room);
    int set;
    int trace_from;
    longint release_cycle;
    longint taken;
    room = -1;
    for (int ahead = depth - 8; ahead <= depth - 2; ahead++) send_read(461, 40 + ahead, 0, 5);
    env.drain();
    for (int ahead = depth - 8; ahead <= depth - 2; ahead++) begin
      set = 40 + ahead;
      env.near_mem.ar_ready_percent = 0;
      trace_from = ssb.traced.size();
      for (int q = 0; q < ahead; q++) push_read(queue_tag, queue_set, 0, 10);
      push_read(461, set, 1, 5);
      env.wait_cycles(60);
      release_cycle = env.cycle;
      env.near_mem.ar_ready_percent = 100;
      env.wait_idle();
      taken = block_miss_cycle(set, trace_from);
      if (taken >= 0 && taken < release_cycle) room = ahead;
    end
    $display("[%0d] a block miss behind %0d stalled reads is still decided", env.cycle, room);
    check(room > 1, "no block miss decided behind stalled reads");
  endtask

  // A block miss right behind a read hit of its set that waits in stage 4
  task body();
    int depth;
    int room;
    int set;
    int line;
    int ahead;
    int first;
    int hit;
    int miss;
    int held;
    int trace_from;
    longint release_cycle;
    longint taken_cycle;
    if (!needs_default_lines()) return;
    held = 0;

    // Load residents with line 2 absent and lines 3 to 7 above it
    phase("residents with a hole at line 2");
    env.set_default_fp(64'h0);
    send_read(queue_tag, queue_set, 0, 10);
    env.set_default_fp(64'hFB);
    for (int k = 0; k < rounds; k++) send_read(451, 2 + k, 0, 2);
    env.drain();
    measure_depth(depth);
    env.set_default_fp(64'h0);
    measure_room(depth, room);
    if (room <= 1) return;

    for (int k = 0; k < rounds; k++) begin
      set   = 2 + k;
      line  = 3 + k % 5;
      ahead = room - 1 + k / 5;
      phase($sformatf(
            "round %0d: read of line %0d behind %0d reads, block miss on line 2 of set %0d",
            k,
            line,
            ahead,
            set
            ));

      // Stall the near reads and queue the hit and the block miss behind them
      env.near_mem.ar_ready_percent = 0;
      trace_from = ssb.traced.size();
      first = env.sb.entries.size();
      for (int q = 0; q < ahead; q++) push_read(queue_tag, queue_set, 0, 10);
      push_read(451, set, line, 4);
      push_read(451, set, 2, 6);
      hit  = first + ahead;
      miss = first + ahead + 1;
      env.wait_cycles(60);
      release_cycle = env.cycle;
      env.near_mem.ar_ready_percent = 100;

      wait_done(hit);
      wait_done(miss);
      taken_cycle = block_miss_cycle(set, trace_from);
      $display("[%0d] round %0d: block miss decided at %0d, near reads released at %0d", env.cycle,
               k, taken_cycle, release_cycle);

      // Check that the block miss waited in stage 3 while the hit was in stage 4, in the near
      // output buffer or behind
      if (ahead >= room) begin
        held++;
        check(taken_cycle > release_cycle, $sformatf(
              "block miss in set %0d decided at %0d while an older read of its set waited for the near port",
              set,
              taken_cycle
              ));
      end

      // Read the moved lines back against the model
      for (int j = 0; j < 8; j++) send_read(451, set, j, 7);
      env.wait_idle();
      check_layout(set);
    end
    $display("[%0d] %0d of %0d block misses checked behind a read held in the pipeline", env.cycle,
             held, rounds);
  endtask

endclass

// Block misses over many sets, one per set, back to back
class tb_bm_rate_test extends tb_stage4_test;

  int sets;

  function new(string name, tb_env env);
    super.new(name, env);
    sets = SETS < 256 ? SETS : 256;
  endfunction

  // Give every set one 4-line resident with a hole after it
  task prepare();
    phase($sformatf("4-line residents in %0d sets", sets));
    env.set_default_fp(lines(0, 3));
    for (int s = 0; s < sets; s++) void'(env.read(env.addr_of(3, s, 0), s % 64, env.fresh_hint()));
    env.wait_idle();
  endtask

  // Grow every resident by one line, with a super-block miss to an earlier set behind each
  // block miss when asked, and report the decisions per 100 cycles
  task stream(string label, int line, bit mixed, output real rate);
    int from;
    int grown;
    int placed;
    int others;
    int expected;
    longint first_cycle;
    longint last_cycle;

    phase($sformatf(
          "%s: block misses on line %0d of %0d sets%s",
          label,
          line,
          sets,
          mixed ? ", each followed by a super-block miss" : ""
          ));
    from = ssb.traced.size();
    for (int s = 0; s < sets; s++) begin
      void'(env.read(env.addr_of(3, s, line), s % 128, env.fresh_hint()));
      if (mixed && s >= 4)
        void'(env.read(env.addr_of(60 + line, s - 4, 0), 128 + s % 64, env.fresh_hint()));
    end
    env.wait_idle();

    // Count the decisions and take the cycles of the first and the last
    grown = 0;
    placed = 0;
    others = 0;
    first_cycle = -1;
    last_cycle = -1;
    for (int i = from; i < ssb.traced.size(); i++) begin
      if (ssb.traced[i].kind == TRACE_BM_GROW) grown++;
      else if (ssb.traced[i].kind == TRACE_SB_MISS) placed++;
      else others++;
      if (first_cycle < 0) first_cycle = ssb.traced_cycle[i];
      last_cycle = ssb.traced_cycle[i];
    end
    expected = mixed ? sets - 4 : 0;
    check(grown == sets && placed == expected && others == 0, $sformatf(
          "%s: %0d grow, %0d super-block miss and %0d other decisions traced, expected %0d and %0d",
          label,
          grown,
          placed,
          others,
          sets,
          expected
          ));
    rate = 0.0;
    if (grown + placed > 1 && last_cycle > first_cycle)
      rate = 100.0 * real'(grown + placed - 1) / real'(last_cycle - first_cycle);
    $display(
        "[%0d] %s: %0d block misses and %0d super-block misses decided in %0d cycles, %0.1f per 100 cycles",
        env.cycle, label, grown, placed, last_cycle - first_cycle, rate);
  endtask

  task body();
    real slow;
    real fast;
    real mixed;
    int  latency;

    env.near_mem.read_jitter = 0;
    prepare();
    latency = env.far_mem.read_latency;
    stream($sformatf("far latency %0d", latency), 4, 1'b0, slow);

    // Shorten the far latency, so that the MSHRs stop limiting the rate
    env.far_mem.read_latency = 10;
    stream("far latency 10", 5, 1'b0, fast);
    stream("far latency 10, mixed", 6, 1'b1, mixed);
    env.far_mem.read_latency = latency;

    phase($sformatf(
          "decisions per 100 cycles: block misses %0.1f at far latency %0d and %0.1f at 10, %0.1f mixed",
          slow,
          latency,
          fast,
          mixed
          ));
    check(slow > 0.0 && fast > 0.0 && mixed > 0.0, "no decision rate measured");
  endtask

endclass
