// Failed line fetched again after a held full write

// A full write to line 2 is held on the first miss, whose far read of line 2 is slow. A range
// invalidate drops the super-block without a write-back, and a new miss fetches line 2 again
// from far memory. That read fails and returns before the slow one, so the full write leaves
// the hold queue after the failure. A read and a partial write of line 2 decided after the
// new miss must still get SLVERR.
class tb_full_write_refetch_test extends tb_refetch_timing_test;

  function new(string name, tb_env env);
    super.new(name, env);
    set = 61;
    tag = 23;
  endfunction

  task body();
    int latencies[$];
    int full;
    int refetch;
    int later_read;
    int later_write;
    bit found;
    tb_mem_read slow;
    tb_mem_read failing;

    if (!needs_default_lines()) return;
    failed_addr = env.addr_of(tag, set, 2);
    first_trace = env.sb.trace_log.size();
    set_irq_enable(32'h2);
    env.set_thresh(0, 0, 0);
    env.set_default_fp(lines(0, 15));
    env.far_mem.read_latency = 60;
    env.far_mem.fault_oldest_read = 1'b0;
    latencies = '{12000, 20};
    env.far_mem.plan_reads(failed_addr, latencies);

    // Miss whose read of line 2 is slow, and a full write held on it
    phase("read of line 0, a super-block miss whose far read of line 2 takes 12000 cycles");
    read_at(tag, set, 0, 1, first_miss);
    phase("full write to line 2, held on the pending line");
    write_at(tag, set, 2, 2, rng.line(), '1, full);

    // Drop the super-block with a range invalidate
    phase("invalidate the super-block");
    env.set_maint_range(env.addr_of(tag, set, 0), env.addr_of(tag, set, SB_LINES - 1));
    env.reg_write(12'h030, 32'h2);
    wait_eviction(tag, set, 9000, found);
    check(found, "invalidate did not evict the super-block");
    env.wait_maint_done(9000);

    // Arm the failure for the next decision that reads line 2, which is the new miss
    env.sb.feed_all();
    esb.fail_far_read(failed_addr);
    phase("read of line 0 allocates the super-block again and fetches line 2");
    read_at(tag, set, 0, 3, refetch);
    wait_decision(TRACE_SB_MISS, tag, set, refetch, 3000, found);
    check(found, "read of line 0 not decided as a super-block miss");
    phase("read and partial write of line 2, hits on the fetched line");
    read_at(tag, set, 2, 4, later_read);
    write_at(tag, set, 2, 5, rng.line(), 64'h0F0F_0F0F_0F0F_0F0F, later_write);
    wait_decided();

    // The failing read must return while the slow one still holds the full write
    wait_far_read_errors(1, 3000);
    slow = env.far_mem.planned_read(failed_addr, 0);
    failing = env.far_mem.planned_read(failed_addr, 1);
    check(slow != null && failing != null, "far reads of line 2 not issued");
    if (slow != null && failing != null) begin
      $display("[%0d] %s: slow far read of line 2 issued at %0d, failing one R at %0d", env.cycle,
               name, slow.issue_cycle, failing.done_cycle);
      check(failing.failed && failing.done_cycle >= 0 && slow.done_cycle < 0,
            "failing far read of line 2 did not return ahead of the slow one");
    end

    // Drain, then check the answers against the specification and the model
    phase("drain and repair");
    env.drain();
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
    expect_answer(first_miss, "first read of line 0", int'(RESP_OKAY), far_pattern(0));
    expect_answer(full, "full write to line 2", int'(RESP_OKAY));
    expect_answer(refetch, "read of line 0 in the new residency", int'(RESP_OKAY), far_pattern(0));
    expect_answer(later_read, "read of line 2 before the repair", int'(RESP_SLVERR));
    expect_answer(later_write, "partial write to line 2 before the repair", int'(RESP_SLVERR));
    expect_error_counts();
    expect_capture("far read error");
    clear_error("far read error");
    close_errors();
  endtask

endclass

// Line 2 of a fill fails on a slow far read. A range invalidate drops the clean super-block
// without a write-back, so the new miss that allocates it again reads line 2 from far memory
// at once, and that read returns good data long before the failing one. A read of line 2
// that hits the new residency before the repair must still get SLVERR, and so must a
// partial write after it.
class tb_refetch_overtake_test extends tb_refetch_timing_test;

  function new(string name, tb_env env);
    super.new(name, env);
    set = 62;
    tag = 27;
  endfunction

  task body();
    int latencies[$];
    int refetch;
    int line_hit;
    int later_write;
    int after;
    bit found;
    tb_mem_read slow;
    tb_mem_read fast;

    if (!needs_default_lines()) return;
    failed_addr = env.addr_of(tag, set, 2);
    first_trace = env.sb.trace_log.size();
    set_irq_enable(32'h2);
    env.set_thresh(0, 0, 0);
    env.set_default_fp(lines(0, 15));
    env.far_mem.read_latency = 60;
    env.far_mem.fault_oldest_read = 1'b1;
    latencies = '{12000, 20};
    env.far_mem.plan_reads(failed_addr, latencies);
    esb.fail_far_read(failed_addr);

    // Miss whose failing read of line 2 is slow
    phase("read of line 0, a super-block miss whose failing far read of line 2 takes 12000 cycles");
    read_at(tag, set, 0, 1, first_miss);
    wait_decision(TRACE_SB_MISS, tag, set, first_miss, 3000, found);
    check(found, "first read of line 0 not decided as a super-block miss");

    // Drop the clean super-block with a range invalidate
    phase("invalidate the super-block");
    env.set_maint_range(env.addr_of(tag, set, 0), env.addr_of(tag, set, SB_LINES - 1));
    env.reg_write(12'h030, 32'h2);
    wait_eviction(tag, set, 9000, found);
    check(found, "invalidate did not evict the super-block");
    env.wait_maint_done(9000);
    $display("[%0d] %s: invalidate done", env.cycle, name);

    // New residency, whose read of line 2 overtakes the failing one
    phase("read of line 0 allocates the super-block again, line 2 read in 20 cycles");
    read_at(tag, set, 0, 3, refetch);
    wait_decision(TRACE_SB_MISS, tag, set, refetch, 3000, found);
    check(found, "second read of line 0 not decided as a super-block miss");
    phase("read and partial write of line 2, hits on the new residency");
    read_at(tag, set, 2, 4, line_hit);
    write_at(tag, set, 2, 5, rng.line(), 64'h0F0F_0F0F_0F0F_0F0F, later_write);
    wait_decided();

    // The good read of line 2 must be back while the failing one is outstanding
    for (int i = 0; i < 500; i++) begin
      fast = env.far_mem.planned_read(failed_addr, 1);
      if (fast != null && fast.done_cycle >= 0) break;
      @(posedge env.slice_vif.clk);
    end
    slow = env.far_mem.planned_read(failed_addr, 0);
    fast = env.far_mem.planned_read(failed_addr, 1);
    check(slow != null && fast != null, "far reads of line 2 not issued");
    if (slow != null && fast != null) begin
      $display(
          "[%0d] %s: failing far read of line 2 issued at %0d, second read issued at %0d, R at %0d",
          env.cycle, name, slow.issue_cycle, fast.issue_cycle, fast.done_cycle);
      check(fast.done_cycle >= 0 && !fast.failed && slow.done_cycle < 0,
            "second far read of line 2 did not return ahead of the failing one");
    end

    // Drain, then check the answers against the specification and the model
    phase("drain and repair");
    env.drain();
    check_far_reads();
    expect_answer(first_miss, "first read of line 0", int'(RESP_OKAY), far_pattern(0));
    expect_answer(refetch, "read of line 0 in the new residency", int'(RESP_OKAY), far_pattern(0));
    expect_answer(line_hit, "hit on line 2 before the repair", int'(RESP_SLVERR));
    expect_answer(later_write, "partial write to line 2 before the repair", int'(RESP_SLVERR));
    expect_error_counts();

    // After the repair, line 2 misses and reads far memory
    phase("read of line 2 after the repair");
    read_at(tag, set, 2, 6, after);
    env.wait_idle();
    expect_answer(after, "read of line 2 after the repair", int'(RESP_OKAY), far_pattern(2));
    close_errors();
  endtask

endclass
