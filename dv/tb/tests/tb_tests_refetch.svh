// Failed lines fetched again, at both timings of the failing far read

// Line 2 of a 16-line fill of (tag, set) fails, nine 32-line misses evict the super-block
// before its repair, and requests of a new residency follow. In a late run the failing far
// read returns after those requests are decided, in an early run before the nine misses
// are accepted. The run name ends in _late or _early.
class tb_refetch_timing_test extends tb_r6_held_test;

  bit late;
  int set;
  int tag;
  int first_miss;
  int first_evicting;
  longint decided_cycle;
  bit [47:0] failed_addr;
  bit [47:0] slow_addr;

  function new(string name, tb_env env);
    super.new(name, env);
    late = name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_late";
    set  = 60;
    tag  = 21;
  endfunction

  function string resp_text(int resp);
    if (resp == int'(RESP_OKAY)) return "OKAY";
    if (resp == int'(RESP_SLVERR)) return "SLVERR";
    return $sformatf("%0d", resp);
  endfunction

  function bit [511:0] far_pattern(int line);
    bit [511:0] value;
    plc_ref_far_pattern(esb.line_key(env.addr_of(tag, set, line)), value);
    return value;
  endfunction

  // Miss on line 0 of the super-block with line 2 armed to fail. An early run also gives line
  // 15 a slow first read, so that the miss keeps its MSHR and its repair waits.
  task start_fill(int first_latency, int second_latency);
    int latencies[$];
    string timing;
    failed_addr = env.addr_of(tag, set, 2);
    slow_addr   = env.addr_of(tag, set, 15);
    first_trace = env.sb.trace_log.size();
    set_irq_enable(32'h2);
    env.set_thresh(0, 0, 0);
    env.set_default_fp(lines(0, 15));
    env.far_mem.read_latency = 60;
    env.far_mem.fault_oldest_read = 1'b1;
    timing = late ? "late" : "early";
    phase($sformatf(
          "%s timing: far reads take 60 cycles, line 2 takes %0d and then %0d",
          timing,
          first_latency,
          second_latency
          ));
    latencies = '{first_latency, second_latency};
    env.far_mem.plan_reads(failed_addr, latencies);
    if (!late) begin
      latencies = '{2000};
      env.far_mem.plan_reads(slow_addr, latencies);
      phase("line 15 takes 2000 cycles on its first read, to hold the repair back");
    end
    esb.fail_far_read(failed_addr);

    phase("read of line 0, a super-block miss with lines 0 to 15 and a failing line 2");
    read_at(tag, set, 0, 1, first_miss);
  endtask

  // Nine 32-line misses on other tags of the set, the eighth of which evicts the super-block
  task evict();
    bit found;
    int order;
    if (!late) begin
      wait_far_read_errors(1, 2000);
      check(env.far_mem.read_errors == 1, "failing far read of line 2 not returned early");
    end
    phase("nine 32-line super-block misses on other tags evict the super-block");
    env.set_default_fp(lines(0, 31));
    first_evicting = env.sb.entries.size();
    for (int t = 1; t <= 9; t++) read_at(tag + t, set, 0, 2, order);
    wait_eviction(tag, set, 5000, found);
    check(found, "no decision evicted the failed super-block");
    env.set_default_fp(lines(0, 15));
  endtask

  // Read a tag entry of the set through the acceptance order, so that every request accepted
  // before it has been decided once it is done
  task wait_decided();
    env.reg_write(12'h060, 32'(set));
    env.wait_debug_done(set, 0);
    decided_cycle = env.cycle;
    phase($sformatf("tag-debug read of set %0d done, so the requests before it are decided", set));
  endtask

  // Fail the run unless the failing far read returned on the side of the requests it claims
  function void check_timing();
    tb_mem_read failing;
    failing = env.far_mem.planned_read(failed_addr, 0);
    if (failing == null) begin
      check(1'b0, "first far read of line 2 never issued");
      return;
    end
    if (late) begin
      $display("[%0d] %s: first far read of line 2 issued at %0d, outstanding when decided at %0d",
               env.cycle, name, failing.issue_cycle, decided_cycle);
      check(failing.done_cycle < 0, $sformatf(
            "late timing not reached: first far read of line 2 returned at %0d, decided at %0d",
            failing.done_cycle,
            decided_cycle
            ));
    end else begin
      $display(
          "[%0d] %s: first far read of line 2 issued at %0d, R at %0d, evicting misses from %0d",
          env.cycle, name, failing.issue_cycle, failing.done_cycle,
          env.sb.entries[first_evicting].accept_cycle);
      check(
          failing.done_cycle >= 0 && failing.failed &&
                failing.done_cycle < env.sb.entries[first_evicting].accept_cycle,
          $sformatf(
          "early timing not reached: first far read of line 2 returned at %0d, failed %0d",
          failing.done_cycle,
          failing.failed
          ));
    end
    check(esb.repairs == 0, "repair step decided before the requests of the new residency");
  endfunction

  // Far reads of line 2 after the drain: the first failed, the second fetched it again
  function void check_far_reads();
    tb_mem_read read;
    check(
        env.far_mem.planned_count(failed_addr) == 2, $sformatf(
        "line 2 read %0d times from far memory, expected 2", env.far_mem.planned_count(failed_addr)
        ));
    for (int i = 0; i < env.far_mem.planned_count(failed_addr); i++) begin
      read = env.far_mem.planned_read(failed_addr, i);
      $display("[%0d] %s: far read %0d of line 2 issued at %0d, R at %0d, %s", env.cycle, name, i,
               read.issue_cycle, read.done_cycle, resp_text(read.failed ? 2 : 0));
      check(read.failed == (i == 0), $sformatf(
            "far read %0d of line 2 answered %s", i, resp_text(read.failed ? 2 : 0)));
    end
    check(env.far_mem.read_errors == 1, $sformatf(
          "%0d far read errors given, expected 1", env.far_mem.read_errors));
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
  endfunction

  // Compare one answer with the specification, the model and, for OKAY reads, the data
  function void expect_answer(int order, string label, int resp, bit [511:0] data = '0);
    tb_entry entry;
    entry = env.sb.entries[order];
    env.sb.feed_to(order);
    check(entry.done, $sformatf("%s (entry %0d) not answered", label, order));
    $display("[%0d] %s: %s (entry %0d, accepted %0d, answered %0d): %s, expected %s, model %s",
             env.cycle, name, label, order, entry.accept_cycle, entry.done_cycle, resp_text(
             int'(entry.resp)), resp_text(resp), resp_text(entry.expected_resp));
    check(entry.expected_resp == resp, $sformatf(
          "model answers %s %s, expected %s", label, resp_text(entry.expected_resp), resp_text(resp)
          ));
    check(int'(entry.resp) == resp, $sformatf(
          "%s answered %s, expected %s", label, resp_text(int'(entry.resp)), resp_text(resp)));
    if (entry.kind != ENTRY_READ || resp != int'(RESP_OKAY)) return;
    check(entry.expected_data == data, $sformatf("model data of %s is wrong", label));
    check(entry.rdata == data, $sformatf(
          "data of %s\n    got      %h\n    expected %h", label, entry.rdata, data));
  endfunction

  function bit traced(int order);
    trace_t record;
    foreach (env.sb.trace_log[i]) begin
      record = trace_t'(env.sb.trace_log[i]);
      if (int'(record.order) == order) return 1'b1;
    end
    return 1'b0;
  endfunction

endclass

// A read of line 0 allocates the super-block again with line 2 in its footprint, and a read
// of line 2 then hits that fetched line before the repair. The hit must be answered SLVERR.
class tb_refetch_hit_test extends tb_refetch_timing_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    int refetch;
    int line_hit;
    int after;
    bit found;

    if (!needs_default_lines()) return;
    start_fill(late ? 700 : 20, 20);
    evict();

    // New residency with lines 0 to 15, then a hit on line 2
    phase("read of line 0 allocates the super-block again with lines 0 to 15");
    read_at(tag, set, 0, 3, refetch);
    wait_decision(TRACE_SB_MISS, tag, set, refetch, 3000, found);
    check(found, "read of line 0 not decided as a super-block miss");
    phase("read of line 2, a hit on the fetched line of the new residency");
    read_at(tag, set, 2, 4, line_hit);
    wait_decided();
    check_timing();

    // Let the failing read return and the repair run
    phase("drain and repair");
    env.drain();
    check_far_reads();
    check(!traced(line_hit), "read of line 2 traced as a decision, expected a hit");
    expect_answer(first_miss, "first read of line 0", int'(RESP_OKAY), far_pattern(0));
    expect_answer(refetch, "read of line 0 in the new residency", int'(RESP_OKAY), far_pattern(0));
    expect_answer(line_hit, "hit on line 2 before the repair", int'(RESP_SLVERR));
    expect_error_counts();

    // After the repair, line 2 misses and reads far memory
    phase("read of line 2 after the repair");
    read_at(tag, set, 2, 5, after);
    env.wait_idle();
    expect_answer(after, "read of line 2 after the repair", int'(RESP_OKAY), far_pattern(2));
    close_errors();
  endtask

endclass

// A partial write to line 2 misses and fetches line 2 again, as a super-block miss that
// allocates the super-block again or, in the block-miss runs, as a block miss on a new
// residency allocated without line 2. It must be answered OKAY and merged, while a later
// partial write and a later read of line 2 before the repair get SLVERR.
class tb_refetch_partial_miss_test extends tb_refetch_timing_test;

  bit block_miss;

  function new(string name, tb_env env);
    super.new(name, env);
    block_miss = name.len() > 24 && name.substr(0, 23) == "r6_refetch_partial_block";
  endfunction

  // Wait for the trace of the decision at one place in the order
  task wait_traced(int order, int limit, output int kind);
    trace_t record;
    longint start;
    start = env.cycle;
    kind  = 0;
    while (kind == 0 && env.cycle - start < longint'(limit)) begin
      for (int i = first_trace; i < env.sb.trace_log.size(); i++) begin
        record = trace_t'(env.sb.trace_log[i]);
        if (int'(record.order) == order) kind = int'(record.kind);
      end
      if (kind == 0) @(posedge env.slice_vif.clk);
    end
  endtask

  task body();
    int refetch;
    int partial;
    int later_write;
    int later_read;
    int other_read;
    int after;
    int kind;
    bit found;
    string decision;
    bit [63:0] strb;
    bit [511:0] written;
    bit [511:0] merged;

    if (!needs_default_lines()) return;
    start_fill(late ? 300 : 20, 600);
    evict();

    // New residency without line 2 for the block-miss runs
    if (block_miss) begin
      phase("read of line 0 allocates the super-block again with lines 0 to 15 but 2");
      env.set_default_fp(lines(0, 15) & ~(64'b1 << 2));
      read_at(tag, set, 0, 8, refetch);
      wait_decision(TRACE_SB_MISS, tag, set, refetch, 3000, found);
      check(found, "read of line 0 not decided as a super-block miss");
    end

    // Partial write that is itself the miss on the failed line
    decision = block_miss ? "block miss" : "super-block miss";
    phase($sformatf("partial write to line 2 with WSTRB 0F0F0F0F0F0F0F0F, a %s", decision));
    strb = 64'h0F0F_0F0F_0F0F_0F0F;
    written = rng.line();
    write_at(tag, set, 2, 3, written, strb, partial);
    wait_traced(partial, 3000, kind);
    $display("[%0d] %s: partial write to line 2 traced with kind %0d", env.cycle, name, kind);
    if (block_miss)
      check(kind >= int'(TRACE_BM_GROW) && kind <= int'(TRACE_BM_EVICT),
            "partial write to line 2 not decided as a block miss");
    else
      check(kind == int'(TRACE_SB_MISS),
            "partial write to line 2 not decided as a super-block miss");

    // Later requests to line 2 of the new residency, and one to line 5
    phase("later partial write and read of line 2, read of line 5");
    write_at(tag, set, 2, 4, rng.line(), 64'hF0F0_F0F0_F0F0_F0F0, later_write);
    read_at(tag, set, 2, 5, later_read);
    read_at(tag, set, 5, 6, other_read);
    wait_decided();
    check_timing();

    // Let the failing read return and the repair run
    phase("drain and repair");
    env.drain();
    check_far_reads();
    merged = far_pattern(2);
    for (int b = 0; b < 64; b++) if (strb[b]) merged[8*b+:8] = written[8*b+:8];
    expect_answer(first_miss, "first read of line 0", int'(RESP_OKAY), far_pattern(0));
    if (block_miss)
      expect_answer(refetch, "read of line 0 in the new residency", int'(RESP_OKAY), far_pattern(0
                    ));
    expect_answer(partial, "partial write miss on line 2", int'(RESP_OKAY));
    expect_answer(later_write, "later partial write to line 2", int'(RESP_SLVERR));
    expect_answer(later_read, "later read of line 2", int'(RESP_SLVERR));
    expect_answer(other_read, "read of line 5", int'(RESP_OKAY), far_pattern(5));

    // The repair evicts the new residency and writes the merged line 2 back once
    phase("write-back of line 2 by the repair");
    check(esb.repairs_empty == 0, "repair step found no resident, expected the new residency");
    $display("[%0d] %s: far writes to line 2: %0d", env.cycle, name, far_writes(tag, set, 2));
    check(far_writes(tag, set, 2) == 1, $sformatf(
          "line 2 written to far memory %0d times, expected once", far_writes(tag, set, 2)));
    check(env.far_mem.line_data(esb.line_key(failed_addr)) == merged,
          "far memory does not hold the partial write merged into line 2");
    expect_error_counts();

    // Line 2 reads the merged data after the repair
    phase("read of line 2 after the repair");
    read_at(tag, set, 2, 7, after);
    env.wait_idle();
    expect_answer(after, "read of line 2 after the repair", int'(RESP_OKAY), merged);
    close_errors();
  endtask

endclass
