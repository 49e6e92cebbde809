// Hits and held requests across structural decisions

// Near port handshakes by address, sampled after the memory models
class tb_near_log;

  virtual tb_axi_if vif;
  bit [47:0] read_addr_by_id[int];
  bit [47:0] write_addr_by_id[int];
  bit [47:0] aw_addrs[$];
  bit [47:0] watched[$];
  longint ar_cycles[longint][$];
  longint r_cycles[longint][$];
  longint aw_cycles[longint][$];
  longint b_cycles[longint][$];

  function new(virtual tb_axi_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    ar_cycles.delete();
    r_cycles.delete();
    aw_cycles.delete();
    b_cycles.delete();
  endfunction

  function void note(ref longint cycles[longint][$], input bit [47:0] addr, input longint cycle);
    longint line;
    line = longint'(addr) >> 6;
    if (!cycles.exists(line)) cycles[line] = {};
    cycles[line].push_back(cycle);
  endfunction

  // Record one cycle of the port, with AW paired to the ID of its B
  function void sample(longint cycle);
    if (vif.arvalid && vif.arready) begin
      read_addr_by_id[int'(vif.arid)] = vif.araddr;
      note(ar_cycles, vif.araddr, cycle);
    end
    if (vif.rvalid && vif.rready && read_addr_by_id.exists(int'(vif.rid)))
      note(r_cycles, read_addr_by_id[int'(vif.rid)], cycle);
    if (vif.awvalid && vif.awready) begin
      write_addr_by_id[int'(vif.awid)] = vif.awaddr;
      note(aw_cycles, vif.awaddr, cycle);
    end
    if (vif.bvalid && vif.bready && write_addr_by_id.exists(int'(vif.bid)))
      note(b_cycles, write_addr_by_id[int'(vif.bid)], cycle);
  endfunction

  // First cycle of a list at or after a cycle, or -1
  function longint first_after(ref longint cycles[longint][$], input bit [47:0] addr,
                               input longint from);
    longint line;
    line = longint'(addr) >> 6;
    if (!cycles.exists(line)) return -1;
    foreach (cycles[line][i]) if (cycles[line][i] >= from) return cycles[line][i];
    return -1;
  endfunction

endclass

class tb_retime_test extends tb_pipe_case_test;

  tb_near_log near_log;

  function new(string name, tb_env env);
    super.new(name, env);
    near_log = new(env.near_vif);
  endfunction

  // Sample the near port once per cycle, after the models have driven it
  task start_near_log();
    fork
      forever begin
        @(negedge env.slice_vif.clk);
        #2;
        near_log.sample(env.cycle);
      end
    join_none
  endtask

  function bit [47:0] near_addr(int set, int slot);
    return 48'((longint'(set) * ROW_SLOTS + longint'(slot % int'(ROW_SLOTS))) * 64);
  endfunction

  // Start slot of a tag in the model's layout, or -1
  function int model_start_of(int tag, int set);
    int data0;
    int model_tag;
    int start;
    int key;
    bit [127:0] state;
    env.sb.feed_all();
    for (int i = 0; plc_ref_dump(set, i, data0, model_tag, start, key, state) != 0; i++)
    if (model_tag == tag) return start;
    return -1;
  endfunction

  // Count the requests of one channel that the slice takes while its near channel is stalled
  task measure_stalled_depth(bit write, output int depth);
    int first;
    int quiet;
    int seen;
    first = env.sb.entries.size();
    if (write) env.near_mem.aw_ready_percent = 0;
    else env.near_mem.ar_ready_percent = 0;
    for (int q = 0; q < 32; q++) begin
      if (write)
        void'(env.write(env.addr_of(queue_tag, queue_set, 1), 11, 16'h0, rng.line(), '1));
      else void'(env.read(env.addr_of(queue_tag, queue_set, 0), 10, 16'h0));
    end
    seen  = 0;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge env.slice_vif.clk);
      if (env.sb.entries.size() - first != seen) quiet = 0;
      else quiet++;
      seen = env.sb.entries.size() - first;
    end
    depth = seen;
    env.near_mem.aw_ready_percent = 100;
    env.near_mem.ar_ready_percent = 100;
    env.wait_idle();
    $display("[%0d] %0d %s taken with the near %s channel stalled", env.cycle, depth,
             write ? "writes" : "reads", write ? "AW" : "AR");
    check(depth > 4 && depth < 32, $sformatf(
          "%0d %s taken with the near channel stalled", depth, write ? "writes" : "reads"));
  endtask

endclass

// Hits that wait at the near port while a younger decision evicts their residency
class tb_near_stall_evict_test extends tb_retime_test;

  // Row layout in slot order. Under MAX_AVG the run of the 4-line resident at position 5
  // (rank 7) and R at position 6 (rank 0) has the highest mean rank of every run that
  // covers 64 lines, so a 64-line miss evicts R even right after R was hit. A block miss on
  // line 4 of position 5 evicts R as its neighbor, because no gap holds 64 slots.
  int sizes[8] = '{60, 16, 16, 16, 32, 4, 64, 8};
  int ranks[8] = '{2, 6, 3, 4, 1, 7, 0, 5};
  int r_pos = 6;
  int o_pos = 5;
  int hit_lines[3] = '{0, 1, 2};
  int stalls[4] = '{8, 40, 150, 400};

  int write_depth;
  bit variant_reached[8];
  int reached;
  int rounds;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  function int row_tag(int round, int pos);
    return 1000 + 16 * round + pos;
  endfunction

  // Eight residents in slot order, R with dirty lines 1 to 3, then touched into the ranks
  task build_row(int set, int round);
    int order[$];
    for (int p = 0; p < 8; p++) begin
      env.set_default_fp(lines(0, sizes[p] - 1));
      void'(env.read(env.addr_of(row_tag(round, p), set, 0), 255, spare_hint()));
      env.wait_idle();
    end
    for (int l = 1; l <= 3; l++)
      void'(env.write(env.addr_of(row_tag(round, r_pos), set, l), 254, spare_hint(), rng.line(),
                      '1));
    env.wait_idle();
    for (int rank = 7; rank >= 0; rank--)
      for (int p = 0; p < 8; p++)
        if (ranks[p] == rank) void'(env.read(env.addr_of(row_tag(round, p), set, 0), 253, spare_hint()));
    env.drain();
  endtask

  // kind: 0 super-block miss, 1 block miss. stall: 0 address channel, 1 response held.
  task round_run(int round, int set, bit block, bit write, bit hold_response, int distance,
                 int stall, int ahead);
    int from;
    int miss_order;
    int r_start;
    int hit_orders[$];
    bit [47:0] hit_near[$];
    bit [47:0] miss_addr;
    bit found;
    bit done;
    bit ok;
    bit round_reached;
    longint miss_cycle;
    longint release_cycle;
    longint hit_op;
    longint refill;
    trace_t record;
    int sets[$];
    string label;

    label = $sformatf(
        "round %0d (%s, %s hit, near %s stalled, %0d apart, stall %0d, %0d ahead)",
        round,
        pick(block, "block miss", "super-block miss"),
        pick(write, "write", "read"),
        pick(write, pick(hold_response, "B", "AW"), pick(hold_response, "R", "AR")),
        distance,
        stall,
        ahead
    );
    phase(label);
    build_row(set, round);
    r_start = model_start_of(row_tag(round, r_pos), set);
    foreach (hit_lines[i]) hit_near.push_back(near_addr(set, r_start + hit_lines[i]));
    env.set_default_fp(all_lines());
    near_log.clear();

    // Stall the near channel of the hits
    if (hold_response) begin
      if (write) env.near_mem.hold_writes = 1'b1;
      else foreach (hit_near[i]) env.near_mem.hold_read(hit_near[i]);
    end else begin
      if (write) env.near_mem.aw_ready_percent = 0;
      else env.near_mem.ar_ready_percent = 0;
    end

    // Queue the requests ahead, the hits, the spacers and the miss on one channel
    from = env.sb.entries.size();
    for (int q = 0; q < ahead; q++) begin
      if (write)
        void'(env.write(env.addr_of(queue_tag, queue_set, 1), 11, 16'h0, rng.line(), '1));
      else void'(env.read(env.addr_of(queue_tag, queue_set, 0), 10, 16'h0));
    end
    foreach (hit_lines[i]) begin
      if (write)
        void'(env.write(env.addr_of(row_tag(round, r_pos), set, hit_lines[i]), 20 + i, spare_hint(),
                        rng.line(), i == 1 ? partial_strobes() : '1));
      else void'(env.read(env.addr_of(row_tag(round, r_pos), set, hit_lines[i]), 20 + i, spare_hint()));
    end
    for (int d = 0; d < distance; d++) begin
      if (write)
        void'(env.write(env.addr_of(queue_tag, queue_set, 2), 24 + d, 16'h0, rng.line(), '1));
      else void'(env.read(env.addr_of(queue_tag, queue_set, 0), 24 + d, 16'h0));
    end
    miss_addr = block ? env.addr_of(row_tag(round, o_pos), set, 4) :
        env.addr_of(row_tag(round, 8), set, 4);
    if (write) void'(env.write(miss_addr, 30, spare_hint(), rng.line(), '1));
    else void'(env.read(miss_addr, 30, spare_hint()));

    // Keep the stall until the miss is decided, then for the round's stall length
    wait_accepted_for(from + ahead + 3 + distance + 1, 600, ok);
    miss_order = order_of(miss_addr, from);
    found = 1'b0;
    if (miss_order >= 0) wait_traced(miss_order, 600, found);
    miss_cycle = found ? traced_cycle(miss_order) : -1;
    env.wait_cycles(stall);
    release_cycle = env.cycle;
    env.near_mem.hold_writes = 1'b0;
    foreach (hit_near[i]) env.near_mem.release_read(hit_near[i]);
    env.near_mem.aw_ready_percent = 100;
    env.near_mem.ar_ready_percent = 100;
    env.wait_idle();
    env.drain();
    miss_order = order_of(miss_addr, from);

    // Check the acceptance order and the decision
    for (int i = 0; i < 3; i++)
      hit_orders.push_back(order_of(env.addr_of(row_tag(round, r_pos), set, hit_lines[i]), from));
    check(miss_order >= 0 && hit_orders[2] >= 0 && hit_orders[0] + 1 == hit_orders[1] &&
          hit_orders[1] + 1 == hit_orders[2] && miss_order == hit_orders[2] + distance + 1,
          $sformatf("%s: hits at %p and miss at %0d not %0d apart", label, hit_orders, miss_order,
                    distance));
    found = trace_at(miss_order, record);
    ok = found && int'(record.set) == set && evicts(record, row_tag(round, r_pos)) &&
        (block ? record.kind == TRACE_BM_EVICT : record.kind == TRACE_SB_MISS);
    check(ok, $sformatf("%s: miss at order %0d traced %s, expected it to evict R (tag %0d)", label,
                        miss_order, found ? env.sb.trace_text(record) : "nothing",
                        row_tag(round, r_pos)));

    // Check that every hit met the near port only after the miss was decided, and that the
    // new residency wrote the hit slot only after the hit's own near access completed
    round_reached = miss_cycle >= 0 && miss_cycle < release_cycle;
    foreach (hit_near[i]) begin
      if (hold_response)
        hit_op = write ? near_log.first_after(near_log.b_cycles, hit_near[i], 0) :
            near_log.first_after(near_log.r_cycles, hit_near[i], 0);
      else
        hit_op = write ? near_log.first_after(near_log.aw_cycles, hit_near[i], 0) :
            near_log.first_after(near_log.ar_cycles, hit_near[i], 0);
      if (hit_op < 0 || hit_op <= miss_cycle) round_reached = 1'b0;
      refill = near_log.first_after(near_log.aw_cycles, hit_near[i],
                                    write ? near_log.first_after(near_log.b_cycles, hit_near[i], 0) + 1 :
                                    near_log.first_after(near_log.r_cycles, hit_near[i], 0));
      $display("[%0d] %s: hit of line %0d at slot %0d, miss traced %0d, hit %s %0d, next slot write %0d",
               env.cycle, label, hit_lines[i], r_start + hit_lines[i], miss_cycle,
               pick(hold_response, pick(write, "B", "R"), pick(write, "AW", "AR")), hit_op, refill);
      if (!block || hit_lines[i] == 0)
        check(refill > 0, $sformatf("%s: slot %0d of line %0d never rewritten after the hit", label,
                                    r_start + hit_lines[i], hit_lines[i]));
    end
    if (round_reached) begin
      reached++;
      variant_reached[{hold_response, write, block}] = 1'b1;
    end else begin
      $display("[%0d] %s: the hits did not wait at the near port across the miss", env.cycle,
               label);
    end
    rounds++;

    // Read R back from far memory and the new lines, then compare the layout
    for (int l = 0; l < 4; l++) void'(env.read(env.addr_of(row_tag(round, r_pos), set, l), 40, spare_hint()));
    for (int l = 0; l < 8; l++) void'(env.read(miss_addr + 48'(l * 64) - 48'(4 * 64), 41, spare_hint()));
    env.wait_idle();
    sets = '{set};
    compare_sets(sets);
  endtask

  task body();
    int round;
    int ahead;
    int set;
    int top;
    bit block;
    bit write;
    bit hold_response;
    if (!needs_default_lines()) return;
    if (TAGS != 8) begin
      check(1'b0, $sformatf("%s needs TAGS = 8", name));
      return;
    end
    start_near_log();
    env.near_mem.read_jitter = 0;
    env.set_policy(1);
    measure_near_depth(0);
    send_write(queue_tag, queue_set, 1, 11, '1);
    send_write(queue_tag, queue_set, 2, 11, '1);
    measure_stalled_depth(1'b1, write_depth);
    reached = 0;
    rounds = 0;
    round = 0;
    for (int variant = 0; variant < 8; variant++) begin
      block = variant[0];
      write = variant[1];
      hold_response = variant[2];
      for (int distance = 0; distance < 4; distance++) begin
        set = 1 + round;
        // Fill the near queue to 0 to 2 below the last request the stall lets in
        top = (write ? write_depth : near_depth) - 4 - distance;
        case ((distance + variant) % 4)
          0: ahead = 0;
          1: ahead = top;
          2: ahead = top - 1;
          default: ahead = top - 2;
        endcase
        if (hold_response || ahead < 0) ahead = 0;
        round_run(round, set, block, write, hold_response, distance, stalls[(round / 4 + distance) % 4],
                  ahead);
        round++;
      end
    end
    $display("[%0d] %0d of %0d rounds held the hits at the near port across the evicting decision",
             env.cycle, reached, rounds);
    check(reached >= rounds / 2, $sformatf(
          "only %0d of %0d rounds held the hits at the near port across the decision", reached,
          rounds));
    foreach (variant_reached[v])
      check(variant_reached[v], $sformatf(
            "no %s round with %s hits and the near %s stalled held the hits across the decision",
            v[0] ? "block-miss" : "super-block-miss", v[1] ? "write" : "read",
            v[2] ? "response" : "address channel"));
  endtask

endclass

// Requests held on a fetching super-block that arrive as its fetch completes
class tb_held_at_finish_test extends tb_retime_test;

  int fillers[5] = '{0, 20, 28, 31, 32};
  int near_full_rounds;
  int full_rounds;
  int close_rounds;
  int held_rounds;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Hold a 16-line fill and queue partial writes to its lines, which wait in the hold queue
  task hold_filler(int set, int tag, int count, output bit [47:0] lines_held[$],
                   output int orders[$]);
    int from;
    env.set_default_fp(lines(0, 15));
    lines_held.delete();
    orders.delete();
    for (int l = 0; l < 16; l++) begin
      lines_held.push_back(env.addr_of(tag, set, l));
      env.far_mem.hold_read(lines_held[l]);
    end
    from = env.sb.entries.size();
    void'(env.read(lines_held[0], 160, spare_hint()));
    env.wait_accepted(from + 1);
    for (int k = 0; k < count; k++)
      void'(env.write(lines_held[1+k%15], 161 + k % 60, spare_hint(), rng.line(), partial_strobes()));
    env.wait_accepted(from + 1 + count);
    for (int k = 1; k <= count; k++) orders.push_back(from + k);
  endtask

  // Send partial writes and reads to the last line, one every gap cycles
  task stream_line(bit [47:0] addr, int count, int gap, int first_id);
    for (int k = 0; k < count; k++) begin
      if (k % 2 == 0)
        void'(env.write(addr, first_id + k % 40, spare_hint(), rng.line(), partial_strobes()));
      else void'(env.read(addr, first_id + k % 40, spare_hint()));
      env.wait_cycles(gap);
    end
  endtask

  function int backlog();
    return env.master.read_queue.size() + env.master.write_queue.size() +
        int'(env.master.ar_txn != null) + int'(env.master.aw_txn != null);
  endfunction

  task round_run(int round, int filler, int slack, int gap);
    int filler_set;
    int set;
    int tag;
    int from;
    int stream_from;
    int count;
    int delay;
    int held_at_finish;
    int waiting;
    int close;
    int held_before;
    int early_acks;
    int filler_orders[$];
    bit [47:0] filler_lines[$];
    bit [47:0] last;
    bit [47:0] fetch[$];
    bit done;
    bit stalled;
    bit released;
    bit streamed;
    longint last_r;
    longint last_accept;
    longint start;
    tb_mem_read read;
    string label;

    filler_set = 1 + 2 * round;
    set = 2 + 2 * round;
    tag = 300 + round;

    // Size the stream so that the hold queue ends full less the slack, or over-full
    count = HOLD_ENTRIES - filler - slack;
    if (slack == 3) count += 6;
    if (count < 2) count = 2;
    delay = count * gap - 2 + 2 * slack;
    if (delay < 0) delay = 0;
    label = $sformatf(
        "round %0d (%0d filler entries, %0d to the last line, gap %0d, release after %0d)",
        round,
        filler,
        count,
        gap,
        delay
    );
    phase(label);

    // Occupy the hold queue with a fill that stays held
    if (filler > 0) hold_filler(filler_set, 290 + round, filler, filler_lines, filler_orders);

    // Miss on line 0 with all 16 far reads held
    env.set_default_fp(lines(0, 15));
    for (int l = 0; l < 16; l++) begin
      fetch.push_back(env.addr_of(tag, set, l));
      env.far_mem.hold_read(fetch[l]);
    end
    last = fetch[15];
    env.far_mem.plan_reads(last, '{env.far_mem.read_latency});
    from = env.sb.entries.size();
    void'(env.read(fetch[0], 1, spare_hint()));
    start = env.cycle;
    while (env.far_mem.planned_count(last) == 0 && env.cycle - start < 2000)
      @(posedge env.slice_vif.clk);
    check(env.far_mem.planned_count(last) != 0, $sformatf(
          "%s: far read of line 15 never issued", label));

    // Partial writes and reads to lines 1 to 14, then release lines 0 to 14 one at a time
    for (int l = 1; l < 15; l++) begin
      void'(env.write(fetch[l], 2 + l, spare_hint(), rng.line(), partial_strobes()));
      void'(env.read(fetch[l], 2 + l, spare_hint()));
    end
    env.wait_cycles(40);
    for (int l = 0; l < 15; l++) begin
      env.far_mem.release_read(fetch[l]);
      env.wait_cycles(3);
    end

    // Let them drain, unless the filler leaves no room for them until it is released
    start = env.cycle;
    while ((backlog() != 0 || env.sb.entries.size() < from + 29) && env.cycle - start < 1000)
      @(posedge env.slice_vif.clk);
    for (int i = from; i < from + 29 && i < env.sb.entries.size(); i++) wait_answered(i, 100, done);

    // Stream to line 15 and release its fill while the last requests arrive
    stream_from = env.sb.entries.size();
    released = 1'b0;
    streamed = 1'b0;
    fork
      begin
        env.wait_cycles(delay);
        env.far_mem.release_read(last);
        released = 1'b1;
      end
      begin
        stream_line(last, count, gap, 40);
        streamed = 1'b1;
      end
    join_none
    start = env.cycle;
    while ((env.far_mem.planned_read(
        last, 0
    ) == null || env.far_mem.planned_read(
        last, 0
    ).done_cycle < 0) && env.cycle - start < 4000)
      @(posedge env.slice_vif.clk);
    read = env.far_mem.planned_read(last, 0);
    last_r = read != null ? read.done_cycle : -1;
    check(last_r >= 0, $sformatf("%s: far R of line 15 never returned", label));

    // Count the held requests still open when the last line arrived
    held_at_finish = 0;
    last_accept = -1;
    foreach (filler_orders[i]) if (!env.sb.entries[filler_orders[i]].done) held_at_finish++;
    for (int i = stream_from; i < env.sb.entries.size(); i++) begin
      if (env.sb.entries[i].accept_cycle > last_r) continue;
      last_accept = env.sb.entries[i].accept_cycle;
      if (!env.sb.entries[i].done || env.sb.entries[i].done_cycle > last_r) held_at_finish++;
    end
    waiting = backlog();
    stalled = waiting != 0 && last_r - last_accept > 8;
    while (!released || !streamed) @(posedge env.slice_vif.clk);

    // Release the filler after the fetch has finished
    env.wait_cycles(200);
    foreach (filler_lines[i]) env.far_mem.release_read(filler_lines[i]);
    env.wait_idle();

    // Check the writes held on line 15 and count the requests accepted around its arrival
    close = 0;
    held_before = 0;
    early_acks = 0;
    for (int i = stream_from; i < env.sb.entries.size(); i++) begin
      if (env.sb.entries[i].addr != last) continue;
      if (env.sb.entries[i].accept_cycle >= last_r - 4 && env.sb.entries[i].accept_cycle <= last_r + 4)
        close++;
      if (env.sb.entries[i].accept_cycle < last_r) held_before++;
      if (env.sb.entries[i].kind == ENTRY_WRITE && env.sb.entries[i].accept_cycle < last_r &&
          env.sb.entries[i].done_cycle <= last_r)
        early_acks++;
    end
    $display(
        "[%0d] %s: line 15 R at %0d, %0d held requests open, %0d waiting%s, %0d to line 15 accepted before it, %0d within 4 cycles",
        env.cycle, label, last_r, held_at_finish, waiting, pick(stalled, " with acceptance stalled", ""),
        held_before, close);
    check(early_acks == 0, $sformatf(
          "%s: %0d partial writes to line 15 acknowledged before its fill arrived", label, early_acks));
    if (held_before != 0) held_rounds++;
    if (close != 0) close_rounds++;
    if (stalled || held_at_finish >= HOLD_ENTRIES) full_rounds++;
    else if (held_at_finish >= HOLD_ENTRIES - 4) near_full_rounds++;
  endtask

  task body();
    int round;
    if (!needs_default_lines()) return;
    close_rounds = 0;
    held_rounds = 0;
    full_rounds = 0;
    near_full_rounds = 0;
    round = 0;
    foreach (fillers[f]) begin
      for (int slack = 0; slack < 4; slack++) begin
        round_run(round, fillers[f], slack, 1 + (slack + f) % 2);
        round++;
      end
    end
    $display(
        "[%0d] %0d rounds: %0d held requests to the last line at its fill, %0d accepted one within 4 cycles of it, %0d finished with the hold queue full and %0d near full",
        env.cycle, round, held_rounds, close_rounds, full_rounds, near_full_rounds);
    check(close_rounds >= round / 2, $sformatf(
          "only %0d of %0d rounds accepted a request to the last line as its fill arrived",
          close_rounds, round));
    check(held_rounds >= round / 2, $sformatf(
          "only %0d of %0d rounds held a request to the last line when its fill arrived",
          held_rounds, round));
    check(full_rounds != 0, "no round finished with the hold queue full");
    check(near_full_rounds != 0, "no round finished with the hold queue near full");
  endtask

endclass

// Upstream R handshakes of one round, sampled like the near port
class tb_response_log;

  virtual tb_axi_if vif;
  longint cycles[$];
  int ids[$];
  bit [1:0] resps[$];
  bit [511:0] data[$];

  function new(virtual tb_axi_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    cycles.delete();
    ids.delete();
    resps.delete();
    data.delete();
  endfunction

  function void sample(longint cycle);
    if (!vif.rvalid || !vif.rready) return;
    cycles.push_back(cycle);
    ids.push_back(int'(vif.rid));
    resps.push_back(vif.rresp);
    data.push_back(vif.rdata);
  endfunction

endclass

// Reads answered SLVERR for a failed far read, mixed with hits of the same IDs whose near
// reads are stalled
class tb_fail_behind_hits_test extends tb_retime_test;

  // Hits of ID A on lines 0 and 2, of ID B on line 1, and one younger hit of each
  int id_a = 60;
  int id_b = 61;
  int stalls[4] = '{8, 40, 150, 400};
  int failed_line = 3;
  int last_line = 15;

  tb_response_log up_log;
  bit kind_reached[4];
  int reached;
  int rounds;

  function new(string name, tb_env env);
    super.new(name, env);
    up_log = new(env.up_vif);
    env.compare_dump = 1'b0;
  endfunction

  task start_up_log();
    fork
      forever begin
        @(negedge env.slice_vif.clk);
        #2;
        up_log.sample(env.cycle);
      end
    join_none
  endtask

  // Wait for a far read error or a held far read, with a limit in cycles
  task wait_far_error(int baseline, int limit);
    longint start;
    start = env.cycle;
    while (env.far_mem.read_errors <= baseline && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
  endtask

  task wait_far_held(bit [47:0] addr, int limit);
    longint start;
    start = env.cycle;
    while (!env.far_mem.read_held(addr) && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
  endtask

  task wait_repair(int baseline, int limit);
    longint start;
    start = env.cycle;
    while (ksb.repairs <= baseline && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
  endtask

  function longint last_repair_cycle();
    for (int i = ssb.traced.size() - 1; i >= 0; i--)
    if (ssb.traced[i].kind == TRACE_REPAIR) return ssb.traced_cycle[i];
    return -1;
  endfunction

  function bit round_answered(int from, int count);
    if (env.sb.entries.size() < from + count) return 1'b0;
    for (int i = from; i < from + count; i++) if (!env.sb.entries[i].done) return 1'b0;
    return 1'b1;
  endfunction

  // Name the entry of a round that a response of one ID carries, -1 for none and -2 for
  // more than one
  function int carried_entry(int orders[$], bit [1:0] resp, bit [511:0] rdata);
    int carrier;
    carrier = -1;
    foreach (orders[i]) begin
      tb_entry entry;
      entry = env.sb.entries[orders[i]];
      if (resp != 2'(entry.expected_resp)) continue;
      if (resp == RESP_OKAY && rdata != entry.expected_data) continue;
      if (carrier >= 0) return -2;
      carrier = i;
    end
    return carrier;
  endfunction

  // Check that the responses of one ID came in the acceptance order of its requests
  function void check_id_order(string label, int id, int orders[$]);
    int carried[$];
    int index;
    string text;
    foreach (up_log.ids[i]) begin
      if (up_log.ids[i] != id) continue;
      index = carried_entry(orders, up_log.resps[i], up_log.data[i]);
      carried.push_back(index);
      text = {text, $sformatf(" %0d@%0d", index < 0 ? index : orders[index], up_log.cycles[i])};
    end
    $display("[%0d] %s: ID %0d requests %p answered as%s", env.cycle, label, id, orders, text);
    check(carried.size() == orders.size(), $sformatf(
          "%s: %0d responses on ID %0d, expected %0d", label, carried.size(), id, orders.size()));
    foreach (carried[i]) begin
      check(carried[i] != -2, $sformatf(
            "%s: response %0d of ID %0d matches more than one request", label, i, id));
      check(carried[i] == i, $sformatf(
            "%s: response %0d of ID %0d carries %s, expected the answer of order %0d", label, i, id,
            carried[i] >= 0 ? $sformatf("the answer of order %0d", orders[carried[i]]) :
            "no request's answer", i < orders.size() ? orders[i] : -1));
    end
  endfunction

  // Cycle of the stalled near handshake of a hit, or -1
  function longint stalled_handshake(bit hold_response, bit [47:0] near);
    return hold_response ? near_log.first_after(near_log.r_cycles, near, 0) :
        near_log.first_after(near_log.ar_cycles, near, 0);
  endfunction

  // kind bit 0: near R held instead of near AR stalled. kind bit 1: the failing far read
  // returns while the hits wait instead of before the failing reads are sent.
  task round_run(int round, int kind, int distance, int stall);
    int hit_set;
    int fetch_set;
    int hit_tag;
    int fetch_tag;
    int hit_start;
    int errors_before;
    int repairs_before;
    int from;
    int count;
    int orders_a[$];
    int orders_b[$];
    int hit_orders[$];
    int fail_orders[$];
    int hit_ids[$];
    bit [47:0] hit_near[$];
    bit [47:0] addrs[$];
    int ids[$];
    bit [47:0] failed;
    bit [47:0] last;
    bit [47:0] near;
    bit hold_response;
    bit pending;
    bit ok;
    bit round_reached;
    longint error_cycle;
    longint handshake;
    longint release_cycle;
    longint repair_cycle;
    longint start;
    tb_entry entry;
    string label;

    hold_response = kind[0];
    pending = kind[1];
    hit_set = 2 + 2 * round;
    fetch_set = 3 + 2 * round;
    hit_tag = 2000 + round;
    fetch_tag = 2100 + round;
    failed = env.addr_of(fetch_tag, fetch_set, failed_line);
    last = env.addr_of(fetch_tag, fetch_set, last_line);
    label = $sformatf("round %0d (near %s stalled, far read %s, %0d apart, stall %0d)", round,
                      pick(hold_response, "R", "AR"),
                      pick(pending, "failing behind the reads", "failed ahead of the reads"),
                      distance, stall);
    phase(label);

    // Make the 16-line resident of the hits
    env.set_default_fp(lines(0, 15));
    void'(env.read(env.addr_of(hit_tag, hit_set, 0), 255, spare_hint()));
    env.wait_idle();
    env.drain();
    hit_start = model_start_of(hit_tag, hit_set);
    check(hit_start >= 0, $sformatf("%s: tag %0d not resident in set %0d", label, hit_tag, hit_set));

    // Fetch a super-block whose line 3 fails, with its last line held so no repair is decided
    errors_before = env.far_mem.read_errors;
    repairs_before = ksb.repairs;
    ksb.fail_far_read(failed);
    env.far_mem.hold_read(last);
    if (pending) env.far_mem.hold_read(failed);
    void'(env.read(env.addr_of(fetch_tag, fetch_set, 0), 90, spare_hint()));
    wait_far_held(last, 2000);
    if (pending) wait_far_held(failed, 2000);
    else wait_far_error(errors_before, 2000);
    check(env.far_mem.read_held(last), $sformatf("%s: far read of line 15 not held", label));
    check(ksb.repairs == repairs_before, $sformatf("%s: repair step decided before the fetch ended",
                                                   label));
    check(pending ? env.far_mem.read_held(failed) : env.far_mem.read_errors == errors_before + 1,
          $sformatf("%s: far read of line 3 %s", label, pending ? "not held" : "did not fail"));

    // Stall the near reads of the older hits
    near_log.clear();
    up_log.clear();
    if (hold_response)
      for (int l = 0; l < 3; l++) env.near_mem.hold_read(near_addr(hit_set, hit_start + l));
    else env.near_mem.ar_ready_percent = 0;

    // Queue older hits, spacers on other IDs, the failing reads, then younger hits
    addrs = '{env.addr_of(hit_tag, hit_set, 0), env.addr_of(hit_tag, hit_set, 1),
              env.addr_of(hit_tag, hit_set, 2)};
    ids = '{id_a, id_b, id_a};
    for (int d = 0; d < distance; d++) begin
      addrs.push_back(env.addr_of(queue_tag, queue_set, 0));
      ids.push_back(70 + d);
    end
    addrs.push_back(failed);
    ids.push_back(id_a);
    addrs.push_back(failed);
    ids.push_back(id_b);
    addrs.push_back(env.addr_of(hit_tag, hit_set, 4));
    ids.push_back(id_a);
    addrs.push_back(env.addr_of(hit_tag, hit_set, 5));
    ids.push_back(id_b);
    count = addrs.size();
    from = env.sb.entries.size();
    foreach (addrs[i]) void'(env.read(addrs[i], ids[i], spare_hint()));
    wait_accepted_for(from + count, 600, ok);

    // Let the far read fail while the hits wait
    if (pending) begin
      env.far_mem.release_read(failed);
      wait_far_error(errors_before, 2000);
    end
    error_cycle = env.far_mem.injected.size() != 0 ? env.far_mem.injected[$].cycle : -1;

    // Finish the fetch, which releases the failing reads and decides the repair step, then
    // keep the stall for its length
    env.far_mem.release_read(last);
    wait_repair(repairs_before, 3000);
    repair_cycle = ksb.repairs > repairs_before ? last_repair_cycle() : -1;
    env.wait_cycles(stall);
    release_cycle = env.cycle;
    for (int l = 0; l < 3; l++) env.near_mem.release_read(near_addr(hit_set, hit_start + l));
    env.near_mem.ar_ready_percent = 100;
    start = env.cycle;
    while (!round_answered(from, count) && env.cycle - start < 4000) @(posedge env.slice_vif.clk);
    env.wait_idle();
    env.drain();
    env.sb.feed_all();

    // Check the acceptance order and the answers against the model and the rules
    check(env.sb.entries.size() >= from + count, $sformatf(
          "%s: %0d of %0d requests accepted", label, env.sb.entries.size() - from, count));
    if (env.sb.entries.size() < from + count) return;
    foreach (addrs[i]) begin
      entry = env.sb.entries[from+i];
      check(entry.kind == ENTRY_READ && entry.addr == addrs[i] && int'(entry.id) == ids[i],
            $sformatf("%s: order %0d is not the read of %h on ID %0d", label, from + i, addrs[i],
                      ids[i]));
      if (ids[i] == id_a) orders_a.push_back(from + i);
      if (ids[i] == id_b) orders_b.push_back(from + i);
      if (addrs[i] == failed) begin
        fail_orders.push_back(from + i);
        check(entry.expected_resp == int'(RESP_SLVERR), $sformatf(
              "%s: model answers the read of failed line 3 at order %0d OKAY", label, from + i));
        check(entry.done && entry.resp == RESP_SLVERR, $sformatf(
              "%s: read of failed line 3 at order %0d answered %0d, expected SLVERR", label,
              from + i, entry.resp));
      end else begin
        check(entry.expected_resp == int'(RESP_OKAY) && entry.done && entry.resp == RESP_OKAY,
              $sformatf("%s: hit at order %0d answered %0d, model %0d", label, from + i, entry.resp,
                        entry.expected_resp));
      end
    end
    check(env.far_mem.read_errors == errors_before + 1, $sformatf(
          "%s: %0d far read errors given, expected 1", label, env.far_mem.read_errors - errors_before));
    check(ksb.repairs == repairs_before + 1, $sformatf(
          "%s: %0d repair steps traced, expected 1", label, ksb.repairs - repairs_before));

    // Check the order per ID from the responses themselves
    check_id_order(label, id_a, orders_a);
    check_id_order(label, id_b, orders_b);

    // The round counts when each failing read was accepted, and the repair step that follows
    // its release was traced, before the stalled near handshake of every older hit of its ID
    round_reached = error_cycle >= 0 && repair_cycle >= 0;
    for (int l = 0; l < 3; l++) begin
      near = near_addr(hit_set, hit_start + l);
      handshake = stalled_handshake(hold_response, near);
      entry = env.sb.entries[from+l];
      foreach (fail_orders[f])
        if (env.sb.entries[fail_orders[f]].id == entry.id &&
            env.sb.entries[fail_orders[f]].accept_cycle >= handshake)
          round_reached = 1'b0;
      if (handshake < 0 || handshake <= error_cycle || handshake <= repair_cycle) round_reached = 1'b0;
      $display("[%0d] %s: hit of line %0d (ID %0d) near %s at %0d", env.cycle, label, l, entry.id,
               pick(hold_response, "R", "AR"), handshake);
    end
    foreach (fail_orders[f])
      $display("[%0d] %s: failing read %0d (ID %0d) accepted %0d, answered %0d", env.cycle, label,
               fail_orders[f], env.sb.entries[fail_orders[f]].id,
               env.sb.entries[fail_orders[f]].accept_cycle,
               env.sb.entries[fail_orders[f]].done_cycle);
    $display("[%0d] %s: far read failed at %0d, repair traced at %0d, near released at %0d",
             env.cycle, label, error_cycle, repair_cycle, release_cycle);
    if (round_reached) begin
      reached++;
      kind_reached[kind] = 1'b1;
    end else begin
      $display("[%0d] %s: the failing reads were not accepted while the older hits waited",
               env.cycle, label);
    end
    rounds++;
  endtask

  task body();
    int round;
    if (!needs_default_lines()) return;
    start_near_log();
    start_up_log();
    env.near_mem.read_jitter = 0;
    measure_near_depth(0);
    check(near_depth >= 10, $sformatf(
          "%0d reads taken with the near AR channel stalled, a round needs 10", near_depth));
    reached = 0;
    rounds = 0;
    round = 0;
    for (int kind = 0; kind < 4; kind++) begin
      for (int distance = 0; distance < 4; distance++) begin
        round_run(round, kind, distance, stalls[(round / 4 + distance) % 4]);
        round++;
      end
    end

    // Close the error accounting
    env.drain();
    check(env.far_mem.armed_faults() == 0, $sformatf(
          "%0d far read errors armed and never given", env.far_mem.armed_faults()));
    check(plc_ref_armed_far_reads() == 0, $sformatf(
          "%0d armed far read errors on lines no decision read", plc_ref_armed_far_reads()));
    check(plc_ref_repairs_pending() == 0, $sformatf(
          "%0d far read errors without a repair step", plc_ref_repairs_pending()));
    env.counter_adjust['h13C] = int'(env.far_mem.read_errors);
    $display("[%0d] %0d of %0d rounds accepted the failing reads while the older hits waited",
             env.cycle, reached, rounds);
    check(reached >= rounds / 2, $sformatf(
          "only %0d of %0d rounds accepted the failing reads while the older hits waited", reached,
          rounds));
    foreach (kind_reached[k])
      check(kind_reached[k], $sformatf(
            "no round with the near %s stalled and the far read %s reached the order",
            k[0] ? "R" : "AR", k[1] ? "failing behind the reads" : "failed ahead of the reads"));
  endtask

endclass
