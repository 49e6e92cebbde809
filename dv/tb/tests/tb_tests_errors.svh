// Memory error tests

// Scoreboard that knows which responses an injected error changes
class tb_error_scoreboard extends tb_scoreboard;

  // Requests answered SLVERR by rule
  bit expect_slverr[int];

  // Accept any response code and skip data until the next reset
  bit loose;

  // Lines undefined from an acceptance order on, and full writes that define them again
  int undefined_from[longint][$];
  int full_writes[longint][$];

  // Repair steps traced, those that found their super-block gone, and the far read errors
  // armed in both models
  int repairs;
  int repairs_empty;
  bit [47:0] far_read_faults[$];

  // Near read errors on hits, by near line, not yet answered upstream
  longint near_line_of[longint];
  int near_errors_open[longint];
  int near_seen;
  int far_seen;

  longint slverr_reads;
  longint slverr_writes;

  function new(virtual tb_axi_if up, virtual tb_apb_if apb, virtual tb_slice_if slice,
               tb_mem_model near_mem, tb_mem_model far_mem);
    super.new(up, apb, slice, near_mem, far_mem);
  endfunction

  virtual function void reset();
    super.reset();
    expect_slverr.delete();
    loose = 1'b0;
    undefined_from.delete();
    full_writes.delete();
    repairs = 0;
    repairs_empty = 0;
    far_read_faults.delete();
    near_line_of.delete();
    near_errors_open.delete();
    near_seen = 0;
    far_seen = 0;
    slverr_reads = 0;
    slverr_writes = 0;
  endfunction

  function int tag_of(bit [47:0] addr);
    return int'(longint'(addr) >> (9 + LINE_W + SET_W));
  endfunction

  // Name a line by its far address, because the slice ignores the slice select bits it is sent
  function longint line_key(bit [47:0] addr);
    addr[6+LINE_W+:3] = far_mem.slice_id;
    return longint'(addr) >> 6;
  endfunction

  // A near write of upstream data failed, so the write gets SLVERR and its line is undefined
  function void near_write_failed(int order, bit [47:0] addr);
    expect_slverr[order] = 1'b1;
    undefined_from[line_key(addr)].push_back(order + 1);
  endfunction

  // Take in the errors the memory models gave since the last call
  function void absorb();
    tb_mem_error record;
    longint line_addr;
    int from;
    while (near_seen < near_mem.injected.size()) begin
      record = near_mem.injected[near_seen++];
      if (!record.read) continue;
      line_addr = longint'(record.addr) >> 6;
      if (near_errors_open.exists(line_addr)) near_errors_open[line_addr]++;
      else near_errors_open[line_addr] = 1;
    end

    // Date a failed write-back from its decision, or from the start when it is unknown
    while (far_seen < far_mem.injected.size()) begin
      record = far_mem.injected[far_seen++];
      if (record.read) continue;
      from = 0;
      foreach (writebacks[i]) if (writebacks[i].write == record.write) from = writebacks[i].order;
      undefined_from[longint'(record.addr)>>6].push_back(from);
    end
  endfunction

  // A read at order sees defined data unless an error came before it and no full write since
  function bit data_defined(longint line_addr, int order);
    int from;
    from = -1;
    if (!undefined_from.exists(line_addr)) return 1'b1;
    foreach (undefined_from[line_addr][i])
    if (undefined_from[line_addr][i] <= order && undefined_from[line_addr][i] > from)
      from = undefined_from[line_addr][i];
    if (from < 0) return 1'b1;
    if (full_writes.exists(line_addr))
      foreach (full_writes[line_addr][i])
      if (full_writes[line_addr][i] >= from && full_writes[line_addr][i] < order) return 1'b1;
    return 1'b0;
  endfunction

  // Arm a far read error in the memory and in the model, for the next read of the line
  function void fail_far_read(bit [47:0] addr);
    far_mem.fail_read(addr);
    plc_ref_fail_far_read(line_key(addr));
    far_read_faults.push_back(addr);
  endfunction

  function bit take_near_error(longint line_addr);
    longint near_line;
    if (!near_line_of.exists(line_addr)) return 1'b0;
    near_line = near_line_of[line_addr];
    if (!near_errors_open.exists(near_line) || near_errors_open[near_line] == 0) return 1'b0;
    near_errors_open[near_line]--;
    return 1'b1;
  endfunction

  function int open_near_errors();
    int count;
    absorb();
    count = 0;
    foreach (near_errors_open[i]) count += near_errors_open[i];
    return count;
  endfunction

  // Note full writes, which define a line again after a near or far write error
  virtual function void feed_entry(tb_entry entry);
    if (entry.kind == ENTRY_WRITE && entry.strb == '1)
      full_writes[line_key(entry.addr)].push_back(entry.order);
    super.feed_entry(entry);
  endfunction

  virtual function void check_read(tb_entry entry, int id);
    longint line_addr;
    absorb();
    line_addr = line_key(entry.addr);
    if (loose) begin
      check((up.rresp == RESP_OKAY || up.rresp == RESP_SLVERR) && up.rlast, $sformatf(
            "read %0d (ID %0d, %h) RRESP %0d RLAST %0d",
            entry.order,
            id,
            entry.addr,
            up.rresp,
            up.rlast
            ));
      return;
    end

    // Check the reads that an error must fail, the model's far read errors among them
    if (expect_slverr.exists(entry.order) || entry.expected_resp == int'(RESP_SLVERR)) begin
      check(up.rresp == RESP_SLVERR && up.rlast, $sformatf(
            "read %0d (ID %0d, %h) RRESP %0d RLAST %0d, expected SLVERR after a memory error",
            entry.order,
            id,
            entry.addr,
            up.rresp,
            up.rlast
            ));
      if (up.rresp == RESP_OKAY && entry.expected_resp == int'(RESP_OKAY))
        check(up.rdata == entry.expected_data, $sformatf(
              "read %0d (ID %0d, %h) answered OKAY with wrong data", entry.order, id, entry.addr));
      void'(take_near_error(line_addr));
      slverr_reads++;
      return;
    end

    // Accept SLVERR on a hit whose near read failed
    if (up.rresp == RESP_SLVERR && take_near_error(line_addr)) begin
      check(up.rlast, $sformatf("read %0d (ID %0d) SLVERR without RLAST", entry.order, id));
      slverr_reads++;
      return;
    end

    if (!data_defined(line_addr, entry.order)) begin
      check(up.rresp == 2'(entry.expected_resp) && up.rlast, $sformatf(
            "read %0d (ID %0d, %h) of an undefined line: RRESP %0d RLAST %0d, expected %0d",
            entry.order,
            id,
            entry.addr,
            up.rresp,
            up.rlast,
            entry.expected_resp
            ));
      return;
    end
    super.check_read(entry, id);
  endfunction

  virtual function void check_write(tb_entry entry, int id);
    absorb();
    if (loose) begin
      check(up.bresp == RESP_OKAY || up.bresp == RESP_SLVERR, $sformatf(
            "write %0d (ID %0d, %h) BRESP %0d", entry.order, id, entry.addr, up.bresp));
      return;
    end
    if (expect_slverr.exists(entry.order) || entry.expected_resp == int'(RESP_SLVERR)) begin
      check(up.bresp == RESP_SLVERR, $sformatf(
            "write %0d (ID %0d, %h) BRESP %0d, expected SLVERR after a memory error",
            entry.order,
            id,
            entry.addr,
            up.bresp
            ));
      slverr_writes++;
      return;
    end
    super.check_write(entry, id);
  endfunction

  // Pair a write-back of an undefined line with its oldest record whatever it carries
  virtual function bit match_one(tb_mem_write write);
    longint line_addr;
    tb_expected_writeback record;
    absorb();
    if (super.match_one(write)) return 1'b1;
    line_addr = longint'(write.addr) >> 6;
    if (!expected_by_line.exists(line_addr)) return 1'b0;
    record = expected_by_line[line_addr][0];
    if (!loose && data_defined(line_addr, record.order)) return 1'b0;
    record.write = write;
    expected_by_line[line_addr].delete(0);
    if (expected_by_line[line_addr].size() == 0) expected_by_line.delete(line_addr);
    return 1'b1;
  endfunction

  virtual function bit far_line_defined(longint line_addr);
    tb_expected_writeback last;
    absorb();
    foreach (writebacks[i]) if (writebacks[i].line_addr == line_addr) last = writebacks[i];
    if (last == null || last.write == null) return 1'b1;
    return last.write.resp == RESP_OKAY && last.write.data == last.data;
  endfunction

  // Apply a repair step to the model at its place in the order and compare its record
  virtual function void on_trace(bit [TRACE_W-1:0] bits);
    trace_t t;
    t = trace_t'(bits);
    if (t.kind != TRACE_REPAIR) begin
      super.on_trace(bits);
      return;
    end
    trace_count++;
    repairs++;
    if (t.evict_mask == '0) repairs_empty++;
    dut_traces.push_back(bits);
    if (int'(t.order) < fed || int'(t.order) > entries.size()) begin
      fail($sformatf(
           "repair step with order %0d out of place (%0d fed, %0d accepted)",
           t.order,
           fed,
           entries.size()
           ));
      return;
    end
    feed_to(int'(t.order) - 1);
    if (plc_ref_repair(int'(t.set), longint'(t.tag)) == 0) begin
      fail($sformatf("repair step of tag %h in set %0d, which has no far read error", t.tag, t.set
           ));
      return;
    end
    collect(int'(t.order));
  endfunction

endclass

// Helpers shared by the error tests
class tb_error_test extends tb_test;

  tb_error_scoreboard esb;
  bit [31:0] irq_enable;
  int near_mark;
  int far_mark;

  function new(string name, tb_env env);
    super.new(name, env);
    esb = new(env.up_vif, env.apb_vif, env.slice_vif, env.near_mem, env.far_mem);
    env.sb = esb;
    env.compare_dump = 1'b0;
  endfunction

  function longint line_addr(int tag, int set, int line);
    return longint'(env.addr_of(tag, set, line)) >> 6;
  endfunction

  // Near address of a resident line, from the model's layout on a drained slice
  function bit [47:0] near_addr(int tag, int set, int line);
    int data0;
    int model_tag;
    int start;
    int key;
    int slot;
    bit [127:0] state;
    env.sb.feed_all();
    for (int i = 0; plc_ref_dump(set, i, data0, model_tag, start, key, state) != 0; i++) begin
      if (model_tag != tag || state[2*line+:2] == 2'd0) continue;
      slot = start;
      for (int j = 0; j < line; j++) if (state[2*j+:2] != 2'd0) slot++;
      slot = slot % int'(ROW_SLOTS);
      return 48'((longint'(set) * ROW_SLOTS + longint'(slot)) * 64);
    end
    check(1'b0, $sformatf("line %0d of tag %0d set %0d is not resident", line, tag, set));
    return '0;
  endfunction

  // Send one request and return its place in the acceptance order
  task read_at(int tag, int set, int line, int id, output int order, input bit slverr = 1'b0);
    order = env.sb.entries.size();
    if (slverr) esb.expect_slverr[order] = 1'b1;
    void'(env.read(env.addr_of(tag, set, line), id, env.fresh_hint()));
    env.wait_accepted(order + 1);
    check(env.sb.entries[order].addr == env.addr_of(tag, set, line), $sformatf(
          "entry %0d is not the read of %h", order, env.addr_of(tag, set, line)));
  endtask

  task write_at(int tag, int set, int line, int id, bit [511:0] data, bit [63:0] strb,
                output int order);
    order = env.sb.entries.size();
    void'(env.write(env.addr_of(tag, set, line), id, env.fresh_hint(), data, strb));
    env.wait_accepted(order + 1);
    check(env.sb.entries[order].addr == env.addr_of(tag, set, line), $sformatf(
          "entry %0d is not the write of %h", order, env.addr_of(tag, set, line)));
  endtask

  // Write one line whose near write is made to fail
  task failing_write(int tag, int set, int line, int id, bit [63:0] strb, bit [47:0] near_address);
    bit [511:0] data;
    int order;
    data  = rng.line();
    order = env.sb.entries.size();
    env.near_mem.fail_write_data(near_address, data, strb);
    esb.near_write_failed(order, env.addr_of(tag, set, line));
    write_at(tag, set, line, id, data, strb, order);
  endtask

  task set_irq_enable(bit [31:0] value);
    irq_enable = value;
    env.reg_write(12'h040, value);
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] value;
    env.reg_read(addr, value);
    check(value == expected, $sformatf("%s reads %h, expected %h", name, value, expected));
  endtask

  // Compare the error counters with the errors both models gave
  task expect_error_counts();
    expect_reg(12'h134, 32'(env.near_mem.read_errors), "ERR_NEAR_RD");
    expect_reg(12'h138, 32'(env.near_mem.write_errors), "ERR_NEAR_WR");
    expect_reg(12'h13C, 32'(env.far_mem.read_errors), "ERR_FAR_RD");
    expect_reg(12'h140, 32'(env.far_mem.write_errors), "ERR_FAR_WR");
  endtask

  // Earliest error since the last clear, as kind and port address
  function int first_error(output bit [47:0] addr);
    tb_mem_error best;
    int kind;
    kind = 0;
    for (int i = near_mark; i < env.near_mem.injected.size(); i++) begin
      if (best == null || env.near_mem.injected[i].cycle < best.cycle) begin
        best = env.near_mem.injected[i];
        kind = best.read ? 1 : 2;
      end
    end
    for (int i = far_mark; i < env.far_mem.injected.size(); i++) begin
      if (best == null || env.far_mem.injected[i].cycle < best.cycle) begin
        best = env.far_mem.injected[i];
        kind = best.read ? 3 : 4;
      end
    end
    addr = best != null ? best.addr : '0;
    return kind;
  endfunction

  // Check capture and interrupt against the first error since the last clear
  task expect_capture(string label);
    bit [47:0] addr;
    bit [31:0] status;
    int kind;
    env.wait_cycles(4);
    kind = first_error(addr);
    check(kind != 0, $sformatf("%s: no error was injected", label));
    $display("[%0d] %s: first error kind %0d at %h", env.cycle, label, kind, addr);
    expect_reg(12'h050, 32'(kind << 1) | 32'h1, $sformatf("%s: ERR_INFO", label));
    expect_reg(12'h048, addr[31:0], $sformatf("%s: ERR_ADDR_L", label));
    expect_reg(12'h04C, {16'h0, addr[47:32]}, $sformatf("%s: ERR_ADDR_H", label));
    env.reg_read(12'h044, status);
    check(status[1], $sformatf("%s: IRQ_STATUS %h without the error bit", label, status));
    check(env.slice_vif.irq == ((status & irq_enable) != 0), $sformatf(
          "%s: irq_o %0d with IRQ_STATUS %h and IRQ_ENABLE %h",
          label,
          env.slice_vif.irq,
          status,
          irq_enable
          ));
  endtask

  // Clear the error bit, which also clears ERR_INFO and rearms the capture
  task clear_error(string label);
    bit [31:0] status;
    env.reg_write(12'h044, 32'h2);
    env.wait_cycles(2);
    near_mark = env.near_mem.injected.size();
    far_mark  = env.far_mem.injected.size();
    env.reg_read(12'h044, status);
    check(!status[1], $sformatf("%s: IRQ_STATUS %h after clearing the error bit", label, status));
    expect_reg(12'h050, 32'h0, $sformatf("%s: ERR_INFO after the clear", label));
    check(env.slice_vif.irq == ((status & irq_enable) != 0), $sformatf(
          "%s: irq_o %0d after the clear, IRQ_STATUS %h", label, env.slice_vif.irq, status));
  endtask

  // Correct the model's counters for the errors given, then let the final checks run
  task close_errors();
    env.drain();
    check(env.near_mem.armed_faults() == 0 && env.far_mem.armed_faults() == 0, $sformatf(
          "%0d near and %0d far armed errors never given",
          env.near_mem.armed_faults(),
          env.far_mem.armed_faults()
          ));
    check(esb.open_near_errors() == 0, $sformatf(
          "%0d near read errors not answered with SLVERR", esb.open_near_errors()));
    check(plc_ref_armed_far_reads() == 0, $sformatf(
          "%0d armed far read errors on lines no decision read", plc_ref_armed_far_reads()));
    check(plc_ref_repairs_pending() == 0, $sformatf(
          "%0d far read errors without a repair step", plc_ref_repairs_pending()));
    env.counter_adjust['h134] = int'(env.near_mem.read_errors);
    env.counter_adjust['h138] = int'(env.near_mem.write_errors);
    env.counter_adjust['h13C] = int'(env.far_mem.read_errors);
    env.counter_adjust['h140] = int'(env.far_mem.write_errors);
    $display("[%0d] errors given: near R %0d B %0d, far R %0d B %0d; SLVERR reads %0d writes %0d",
             env.cycle, env.near_mem.read_errors, env.near_mem.write_errors,
             env.far_mem.read_errors, env.far_mem.write_errors, esb.slverr_reads,
             esb.slverr_writes);
  endtask

  // Random traffic without errors, to show the slice carries on
  task more_traffic(int first_set, int set_count, int count);
    tb_traffic traffic;
    traffic = new(env, rng);
    for (int s = 0; s < set_count; s++) traffic.sets.push_back(first_set + s);
    traffic.tags = '{1, 2, 3, 4, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49};
    traffic.write_percent = 40;
    phase($sformatf("%0d requests without errors", count));
    traffic.run(count);
    env.wait_idle();
  endtask

endclass

class tb_err_near_read_test extends tb_error_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A near read error is answered to its reader with SLVERR, and the line stays defined
  task body();
    bit [47:0] near_address;
    int order;
    int pairs[$];
    int value;

    set_irq_enable(32'h2);
    phase("16-line super-blocks in sets 4 to 7");
    env.set_default_fp(lines(0, 15));
    for (int s = 4; s < 8; s++) read_at(1, s, 0, s, order);
    env.drain();

    // First error
    phase("near read error on a read hit");
    near_address = near_addr(1, 4, 5);
    esb.near_line_of[line_addr(1, 4, 5)] = longint'(near_address) >> 6;
    env.near_mem.fail_read(near_address);
    read_at(1, 4, 5, 1, order, 1'b1);
    env.wait_idle();
    check(env.near_mem.read_errors == 1, "near read error not given");
    expect_error_counts();
    expect_capture("first near read error");

    // Second error while the first is captured
    phase("second error keeps the first capture");
    near_address = near_addr(1, 4, 6);
    esb.near_line_of[line_addr(1, 4, 6)] = longint'(near_address) >> 6;
    env.near_mem.fail_read(near_address);
    read_at(1, 4, 6, 2, order, 1'b1);
    read_at(1, 4, 5, 3, order);
    env.wait_idle();
    expect_error_counts();
    expect_capture("after the second error");

    // Interrupt follows the enable
    phase("interrupt enable and clear");
    set_irq_enable(32'h0);
    env.wait_cycles(2);
    check(!env.slice_vif.irq, "irq_o high with IRQ_ENABLE 0");
    set_irq_enable(32'h2);
    env.wait_cycles(2);
    check(env.slice_vif.irq, "irq_o low with the error pending and enabled");
    clear_error("first clear");

    // Capture again after the clear
    phase("next error is captured after the clear");
    near_address = near_addr(1, 5, 3);
    esb.near_line_of[line_addr(1, 5, 3)] = longint'(near_address) >> 6;
    env.near_mem.fail_read(near_address);
    read_at(1, 5, 3, 4, order, 1'b1);
    env.wait_idle();
    expect_capture("third near read error");
    clear_error("second clear");

    // Hits only, each line once per round, so every failed near read has one reader
    phase("hit rounds with 5% near read errors");
    for (int s = 4; s < 8; s++)
      for (int l = 0; l < 16; l++) begin
        esb.near_line_of[line_addr(1, s, l)] = longint'(near_addr(1, s, l)) >> 6;
        pairs.push_back(s * 64 + l);
      end
    env.near_mem.read_error_percent = 5;
    for (int round = 0; round < 8; round++) begin
      pairs.shuffle();
      foreach (pairs[i])
      void'(env.read(
          env.addr_of(1, pairs[i] / 64, pairs[i] % 64), int'(rng.range(0, 15)), env.fresh_hint()
      ));
      env.wait_idle();
      $display("[%0d] round %0d: %0d near read errors given, %0d SLVERR reads", env.cycle, round,
               env.near_mem.read_errors, esb.slverr_reads);
    end
    env.near_mem.read_error_percent = 0;
    env.drain();
    check(esb.slverr_reads == env.near_mem.read_errors, $sformatf(
          "%0d SLVERR reads for %0d near read errors", esb.slverr_reads, env.near_mem.read_errors));
    expect_error_counts();
    env.reg_read(12'h044, value);
    check(value[1] == (env.near_mem.read_errors > 3), "IRQ_STATUS.error after the hit rounds");
    clear_error("after the hit rounds");

    more_traffic(4, 6, 1200);
    close_errors();
  endtask

endclass

class tb_err_near_write_test extends tb_error_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A failed near write of upstream data answers SLVERR and leaves its line undefined until a
  // full write. A later write-back of such a line may carry any data.
  task body();
    bit [47:0] near_address;
    int order;
    bit slverr;
    longint beats;

    set_irq_enable(32'h2);
    phase("16-line super-blocks in sets 8 to 11");
    env.set_default_fp(lines(0, 15));
    for (int s = 8; s < 12; s++) read_at(2, s, 0, 1, order);
    env.drain();

    // Partial write hit
    phase("partial write hit with a near write error");
    near_address = near_addr(2, 8, 4);
    failing_write(2, 8, 4, 2, 64'h00FF_0000_F0F0_000F, near_address);
    env.wait_idle();
    check(env.near_mem.write_errors == 1, "near write error not given");
    expect_error_counts();
    expect_capture("partial write hit");

    // Line stays undefined until a full write
    phase("read back until a full write defines the line");
    read_at(2, 8, 4, 3, order);
    write_at(2, 8, 4, 3, rng.line(), 64'hFFFF_0000_0000_0000, order);
    read_at(2, 8, 4, 3, order);
    write_at(2, 8, 4, 3, rng.line(), '1, order);
    read_at(2, 8, 4, 3, order);
    read_at(2, 8, 5, 3, order);
    env.wait_idle();

    // Full write hit while the first error is still captured
    phase("full write hit with a near write error");
    near_address = near_addr(2, 9, 6);
    failing_write(2, 9, 6, 4, '1, near_address);
    env.wait_idle();
    expect_error_counts();
    expect_capture("full write hit");
    clear_error("write hits");

    // Full write that allocates in an empty set, placed at slot 0, so line 3 sits in slot 3
    phase("full write miss with a near write error");
    near_address = 48'((longint'(12) * ROW_SLOTS + 3) * 64);
    failing_write(3, 12, 3, 5, '1, near_address);
    env.wait_idle();
    expect_capture("full write miss");
    clear_error("full write miss");
    read_at(3, 12, 3, 6, order);
    read_at(3, 12, 5, 6, order);
    env.wait_idle();

    // Full write to a line whose fill is still pending
    phase("full write during a fill with a near write error");
    env.far_mem.read_latency = 400;
    beats = env.far_mem.r_count;
    read_at(4, 13, 0, 7, order);
    near_address = 48'((longint'(13) * ROW_SLOTS + 9) * 64);
    failing_write(4, 13, 9, 8, '1, near_address);
    check(env.far_mem.r_count == beats, "fill data arrived before the write was decided");
    read_at(4, 13, 9, 9, order);
    read_at(4, 13, 10, 9, order);
    env.wait_idle();
    env.far_mem.read_latency = 150;
    expect_error_counts();
    expect_capture("write during a fill");
    clear_error("write during a fill");

    // Flush undefined lines out and read them back from far memory
    phase("flush sets 8 to 13 and read back");
    env.drain();
    env.set_maint_range(env.base_of(2, 0), env.base_of(4, SETS - 1));
    env.apb_write(12'h030, 32'h1, slverr);
    check(!slverr, "MAINT_CMD refused");
    env.wait_maint_done(SETS * 20 + 20000);
    for (int l = 3; l < 7; l++) read_at(2, 8, l, 10, order);
    read_at(2, 9, 6, 10, order);
    read_at(3, 12, 3, 11, order);
    read_at(4, 13, 9, 12, order);
    env.wait_idle();

    more_traffic(8, 6, 1200);
    close_errors();
  endtask

endclass

class tb_err_far_write_test extends tb_error_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A failed write-back leaves its line undefined from the decision that evicted it until a
  // full write, and the flush still ends once every write-back has its B
  task body();
    bit [47:0] written[$];
    bit [47:0] failing[$];
    bit [47:0] addr;
    bit [31:0] status;
    int order;
    tb_traffic traffic;

    set_irq_enable(32'h3);
    phase("dirty lines of tags 5 and 6 in sets 16 to 23");
    env.set_default_fp(lines(0, 15));
    for (int t = 5; t < 7; t++)
      for (int s = 16; s < 24; s++)
        for (int k = 0; k < 3; k++) begin
          addr = env.addr_of(t, s, 4 * k + int'(rng.range(0, 3)));
          write_at(t, s, int'(addr[6+:LINE_W]), k, rng.line(), rng.chance(50) ? '1 : rng.strobes(),
                   order);
          written.push_back(addr);
        end
    env.drain();

    // Fail three write-backs of the flush
    phase("flush with three far write errors");
    while (failing.size() < 3) begin
      addr = written[rng.range(0, written.size()-1)];
      if (failing.size() != 0 && (failing[0] == addr || failing[failing.size()-1] == addr))
        continue;
      failing.push_back(addr);
      env.far_mem.fail_write(addr);
    end
    env.set_maint_range(env.base_of(5, 0), env.base_of(6, SETS - 1));
    env.reg_write(12'h030, 32'h1);
    env.wait_maint_done(SETS * 20 + 20000);
    env.wait_cycles(4);
    check(env.far_mem.write_errors == 3, $sformatf(
          "%0d far write errors given, expected 3", env.far_mem.write_errors));
    expect_error_counts();
    expect_capture("flush");
    env.reg_read(12'h044, status);
    check(status == 32'h3, $sformatf("IRQ_STATUS %h after the flush, expected 3", status));
    env.reg_write(12'h044, 32'h1);
    clear_error("flush");

    // Read every flushed line back
    phase("read back the flushed lines");
    foreach (written[i]) void'(env.read(written[i], i % 16, env.fresh_hint()));
    env.wait_idle();

    // Random traffic and a flush under 10% far write errors
    phase("traffic and a flush with 10% far write errors");
    traffic = new(env, rng);
    for (int s = 16; s < 24; s++) traffic.sets.push_back(s);
    traffic.tags = '{5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16};
    traffic.write_percent = 50;
    traffic.queue_depth = 12;
    env.far_mem.write_error_percent = 10;
    env.far_mem.write_jitter = 100;
    fork
      traffic.run(1500);
      begin
        env.wait_cycles(400);
        env.set_maint_range('0, '1);
        env.reg_write(12'h030, 32'h1);
        env.wait_maint_done(SETS * 20 + 40000);
      end
    join
    env.wait_idle();
    env.far_mem.write_error_percent = 0;
    env.drain();
    $display("[%0d] %0d far write errors given", env.cycle, env.far_mem.write_errors);
    expect_error_counts();

    // Read the traffic lines back once the errors stop
    phase("read back after the errors");
    for (int s = 16; s < 24; s++)
      for (int l = 0; l < 16; l += 3) void'(env.read(env.addr_of(5, s, l), l, env.fresh_hint()));
    env.wait_idle();
    close_errors();
  endtask

endclass

class tb_err_far_read_test extends tb_error_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A far read error in the middle of a fill, with dirty lines above the failed one. Requests
  // to the failed line decided before the repair get SLVERR, and a partial write among them
  // changes no data. The repair evicts the super-block with no predictor update and nothing
  // added to LINES_USED or LINES_UNUSED, and a new resident then takes its slots.
  task body();
    bit [15:0] hint;
    int set;
    int tag;
    int miss;
    int order;
    longint beats;
    int again[6] = '{7, 8, 10, 12, 14, 15};

    set  = 24;
    tag  = 9;
    hint = env.fresh_hint();
    set_irq_enable(32'h2);
    env.set_default_fp(lines(0, 15));
    env.far_mem.read_latency = 300;

    // Fill of 16 lines whose line 7 fails
    phase("fill with a far read error on line 7");
    esb.fail_far_read(env.addr_of(tag, set, 7));
    beats = env.far_mem.r_count;
    miss  = env.sb.entries.size();
    void'(env.read(env.addr_of(tag, set, 0), 1, hint));
    env.wait_accepted(miss + 1);
    write_at(tag, set, 10, 2, rng.line(), rng.strobes(), order);
    write_at(tag, set, 12, 3, rng.line(), '1, order);
    write_at(tag, set, 15, 3, rng.line(), '1, order);
    read_at(tag, set, 7, 4, order);
    write_at(tag, set, 7, 5, rng.line(), 64'h0000_FFFF_0000_FFFF, order);
    read_at(tag, set, 8, 6, order);
    read_at(tag, set, 9, 6, order);
    read_at(tag, set, 15, 7, order);
    check(env.far_mem.r_count == beats, "fill data arrived before the requests were decided");
    env.drain();
    env.far_mem.read_latency = 150;

    // Repair and its side effects
    phase("repair, capture and interrupt");
    check(env.far_mem.read_errors == 1, "far read error not given");
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
    expect_error_counts();
    expect_capture("far read error");
    clear_error("far read error");

    // A new resident takes the freed slots before the old lines are read back
    phase("new resident over the repaired slots");
    read_at(tag + 1, set, 0, 10, order);
    env.wait_idle();

    // The same key misses the table, because a repair makes no predictor update
    phase("super-block read again after the repair");
    order = env.sb.entries.size();
    void'(env.read(env.addr_of(tag, set, 0), 8, hint));
    env.wait_accepted(order + 1);
    foreach (again[i]) read_at(tag, set, again[i], 9, order);
    env.wait_idle();

    more_traffic(24, 4, 600);
    close_errors();
  endtask

endclass

class tb_r6_evict_failed_test extends tb_error_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Far writes of one line so far
  function int far_writes(int tag, int set, int line);
    return env.far_mem.writes_to(line_addr(tag, set, line));
  endfunction

  // A super-block miss fails line 7, and a partial write makes that line dirty without
  // changing it. Eight more tags then fill the set while the fill is still out, so the last
  // of them evicts the super-block ahead of its repair. The eviction must write back the
  // other dirty lines and never line 7, and far memory must still hold the old line 7.
  task body();
    int set;
    int tag;
    int order;
    int stale;
    bit [511:0] full_data;

    if (!needs_default_lines()) return;
    set = 24;
    tag = 9;
    set_irq_enable(32'h2);
    env.set_default_fp(lines(0, 15));
    env.far_mem.read_latency = 400;

    // Fill with a failing line 7 and writes to it and to two other lines
    phase("fill with a far read error on line 7");
    esb.fail_far_read(env.addr_of(tag, set, 7));
    read_at(tag, set, 0, 1, order);
    write_at(tag, set, 7, 2, rng.line(), 64'h00FF_00FF_00FF_00FF, order);
    full_data = rng.line();
    write_at(tag, set, 12, 3, full_data, '1, order);
    write_at(tag, set, 10, 4, rng.line(), rng.strobes(), order);

    // Fill the remaining ways, then evict the failed super-block before its repair
    phase("evict the super-block before its repair");
    for (int t = 1; t <= TAGS; t++) read_at(tag + t, set, 0, 5, order);
    check(env.far_mem.read_errors == 0, "far read error given before the eviction was decided");
    env.drain();
    env.far_mem.read_latency = 150;

    // Repair found nothing to evict, and only the good dirty lines went to far memory
    phase("repair and write-backs");
    check(env.far_mem.read_errors == 1, "far read error not given");
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
    check(esb.repairs_empty == 1, "the repair step still found the super-block resident");
    stale = far_writes(tag, set, 7);
    check(stale == 0, $sformatf("failed line 7 written back %0d times", stale));
    check(far_writes(tag, set, 12) == 1, "full write to line 12 not written back once");
    check(far_writes(tag, set, 10) == 1, "partial write to line 10 not written back once");
    expect_error_counts();

    // Read the super-block again, line 7 from the old far data
    phase("read back after the repair");
    read_at(tag, set, 7, 6, order);
    read_at(tag, set, 12, 6, order);
    read_at(tag, set, 10, 6, order);
    read_at(tag, set, 3, 6, order);
    env.wait_idle();
    check(esb.slverr_writes == 1, $sformatf(
          "%0d writes answered SLVERR, expected 1", esb.slverr_writes));
    close_errors();
  endtask

endclass

class tb_r6_refetch_test extends tb_error_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Whether the far read of a line has been issued
  function bit far_read_issued(int tag, int set, int line);
    foreach (env.far_mem.reads[i])
    if (longint'(env.far_mem.reads[i].addr) >> 6 == esb.line_key(env.addr_of(tag, set, line)))
      return 1'b1;
    return 1'b0;
  endfunction

  // Wait for the far read error with a timeout
  task wait_far_read_error(int limit);
    longint start;
    start = env.cycle;
    while (env.far_mem.read_errors == 0 && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
  endtask

  // A super-block miss fails line 0, which comes back early while the far reads of its other
  // lines are held. Other tags evict the super-block before its repair, and a new miss then
  // fetches it again. A miss on line 0 in the new residency is served normally and a hit on
  // it gets SLVERR until the repair step, after which line 0 reads normally.
  task body();
    int set;
    int tag;
    int order;
    int miss;
    int refetch;
    int line_miss;
    int line_hit;
    int after;

    if (!needs_default_lines()) return;
    set = 40;
    tag = 11;
    set_irq_enable(32'h2);
    env.set_default_fp(lines(0, 15));

    // Let the failing read of line 0 through and hold the rest of the fill
    phase("fill with a far read error on line 0");
    env.far_mem.read_latency = 20;
    esb.fail_far_read(env.addr_of(tag, set, 0));
    read_at(tag, set, 0, 1, miss);
    while (!far_read_issued(tag, set, 0)) @(posedge env.slice_vif.clk);
    env.far_mem.read_latency = 4000;
    wait_far_read_error(1000);
    check(env.far_mem.read_errors == 1, "far read error of line 0 not given early");
    check(env.far_mem.outstanding() != 0, "whole fill arrived with the failed line");
    write_at(tag, set, 5, 2, rng.line(), rng.strobes(), order);

    // Evict the super-block with other tags of the set
    phase("evict the super-block before its repair");
    for (int t = 1; t <= TAGS; t++) read_at(tag + t, set, 0, 3, order);
    check(esb.repairs == 0, "repair step traced before the eviction was decided");

    // Fetch the super-block again without line 0, then miss and hit on line 0
    phase("new residency before the repair");
    env.set_default_fp(lines(1, 15));
    read_at(tag, set, 3, 4, refetch);
    read_at(tag, set, 0, 5, line_miss);
    read_at(tag, set, 0, 6, line_hit);
    check(esb.repairs == 0, "repair step traced before the new residency was read");

    // Release the held fills and let the repair step run
    phase("repair");
    env.far_mem.read_latency = 150;
    env.drain();

    // Check the model's answers once the repair has been placed in its order
    check(env.sb.entries[miss].expected_resp == int'(RESP_SLVERR),
          "model answers the failed miss OKAY");
    check(env.sb.entries[refetch].expected_resp == int'(RESP_OKAY),
          "model fails the new miss of the super-block");
    check(env.sb.entries[line_miss].expected_resp == int'(RESP_OKAY),
          "model fails the miss on the failed line");
    check(env.sb.entries[line_hit].expected_resp == int'(RESP_SLVERR),
          "model answers a hit on the failed line OKAY before the repair");
    check(env.far_mem.read_errors == 1, $sformatf(
          "%0d far read errors given, expected 1", env.far_mem.read_errors));
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
    expect_error_counts();
    expect_capture("far read error");
    clear_error("far read error");

    // Read the super-block after the repair
    phase("read back after the repair");
    read_at(tag, set, 0, 7, after);
    read_at(tag, set, 0, 7, order);
    read_at(tag, set, 5, 8, order);
    read_at(tag, set, 3, 8, order);
    env.wait_idle();
    env.sb.feed_all();
    check(env.sb.entries[after].expected_resp == int'(RESP_OKAY),
          "model fails line 0 after the repair");
    check(esb.slverr_reads == 2, $sformatf(
          "%0d reads answered SLVERR, expected 2", esb.slverr_reads));
    close_errors();
  endtask

endclass

// Far read errors held in the far model, so each decision lands before the error
class tb_r6_held_test extends tb_error_test;

  int first_trace;

  function new(string name, tb_env env);
    super.new(name, env);
    env.sb.keep_traces = 1'b1;
  endfunction

  function int far_writes(int tag, int set, int line);
    return env.far_mem.writes_to(esb.line_key(env.addr_of(tag, set, line)));
  endfunction

  // Wait for a traced decision of the given kind on (tag, set) at or after an order
  task wait_decision(trace_kind_e kind, int tag, int set, int order, int limit, output bit found);
    trace_t record;
    longint start;
    start = env.cycle;
    found = 1'b0;
    while (!found && env.cycle - start < longint'(limit)) begin
      for (int i = first_trace; i < env.sb.trace_log.size(); i++) begin
        record = trace_t'(env.sb.trace_log[i]);
        if (record.kind == kind && int'(record.set) == set && int'(record.tag) == tag &&
            int'(record.order) >= order)
          found = 1'b1;
      end
      if (!found) @(posedge env.slice_vif.clk);
    end
  endtask

  // Wait for a decision that evicts tag from set
  task wait_eviction(int tag, int set, int limit, output bit found);
    trace_t record;
    longint start;
    start = env.cycle;
    found = 1'b0;
    while (!found && env.cycle - start < longint'(limit)) begin
      for (int i = first_trace; i < env.sb.trace_log.size(); i++) begin
        record = trace_t'(env.sb.trace_log[i]);
        if (int'(record.set) != set || record.kind == TRACE_REPAIR) continue;
        for (int w = 0; w < TAGS; w++)
        if (record.evict_mask[w] && int'(record.evict_tag[w]) == tag) found = 1'b1;
      end
      if (!found) @(posedge env.slice_vif.clk);
    end
  endtask

  task wait_far_read_issued(bit [47:0] addr, int limit);
    longint start;
    start = env.cycle;
    while (!env.far_mem.read_held(
        addr
    ) && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
    check(env.far_mem.read_held(addr), $sformatf("far read of %h not issued and held", addr));
  endtask

  task wait_far_read_errors(int count, int limit);
    longint start;
    start = env.cycle;
    while (env.far_mem.read_errors < longint'(count) && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
  endtask

endclass

class tb_r6_evict_full_write_test extends tb_r6_held_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // The failing far read of line 7 is held while an early eviction of the super-block and
  // then a full write to line 7 are decided. The eviction must drop line 7, and line 7 must
  // reach far memory once, with the full write's data, through the repair of the new
  // residency.
  task body();
    int set;
    int tag;
    int order;
    int full_order;
    int read_back;
    bit found;
    bit [47:0] failed_addr;
    bit [511:0] full_data;

    if (!needs_default_lines()) return;
    set = 28;
    tag = 9;
    failed_addr = env.addr_of(tag, set, 7);
    first_trace = env.sb.trace_log.size();
    set_irq_enable(32'h2);
    env.set_default_fp(lines(0, 15));

    // Miss with line 7 held and armed to fail, then dirty line 7 and line 12
    phase("fill with a held far read error on line 7");
    env.far_mem.hold_read(failed_addr);
    esb.fail_far_read(failed_addr);
    read_at(tag, set, 0, 1, order);
    write_at(tag, set, 7, 2, rng.line(), 64'h00FF_00FF_00FF_00FF, order);
    write_at(tag, set, 12, 3, rng.line(), '1, order);
    wait_far_read_issued(failed_addr, 2000);

    // Evict the super-block with the other tags of the set
    phase("evict the super-block while line 7 is held");
    for (int t = 1; t <= TAGS; t++) read_at(tag + t, set, 0, 4, order);
    wait_eviction(tag, set, 5000, found);
    check(found, "no decision evicted the failed super-block");

    // Full write to line 7, which misses and allocates a new residency
    phase("full write to line 7 after the eviction");
    full_data = rng.line();
    write_at(tag, set, 7, 5, full_data, '1, full_order);
    wait_decision(TRACE_SB_MISS, tag, set, full_order, 3000, found);
    check(found, "full write to line 7 not decided while the failed read was held");
    check(env.far_mem.read_held(failed_addr), "failed far read of line 7 no longer held");
    check(env.far_mem.read_errors == 0, "far read error given before the full write");
    check(esb.repairs == 0, "repair step traced before the far read error");
    check(far_writes(tag, set, 7) == 0, $sformatf(
          "line 7 written to far memory %0d times before the error", far_writes(tag, set, 7)));

    // Let the error through and drain
    phase("release the far read error of line 7");
    env.far_mem.release_read(failed_addr);
    wait_far_read_errors(1, 2000);
    check(env.far_mem.read_errors == 1, "far read error of line 7 not given after the release");
    env.drain();

    // One far write of line 7, carrying the full write
    phase("far traffic of line 7");
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
    check(esb.repairs_empty == 0, "repair step found no resident, expected the new residency");
    $display("[%0d] %s: far writes to line 7: %0d, line 12: %0d", env.cycle, name, far_writes(
             tag, set, 7), far_writes(tag, set, 12));
    check(far_writes(tag, set, 7) == 1, $sformatf(
          "line 7 written to far memory %0d times, expected once", far_writes(tag, set, 7)));
    foreach (env.sb.unmatched_writes[i])
      if (longint'(env.sb.unmatched_writes[i].addr) >> 6 == esb.line_key(failed_addr))
        check(1'b0, $sformatf(
              "far write of line 7 with data %s the full write, not expected by the model",
              env.sb.unmatched_writes[i].data == full_data ? "equal to" : "other than"
              ));
    check(env.far_mem.line_data(esb.line_key(failed_addr)) == full_data,
          "far memory does not hold the full write of line 7");
    check(far_writes(tag, set, 12) == 1, $sformatf(
          "line 12 written to far memory %0d times, expected once", far_writes(tag, set, 12)));
    expect_error_counts();

    // Read line 7 back from far memory
    phase("read back after the repair");
    read_at(tag, set, 7, 6, read_back);
    read_at(tag, set, 12, 6, order);
    env.wait_idle();
    env.sb.feed_all();
    check(env.sb.entries[read_back].expected_data == full_data,
          "model does not read the full write of line 7 back");
    check(esb.slverr_writes == 1, $sformatf(
          "%0d writes answered SLVERR, expected 1", esb.slverr_writes));
    close_errors();
  endtask

endclass

class tb_r6_refetch_dirty_test extends tb_r6_held_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Line 0 fails early while the rest of the fill is held. The super-block is evicted and
  // fetched again, a miss fetches line 0 with good data, and a partial write then makes it
  // dirty without changing it. The repair evicts the new residency and must write line 0
  // back once, with the data of its fetch.
  task body();
    int set;
    int tag;
    int order;
    int partial;
    bit found;
    bit [47:0] failed_addr;
    bit [511:0] fetched;

    if (!needs_default_lines()) return;
    set = 44;
    tag = 13;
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
    write_at(tag, set, 5, 2, rng.line(), rng.strobes(), order);

    // Evict the super-block with the other tags of the set
    phase("evict the super-block before its repair");
    for (int t = 1; t <= TAGS; t++) read_at(tag + t, set, 0, 3, order);
    wait_eviction(tag, set, 5000, found);
    check(found, "no decision evicted the failed super-block");

    // New residency without line 0, a miss that fetches it, then a partial write to it
    phase("new residency, line 0 fetched again and written");
    env.set_default_fp(lines(1, 15));
    read_at(tag, set, 3, 4, order);
    read_at(tag, set, 0, 5, order);
    write_at(tag, set, 0, 6, rng.line(), 64'hFFFF_0000_FFFF_0000, partial);
    read_at(tag, set, 0, 7, order);
    check(esb.repairs == 0, "repair step traced before the new residency was written");

    // Release the held fills so the repair can enter
    phase("release the held fill and repair");
    env.far_mem.release_all();
    env.drain();

    // Partial write failed, and the repair wrote the fetched line 0 back once
    phase("far traffic of line 0");
    check(env.sb.entries[partial].expected_resp == int'(RESP_SLVERR),
          "model answers the partial write to the failed line OKAY");
    check(esb.repairs == 1, $sformatf("%0d repair steps traced, expected 1", esb.repairs));
    check(esb.repairs_empty == 0, "repair step found no resident, expected the new residency");
    plc_ref_far_pattern(esb.line_key(failed_addr), fetched);
    $display("[%0d] %s: far writes to line 0: %0d", env.cycle, name, far_writes(tag, set, 0));
    check(far_writes(tag, set, 0) == 1, $sformatf(
          "line 0 written to far memory %0d times, expected once", far_writes(tag, set, 0)));
    check(env.far_mem.line_data(esb.line_key(failed_addr)) == fetched,
          "far memory does not hold the fetched data of line 0");
    expect_error_counts();

    // Read the super-block after the repair
    phase("read back after the repair");
    read_at(tag, set, 0, 8, order);
    read_at(tag, set, 5, 8, order);
    env.wait_idle();
    check(esb.slverr_writes == 1, $sformatf(
          "%0d writes answered SLVERR, expected 1", esb.slverr_writes));
    check(esb.slverr_reads == 2, $sformatf("%0d reads answered SLVERR, expected 2", esb.slverr_reads
          ));
    close_errors();
  endtask

endclass

class tb_err_reset_test extends tb_error_test;

  tb_traffic traffic;
  tb_marker_stream markers;

  function new(string name, tb_env env);
    tb_rng marker_rng;
    super.new(name, env);
    traffic = new(env, rng);
    marker_rng = new(longint'(env.seed) * 4 + 78);
    markers = new(env, marker_rng);
  endfunction

  // Run until every injected kind has failed at least once
  task wait_for_errors(int limit);
    longint start;
    start = env.cycle;
    while ((env.near_mem.read_errors == 0 || env.near_mem.write_errors == 0 ||
            env.far_mem.write_errors == 0) && env.cycle - start < longint'(limit))
      @(posedge env.slice_vif.clk);
  endtask

  // Errors of every kind but far reads in mid-traffic, then a reset. Responses before the
  // reset are only checked for legal codes and order, and the run after it is compared in
  // full against a fresh model, tag dump included.
  task body();
    bit [31:0] value;
    int base;

    base = int'(rng.range(0, SETS - 4));
    for (int i = 0; i < 4; i++) traffic.sets.push_back(base + i);
    for (int t = 0; t < TAGS + 6; t++) traffic.tags.push_back(t * 3 + 1);
    for (int h = 0; h < 12; h++) traffic.hints.push_back(16'(rng.next32()));
    env.near_mem.read_jitter  = 10;
    env.near_mem.write_jitter = 10;
    env.far_mem.read_jitter   = 40;
    env.far_mem.write_jitter  = 60;

    phase("traffic with near read, near write and far write errors");
    set_irq_enable(32'h2);
    esb.loose = 1'b1;
    env.near_mem.read_error_percent = 4;
    env.near_mem.write_error_percent = 4;
    env.far_mem.write_error_percent = 8;
    fork
      traffic.run(100000);
      markers.run();
      begin
        wait_for_errors(20000);
        env.wait_cycles(int'(rng.range(100, 1000)));
        $display("[%0d] errors given: near R %0d B %0d, far B %0d", env.cycle,
                 env.near_mem.read_errors, env.near_mem.write_errors, env.far_mem.write_errors);
        check(
            env.near_mem.read_errors != 0 && env.near_mem.write_errors != 0 &&
                  env.far_mem.write_errors != 0,
            "an error kind was never given before the reset");
        check(env.slice_vif.irq, "irq_o low after errors with IRQ_ENABLE.error set");
        phase($sformatf("reset with %0d requests open", env.sb.open_requests));
        traffic.stop = 1'b1;
        markers.stop = 1'b1;
        env.apply_reset(5);
      end
    join
    env.near_mem.read_error_percent  = 0;
    env.near_mem.write_error_percent = 0;
    env.far_mem.write_error_percent  = 0;
    env.wait_reset_done();
    irq_enable = 0;

    // Error state is control state, so reset clears it
    phase("error registers after the reset");
    check(!env.slice_vif.irq, "irq_o high after the reset");
    expect_reg(12'h040, 32'h0, "IRQ_ENABLE");
    expect_reg(12'h044, 32'h0, "IRQ_STATUS");
    expect_reg(12'h048, 32'h0, "ERR_ADDR_L");
    expect_reg(12'h04C, 32'h0, "ERR_ADDR_H");
    expect_reg(12'h050, 32'h0, "ERR_INFO");
    for (int offset = 'h134; offset <= 'h140; offset += 4) begin
      env.reg_read(12'(offset), value);
      check(value == 0, $sformatf("error counter %03h reads %0d after the reset", offset, value));
    end

    // Error-free run against a fresh model
    phase("traffic after the reset");
    env.compare_dump = 1'b1;
    env.counter_adjust.delete();
    traffic.stop = 1'b0;
    markers.stop = 1'b0;
    fork
      begin
        traffic.run(1500);
        markers.stop = 1'b1;
      end
      markers.run();
    join
    env.wait_idle();
  endtask

endclass
