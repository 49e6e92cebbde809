// Attach limit tests

class tb_attach_limit_test extends tb_pipe_case_test;

  int first_trace;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Cycle of the super-block miss trace of (tag, set) for the entry at order, or -1
  function longint miss_trace_cycle(int tag, int set, int order);
    trace_t record;
    for (int i = first_trace; i < env.sb.trace_log.size(); i++) begin
      record = trace_t'(env.sb.trace_log[i]);
      if (record.kind == TRACE_SB_MISS && int'(record.set) == set && int'(record.tag) == tag &&
          int'(record.order) == order)
        return env.cycle;
    end
    return -1;
  endfunction

  // Fill the set with other residents, with a dirty line in each
  task prefill(int tag, int set);
    for (int t = 1; t <= TAGS; t++) begin
      void'(env.read(env.addr_of(tag + t, set, 0), 12, env.fresh_hint()));
      void'(env.write(
          env.addr_of(tag + t, set, 1), 13, env.fresh_hint(), rng.line(), rng.strobes()
      ));
    end
    env.wait_idle();
  endtask

  // One super-block miss with more footprint requests behind it than can attach
  task round(int tag, int set, int demanded, bit first);
    bit [47:0] demanded_addr;
    bit [47:0] address;
    bit [63:0] footprint;
    int others[$];
    int miss;
    int count;
    int reads;
    int writes;
    int line;
    int in_flight;
    longint trace_cycle;
    longint start;
    int write_lines[$];
    bit [63:0] write_strobes[$];

    phase($sformatf("round in set %0d, tag %0d, demanded line %0d", set, tag, demanded));

    // Keep the placement in flight: it evicts a dirty resident while every victim group
    // waits for a held far B
    prefill(tag, set);
    fill_victim_groups(32, first);
    first_trace = env.sb.trace_log.size();

    // Footprint lines other than the demanded one
    footprint = lines(0, 31);
    footprint[demanded] = 1'b1;
    for (int j = 0; j < SB_LINES; j++) if (footprint[j] && j != demanded) others.push_back(j);

    // Send the miss with its demanded far read held
    demanded_addr = env.addr_of(tag, set, demanded);
    env.far_mem.hold_read(demanded_addr);
    miss = env.sb.entries.size();
    void'(env.read(demanded_addr, 1, env.fresh_hint()));
    env.wait_accepted(miss + 1);

    // Queue reads over 16 lines, so half of them are read twice
    reads = 24;
    for (int i = 0; i < reads; i++) begin
      line = others[(i*3)%16];
      void'(env.read(env.addr_of(tag, set, line), 2 + i % 4, env.fresh_hint()));
    end

    // Queue full and partial writes, three of them to one line
    write_lines = '{
        others[3],
        others[3],
        others[3],
        others[20],
        others[21],
        others[21],
        others[9],
        others[27]
    };
    write_strobes = '{
        64'h00FF_00FF_00FF_00FF,
        '1,
        64'hF0F0_0000_0000_0F0F,
        '1,
        rng.strobes(),
        '1,
        rng.strobes(),
        '1
    };
    writes = write_lines.size();
    foreach (write_lines[i]) begin
      address = env.addr_of(tag, set, write_lines[i]);
      void'(env.write(address, 8 + i % 3, env.fresh_hint(), rng.line(), write_strobes[i]));
    end

    // Count the requests accepted while the placement waits for a victim group
    wait_quiet(300);
    in_flight = env.sb.entries.size() - miss - 1;
    $display("[%0d] %s: %0d of %0d requests accepted and %0d placements traced with the far B held",
             env.cycle, name, in_flight, reads + writes, miss_trace_cycle(tag, set, miss) >= 0);
    check(miss_trace_cycle(tag, set, miss) < 0, "miss traced while every victim group is busy");
    check(in_flight > int'(HOLD_ENTRIES) / 2, $sformatf(
          "only %0d footprint requests accepted during the placement, the attach limit is %0d",
          in_flight,
          HOLD_ENTRIES / 2
          ));

    // Free the victim groups and wait for the placement's trace
    env.far_mem.hold_writes = 1'b0;
    start = env.cycle;
    trace_cycle = -1;
    while (trace_cycle < 0 && env.cycle - start < 3000) begin
      @(posedge env.slice_vif.clk);
      trace_cycle = miss_trace_cycle(tag, set, miss);
    end
    check(trace_cycle >= 0, $sformatf("no super-block miss traced for tag %0d set %0d", tag, set));
    $display("[%0d] %s: miss accepted at %0d, traced at %0d", env.cycle, name,
             env.sb.entries[miss].accept_cycle, trace_cycle);

    // Keep the demanded read held while the rest is accepted and the other fills arrive
    env.wait_accepted(miss + 1 + reads + writes);
    $display("[%0d] %s: last footprint request accepted at %0d", env.cycle, name,
             env.sb.entries[miss+reads+writes].accept_cycle);
    env.wait_cycles(400);
    check(env.far_mem.read_held(demanded_addr), "far read of the demanded line is not held");
    check(!env.sb.entries[miss].done, "demanded read answered while its far read is held");
    count = 0;
    for (int i = miss + 1; i < env.sb.entries.size(); i++) if (env.sb.entries[i].done) count++;
    $display("[%0d] %s: %0d of %0d footprint requests answered with the demanded line held",
             env.cycle, name, count, reads + writes);

    // Release the demanded line and let everything finish
    phase("release the demanded line");
    env.far_mem.release_read(demanded_addr);
    env.wait_idle();
    check(env.sb.entries[miss].done, "demanded read not answered after the release");
  endtask

  task body();
    if (!needs_default_lines()) return;
    env.set_default_fp(lines(0, 31));
    round(3, 12, 0, 1'b1);
    round(5, 13, 9, 1'b0);
    round(7, 14, 40, 1'b0);
    env.drain();
  endtask

endclass
