// Ordering model findings

class tb_pipe_attach_behind_test extends tb_periph_test;

  int gaps[$] = '{0, 1, 2, 3, 0, 1};

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task wait_order_done(int order, int limit, output bit done);
    longint start;
    start = env.cycle;
    while (!env.sb.entries[order].done && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
    done = env.sb.entries[order].done;
  endtask

  // Each instance uses its own pair of sets, and the gap in cycles between the three reads
  // sweeps the block miss across the stages of the placement.
  task body();
    int place_sets[$];
    int block_sets[$];
    int first;
    int miss;
    int block;
    int attach;
    bit done;
    trace_t record;

    if (!needs_default_lines()) return;
    foreach (gaps[j]) begin
      place_sets.push_back(40 + j);
      block_sets.push_back(50 + j);
    end

    // Place S0 in both sets of each pair, holding only its line 1
    phase("S0 resident with line 1 only");
    env.set_default_fp(lines(1, 1));
    foreach (gaps[j]) begin
      void'(env.read(env.addr_of(20, place_sets[j], 1), 1, spare_hint()));
      void'(env.read(env.addr_of(20, block_sets[j], 1), 1, spare_hint()));
    end
    env.drain();
    foreach (gaps[j]) begin
      check_footprint($sformatf("instance %0d set s", j), place_sets[j], 20, lines(1, 1));
      check_footprint($sformatf("instance %0d set t", j), block_sets[j], 20, lines(1, 1));
    end

    env.set_default_fp(lines(0, 1));
    foreach (gaps[j]) begin
      phase($sformatf(
            "instance %0d: miss of S1, block miss of S0, attacher, %0d-cycle gaps", j, gaps[j]));

      // Keep the placement's fill in flight
      env.far_mem.hold_read(env.addr_of(21, place_sets[j], 0));
      env.far_mem.hold_read(env.addr_of(21, place_sets[j], 1));

      // Send the three reads close together
      first = env.sb.entries.size();
      void'(env.read(env.addr_of(21, place_sets[j], 0), 2, spare_hint()));
      env.wait_cycles(gaps[j]);
      void'(env.read(env.addr_of(20, block_sets[j], 0), 3, spare_hint()));
      env.wait_cycles(gaps[j]);
      void'(env.read(env.addr_of(21, place_sets[j], 1), 4, spare_hint()));
      env.wait_accepted(first + 3);
      miss   = order_of(env.addr_of(21, place_sets[j], 0), first);
      block  = order_of(env.addr_of(20, block_sets[j], 0), first);
      attach = order_of(env.addr_of(21, place_sets[j], 1), first);
      check(miss == first && block == first + 1 && attach == first + 2, $sformatf(
            "instance %0d: accepted at orders %0d, %0d and %0d, expected %0d to %0d",
            j,
            miss,
            block,
            attach,
            first,
            first + 2
            ));
      $display("[%0d] accepted at cycles %0d, %0d and %0d", env.cycle,
               env.sb.entries[first].accept_cycle, env.sb.entries[first+1].accept_cycle,
               env.sb.entries[first+2].accept_cycle);

      // Block miss of the other set completes while the fill is held
      wait_order_done(block, 2000, done);
      check(done, $sformatf(
            "instance %0d: block miss of set %0d not answered while the fill is held",
            j,
            block_sets[j]
            ));
      check(trace_at(block, record
            ) && record.kind inside {TRACE_BM_GROW, TRACE_BM_RELOCATE, TRACE_BM_EVICT}, $sformatf(
            "instance %0d: read at order %0d not traced as a block miss", j, block));
      check(!env.sb.entries[miss].done && !env.sb.entries[attach].done, $sformatf(
            "instance %0d: read of S1 answered while its far read is held", j));

      // Let the fill arrive
      env.far_mem.release_all();
      wait_order_done(attach, 2000, done);
      check(done, $sformatf("instance %0d: read of S1 line 1 not answered after the release", j));
      env.wait_idle();
      check_footprint($sformatf("instance %0d S1", j), place_sets[j], 21, lines(0, 1));
    end
  endtask

endclass

class tb_pipe_update_queue_test extends tb_periph_test;

  int rounds = 3;
  int others = 16;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Thresholds 1, 2 and 3 make the allocation, the second and the third line used each cross
  // one, so every hit below crosses a threshold and queues an early update behind the
  // placement's reserved record.
  task body();
    bit [15:0] other_hints[$];
    bit [15:0] place_hints[$];
    int attached[$];
    int line;
    int order;
    int first;
    int held;
    int sent;
    int other_tag;
    int place_set;
    int check_set;

    if (!needs_default_lines()) return;
    env.set_thresh(1, 2, 3);
    env.set_default_fp(lines(0, 15));
    for (int r = 0; r < rounds; r++) begin
      place_hints.push_back(reserve_hint());
      for (int k = 0; k < others; k++) other_hints.push_back(reserve_hint());
    end

    // One resident per round in each of the other sets, at level 1
    phase("residents in the other sets");
    for (int r = 0; r < rounds; r++)
      for (int k = 0; k < others; k++)
        void'(env.read(env.addr_of(40 + r, 16 + k, 0), 1, other_hints[r*others+k]));
    env.drain();

    // Fill each placement set with dirty residents. The placement then waits for its dirty
    // victim group, which keeps the reserved record unfilled for longer.
    phase("dirty residents in the placement sets");
    for (int r = 0; r < rounds; r++)
      for (int t = 0; t < TAGS; t++)
        void'(env.read(env.addr_of(80 + t, 2 + r, 0), 7, spare_hint()));
    env.wait_idle();
    for (int r = 0; r < rounds; r++)
      for (int t = 0; t < TAGS; t++)
        for (int l = 1; l <= 8; l++)
          void'(env.write(env.addr_of(80 + t, 2 + r, l), 8, spare_hint(), rng.line(), '1));
    env.drain();

    for (int r = 0; r < rounds; r++) begin
      place_set = 2 + r;
      other_tag = 40 + r;
      phase($sformatf(
            "round %0d: placement in set %0d with %0d crossings and attached reads",
            r,
            place_set,
            2 * others
            ));

      // Hold the fill so the attached reads wait on the MSHR
      for (int l = 0; l < 16; l++) env.far_mem.hold_read(env.addr_of(31, place_set, l));

      // Miss, a burst of crossings, then crossings mixed with attached reads
      first = env.sb.entries.size();
      void'(env.read(env.addr_of(31, place_set, 0), 2, place_hints[r]));
      sent = 1;
      for (int k = 0; k < others / 2; k++) begin
        void'(env.read(env.addr_of(other_tag, 16 + k, 1), 3, spare_hint()));
        sent++;
      end
      for (int k = 0; k < others; k++) begin
        line = 1 + (k * 7 + r) % 15;
        if (k < others / 2) begin
          void'(env.read(env.addr_of(31, place_set, line), 4, spare_hint()));
          void'(env.read(env.addr_of(other_tag, 16 + others / 2 + k, 1), 3, spare_hint()));
          sent += 2;
        end
        void'(env.read(env.addr_of(other_tag, 16 + k, 2), 5, spare_hint()));
        sent++;
      end
      env.wait_accepted(first + sent);

      // Attached reads stay open until the fill is released
      env.wait_cycles(300);
      held = 0;
      for (int i = first; i < env.sb.entries.size(); i++)
      if (env.tag_of(env.sb.entries[i].addr) == 31 && !env.sb.entries[i].done) held++;
      $display("[%0d] %0d reads of the placement open, %0d far reads held", env.cycle, held,
               env.far_mem.held_reads());
      check(held == 1 + others / 2, $sformatf(
            "round %0d: %0d reads of the placement open, expected %0d", r, held, 1 + others / 2));
      for (int i = first; i < env.sb.entries.size(); i++)
      if (env.tag_of(env.sb.entries[i].addr) == other_tag)
        check(env.sb.entries[i].done, $sformatf(
              "round %0d: hit at order %0d not answered while the placement waits", r, i));

      env.far_mem.release_all();
      env.wait_idle();
    end
    env.drain();

    // Later misses under each key show the queued updates
    phase("misses under the updated keys");
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < others; k++) begin
        check_set = 32 + (r * others + k) % 32;
        void'(env.read(env.addr_of(60 + r, check_set, 0), 6, other_hints[r*others+k]));
      end
      void'(env.read(env.addr_of(70, 8 + r, 0), 6, place_hints[r]));
    end
    env.drain();
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < others; k++) begin
        check_set = 32 + (r * others + k) % 32;
        check_footprint($sformatf("round %0d key of set %0d", r, 16 + k), check_set, 60 + r, lines(
                        0, 2));
      end

      // The placement reached level 3 with line 0 and its first two attached lines
      attached.delete();
      attached.push_back(0);
      attached.push_back(1 + r % 15);
      attached.push_back(1 + (7 + r) % 15);
      check_footprint($sformatf("round %0d key of the placement", r), 8 + r, 70,
                      (64'b1 << attached[0]) | (64'b1 << attached[1]) | (64'b1 << attached[2]));
    end
  endtask

endclass

class tb_r6_refetch_partial_test extends tb_r6_held_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Line 0 fails early while the rest of the fill is held, and other tags evict the
  // super-block. A partial write to line 0 then misses, fetches line 0 again and is answered
  // OKAY. The repair step, decided after it, must write the merged line back. The slice may
  // hold the B until the rest of the fill arrives, so it is checked only after the release.
  task body();
    int set;
    int tag;
    int order;
    int partial;
    int read_back;
    bit found;
    bit [47:0] failed_addr;
    bit [511:0] fetched;
    bit [511:0] written;
    bit [511:0] merged;
    bit [63:0] strb;

    if (!needs_default_lines()) return;
    set = 52;
    tag = 17;
    failed_addr = env.addr_of(tag, set, 0);
    first_trace = env.sb.trace_log.size();
    set_irq_enable(32'h2);
    env.set_default_fp(lines(0, 15));

    // Hold lines 1 to 15, let the failing read of line 0 through
    phase("fill with a far read error on line 0, the rest held");
    for (int l = 1; l < 16; l++) env.far_mem.hold_read(env.addr_of(tag, set, l));
    esb.fail_far_read(failed_addr);
    read_at(tag, set, 0, 1, order);
    wait_far_read_errors(1, 2000);
    check(env.far_mem.read_errors == 1, "far read error of line 0 not given early");
    check(env.far_mem.held_reads() != 0, "no fill read held behind the failed line");

    // Evict the super-block with the other tags of the set
    phase("evict the super-block before its repair");
    for (int t = 1; t <= TAGS; t++) read_at(tag + t, set, 0, 2, order);
    wait_eviction(tag, set, 5000, found);
    check(found, "no decision evicted the failed super-block");

    // Partial write that misses and fetches line 0 again
    phase("partial write to line 0 in a new residency");
    written = rng.line();
    strb = 64'h0F0F_F0F0_00FF_FF00;
    write_at(tag, set, 0, 3, written, strb, partial);
    wait_decision(TRACE_SB_MISS, tag, set, partial, 3000, found);
    check(found, "partial write to line 0 not decided as a super-block miss");
    check(esb.repairs == 0, "repair step traced before the partial write was decided");

    // Release the held fills so the repair can enter
    phase("release the held fill and repair");
    env.far_mem.release_all();
    env.drain();

    // Repair wrote the merged line 0 back once
    phase("far traffic of line 0");
    plc_ref_far_pattern(esb.line_key(failed_addr), fetched);
    for (int b = 0; b < 64; b++) merged[8*b+:8] = strb[b] ? written[8*b+:8] : fetched[8*b+:8];
    check(env.sb.entries[partial].expected_resp == int'(RESP_OKAY),
          "model answers the partial write SLVERR");
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
    check(esb.repairs_empty == 0, "repair step found no resident, expected the new residency");
    $display("[%0d] %s: far writes to line 0: %0d", env.cycle, name, far_writes(tag, set, 0));
    check(far_writes(tag, set, 0) == 1, $sformatf(
          "line 0 written to far memory %0d times, expected once", far_writes(tag, set, 0)));
    check(env.far_mem.line_data(esb.line_key(failed_addr)) == merged,
          "far memory does not hold the partial write merged into line 0");
    expect_error_counts();

    // Read line 0 back after the repair
    phase("read back after the repair");
    read_at(tag, set, 0, 4, read_back);
    env.wait_idle();
    env.sb.feed_all();
    check(env.sb.entries[read_back].expected_resp == int'(RESP_OKAY),
          "model answers line 0 SLVERR after the repair");
    check(env.sb.entries[read_back].expected_data == merged,
          "model does not read the merged line 0 back");
    check(esb.slverr_writes == 0, $sformatf(
          "%0d writes answered SLVERR, expected 0", esb.slverr_writes));
    check(esb.slverr_reads == 1, $sformatf("%0d reads answered SLVERR, expected 1", esb.slverr_reads
          ));
    close_errors();
  endtask

endclass
