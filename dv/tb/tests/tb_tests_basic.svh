// Traffic, register and maintenance tests

class tb_smoke_test extends tb_test;

  // Start right after reset, where APB must already work
  function new(string name, tb_env env);
    super.new(name, env);
    settle = 0;
  endfunction

  task body();
    bit [31:0] value;
    bit slverr;
    bit [47:0] addr;
    bit [511:0] data;
    int first;

    // Check reset values
    phase("register reset values");
    env.reg_read(12'h000, value);
    check(value == 32'h504C_4301, $sformatf("ID reads %h", value));
    env.reg_read(12'h004, value);
    check(value == {9'h0, 7'(SB_LINES), 3'h0, 5'(TAGS), 3'h0, 5'($clog2(SETS))}, $sformatf(
          "GEOMETRY reads %h", value));
    env.reg_read(12'h008, value);
    check(value == 0, $sformatf("POLICY reads %h", value));
    env.reg_read(12'h00C, value);
    check(value == 32'h0030_2010, $sformatf("THRESH reads %h", value));
    env.reg_read(12'h010, value);
    check(value == 32'h0000_FFFF, $sformatf("DEFAULT_FP_LO reads %h", value));
    env.reg_read(12'h014, value);
    check(value == 0, $sformatf("DEFAULT_FP_HI reads %h", value));
    env.reg_read(12'h034, value);
    check(value == 0, $sformatf("MAINT_STATUS reads %h", value));
    env.reg_read(12'h144, value);
    check(value == SETS * ROW_SLOTS, $sformatf("HOLE_SLOTS reads %0d", value));
    env.reg_read(12'h088, value);
    check(value == 0, $sformatf("DBG_DATA8 reads %h", value));

    // Miss, then hits on the demanded and a footprint line
    phase("read miss then hits");
    addr = env.addr_of(5, 3, 2);
    void'(env.read(addr, 1, 16'h0042));
    env.wait_idle();
    first = env.sb.entries.size();
    void'(env.read(addr, 1, 16'h0042));
    void'(env.read(env.addr_of(5, 3, 7), 2, 16'h0042));
    env.wait_idle();
    $display("[%0d] hit latency %0d and %0d cycles", env.cycle, latency(first), latency(first + 1));

    // Writes, full and partial, read back
    phase("writes and read back");
    data = rng.line();
    void'(env.write(addr, 3, 16'h0042, data, '1));
    void'(env.read(addr, 3, 16'h0042));
    void'(env.write(env.addr_of(5, 3, 9), 4, 16'h0042, rng.line(), 64'h00FF_0000_F0F0_0001));
    void'(env.read(env.addr_of(5, 3, 9), 4, 16'h0042));
    env.wait_idle();

    // Block miss above the footprint and a write miss
    phase("block miss and write miss");
    void'(env.read(env.addr_of(5, 3, SB_LINES - 3), 5, 16'h0042));
    void'(env.write(env.addr_of(6, 3, 4), 6, 16'h0043, rng.line(), '1));
    void'(env.read(env.addr_of(6, 3, 4), 6, 16'h0043));
    void'(env.write(env.addr_of(7, 4, 1), 7, 16'h0044, rng.line(), 64'h0000_FFFF_0000_0000));
    void'(env.read(env.addr_of(7, 4, 1), 8, 16'h0044));
    env.wait_idle();

    // Register writes are refused where the map says so
    phase("register access errors");
    env.apb_write(12'h000, 32'h1, slverr);
    check(slverr, "write to ID accepted");
    env.apb_read(12'h0FC, value, slverr);
    check(slverr, "read of an unmapped address accepted");
  endtask

endclass

class tb_hit_stream_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    int set_order[$];
    int first;
    int count;
    int lines_per_set;
    longint first_r;
    longint last_r;
    longint total;
    longint worst;
    longint value;
    real rate;
    real mean;
    int id;

    // Bring one 16-line super-block into every set
    phase($sformatf("warming %0d sets", SETS));
    env.set_default_fp(lines(0, 15));
    for (int s = 0; s < SETS; s++) begin
      void'(env.read(env.addr_of(1, s, 0), s % 64, env.fresh_hint()));
      if (s % 64 == 63) env.wait_cycles(1);
    end
    env.drain();

    // Latency on an idle slice
    phase("idle hit latency");
    start_peaks();
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      first = env.sb.entries.size();
      void'(env.read(env.addr_of(1, (i * 37) % SETS, 1 + i), 0, 16'h0));
      env.wait_idle();
      value = latency(first);
      if (value > worst) worst = value;
    end
    $display("[%0d] idle hit latency %0d cycles (target %0d)", env.cycle, worst,
             env.near_mem.read_latency + 8);
    report_peaks("idle hits");
    check(worst <= longint'(env.near_mem.read_latency) + 8, $sformatf(
          "idle hit latency %0d over near latency + 8", worst));
    env.drain();

    // Back-to-back hits over every set
    lines_per_set = SETS >= 1024 ? 4 : 16;
    for (int s = 0; s < SETS; s++) set_order.push_back(s);
    set_order.shuffle();
    phase($sformatf("hit stream of %0d reads", SETS * lines_per_set));
    start_peaks();
    first = env.sb.entries.size();
    id = 0;
    for (int l = 0; l < lines_per_set; l++) begin
      foreach (set_order[i]) begin
        void'(env.read(env.addr_of(1, set_order[i], (l + 4) % 16), id, 16'h0));
        id = (id + 1) % 128;
      end
    end
    env.wait_idle();

    // Throughput and loaded latency
    count   = env.sb.entries.size() - first;
    first_r = -1;
    last_r  = 0;
    total   = 0;
    worst   = 0;
    for (int i = first; i < env.sb.entries.size(); i++) begin
      if (first_r < 0 || env.sb.entries[i].done_cycle < first_r)
        first_r = env.sb.entries[i].done_cycle;
      if (env.sb.entries[i].done_cycle > last_r) last_r = env.sb.entries[i].done_cycle;
      value = latency(i);
      total += value;
      if (value > worst) worst = value;
    end
    rate = real'(count - 1) / real'(last_r - first_r);
    mean = real'(total) / real'(count);
    $display("[%0d] hit stream: %0d responses in %0d cycles, %0.3f per cycle (target 0.9)",
             env.cycle, count, last_r - first_r + 1, rate);
    $display("[%0d] loaded hit latency mean %0.1f max %0d cycles (target %0d)", env.cycle, mean,
             worst, env.near_mem.read_latency + 8);
    report_peaks("hit stream");
    check(rate >= 0.9, $sformatf("hit throughput %0.3f below 0.9", rate));
    check(mean <= real'(env.near_mem.read_latency + 8), $sformatf(
          "loaded hit latency mean %0.1f over near latency + 8", mean));
    check(worst <= longint'(env.near_mem.read_latency) + 8, $sformatf(
          "loaded hit latency max %0d over near latency + 8", worst));
  endtask

endclass

class tb_miss_stream_test extends tb_test;

  // Stream whose far read figure is checked: demand, footprint or dirty
  string checked = "demand";

  function new(string name, tb_env env);
    super.new(name, env);
    if (name == "miss_stream_fp") checked = "footprint";
    if (name == "miss_stream_dirty") checked = "dirty";
  endfunction

  // Far R beats per cycle between the first and the last beat of a phase
  function real far_busy(string label);
    real busy;
    real ar_busy;
    longint window;
    window = env.far_mem.last_r_cycle - env.far_mem.first_r_cycle + 1;
    busy = real'(env.far_mem.window_r_count) / real'(window);
    ar_busy = real'(env.far_mem.ar_busy_cycles) / real'(env.cycle - env.far_mem.first_ar_cycle + 1);
    $display("[%0d] %s: %0d far reads in %0d cycles, R busy %0.3f (target 0.90), AR valid %0.3f",
             env.cycle, label, env.far_mem.window_r_count, window, busy, ar_busy);
    report_peaks(label);
    return busy;
  endfunction

  function void start_stream();
    env.far_mem.start_window();
    start_peaks();
  endfunction

  task body();
    int count;
    int group;
    bit [15:0] hint;
    real busy[string];

    env.set_default_fp(lines(0, 15));

    // One read per super-block
    count = 1024;
    phase($sformatf("%0d super-block misses, demanded line only", count));
    start_stream();
    for (int i = 0; i < count; i++)
      void'(env.read(env.addr_of(64 + i / SETS, i % SETS, 0), i % 64, env.fresh_hint()));
    env.drain();
    busy["demand"] = far_busy("read misses");

    // Every footprint line read, one requester hint, reset thresholds
    count = 256;
    hint = env.fresh_hint();
    phase($sformatf("%0d super-block misses, footprint read under hint %h", count, hint));
    start_stream();
    for (int i = 0; i < count; i++)
      for (int l = 0; l < 16; l++)
        void'(env.read(
            env.addr_of(128 + i / SETS, (i * 7 + 3) % SETS, l), (i * 16 + l) % 128, hint
        ));
    env.drain();
    busy["footprint"] = far_busy("footprint reads");

    // Dirty residents in every tag of a group of sets, unmeasured
    group = SETS >= 128 ? 64 : SETS / 2;
    phase($sformatf("dirty super-blocks in %0d sets", group));
    for (int t = 0; t < TAGS; t++)
      for (int s = 0; s < group; s++)
        for (int l = 0; l < 16; l++)
          void'(env.write(
              env.addr_of(256 + t, SETS - 1 - s, l), (s + l) % 64, env.fresh_hint(), rng.line(), '1
          ));
    env.drain();

    // Read stream whose misses evict the dirty residents
    phase("footprint read stream over dirty victims");
    start_stream();
    for (int t = 0; t < TAGS; t++)
      for (int s = 0; s < group; s++) begin
        hint = env.fresh_hint();
        for (int l = 0; l < 16; l++)
        void'(env.read(env.addr_of(272 + t, SETS - 1 - s, l), (s * 16 + l) % 128, hint));
      end
    env.drain();
    busy["dirty"] = far_busy("dirty victims");

    phase($sformatf(
          "far read busy: demanded line %0.3f, footprint %0.3f, dirty victims %0.3f",
          busy["demand"],
          busy["footprint"],
          busy["dirty"]
          ));
    check(busy[checked] >= 0.90, $sformatf(
          "far read channel busy %0.3f below 0.90 on the %s stream", busy[checked], checked));
  endtask

endclass

class tb_random_test extends tb_test;

  int ops = 3000;
  tb_traffic traffic;
  tb_marker_stream markers;

  function new(string name, tb_env env);
    int value;
    tb_rng marker_rng;
    super.new(name, env);
    if ($value$plusargs("ops=%d", value)) ops = value;
    traffic = new(env, rng);
    marker_rng = new(longint'(env.seed) * 4 + 77);
    markers = new(env, marker_rng);
  endfunction

  // Few sets and tags so every kind of miss and eviction happens
  function void setup();
    int base;
    base = int'(rng.range(0, SETS - 4));
    for (int i = 0; i < 4; i++) traffic.sets.push_back(base + i);
    for (int t = 0; t < TAGS + 6; t++) traffic.tags.push_back(t * 3 + 1);
    for (int h = 0; h < 12; h++) traffic.hints.push_back(16'(rng.next32()));
    env.near_mem.read_jitter  = 10;
    env.near_mem.write_jitter = 10;
    env.far_mem.read_jitter   = 40;
    env.far_mem.write_jitter  = 60;
  endfunction

  task body();
    setup();
    phase($sformatf("%0d mixed requests with configuration markers", ops));
    fork
      begin
        traffic.run(ops);
        markers.stop = 1'b1;
      end
      markers.run();
    join
  endtask

endclass

class tb_backpressure_test extends tb_random_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    setup();
    env.master.rready_percent = 40;
    env.master.bready_percent = 50;
    env.master.gap_percent = 20;
    env.master.skew_percent = 50;
    env.near_mem.ar_ready_percent = 60;
    env.near_mem.aw_ready_percent = 50;
    env.near_mem.w_ready_percent = 70;
    env.far_mem.ar_ready_percent = 50;
    env.far_mem.aw_ready_percent = 60;
    env.far_mem.w_ready_percent = 50;
    env.near_mem.read_jitter = 30;
    env.far_mem.read_jitter = 100;
    traffic.queue_depth = 16;
    traffic.gap_percent = 5;
    phase($sformatf("%0d requests with random ready on every port", ops));
    fork
      begin
        traffic.run(ops);
        markers.stop = 1'b1;
      end
      markers.run();
    join
  endtask

endclass

class tb_reset_test extends tb_random_test;

  function new(string name, tb_env env);
    super.new(name, env);
    ops = 100000;
    settle = 0;
  endfunction

  // Reset in mid-traffic, then a read and an APB read in the first cycle after it
  task reset_during(int busy_cycles, int hold);
    tb_apb_op op;
    bit [47:0] addr;
    int bound;
    int first;

    traffic.stop = 1'b0;
    markers.stop = 1'b0;
    op = new();
    op.addr = 12'h000;
    addr = env.addr_of(traffic.tags[0], traffic.sets[0], 3);
    fork
      traffic.run(ops);
      markers.run();
      begin
        env.wait_cycles(busy_cycles);
        phase($sformatf(
              "reset after %0d cycles of traffic, %0d entries", busy_cycles, env.sb.entries.size()
              ));
        traffic.stop = 1'b1;
        markers.stop = 1'b1;
        env.apply_reset(hold);

        // Queue the first accesses while reset is held
        void'(env.read(addr, 5, 16'h7));
        env.apb.queue.push_front(op);
      end
    join

    env.wait_reset_done();
    while (!op.done) @(posedge env.slice_vif.clk);
    check(
        op.start_cycle == env.reset_release_cycle && op.end_cycle <= op.start_cycle + 3 &&
              op.rdata == 32'h504C_4301 && !op.slverr,
        $sformatf(
        "APB read after reset started %0d ended %0d (release %0d) data %h",
        op.start_cycle,
        op.end_cycle,
        env.reset_release_cycle,
        op.rdata
        ));
    bound = SETS / 8 + 520 + 2;
    first = -1;
    while (first < 0) begin
      foreach (env.sb.entries[i]) if (first < 0 && env.sb.entries[i].kind == ENTRY_READ) first = i;
      if (first < 0) @(posedge env.slice_vif.clk);
    end
    $display("[%0d] first read accepted %0d cycles after reset (bound %0d)", env.cycle,
             env.sb.entries[first].accept_cycle - env.reset_release_cycle, bound);
    check(
        env.sb.entries[first].addr == addr &&
              env.sb.entries[first].accept_cycle - env.reset_release_cycle <= longint'(bound),
        "first read after reset not accepted within the array walk bound");
    env.wait_idle();
  endtask

  task body();
    setup();
    env.far_mem.write_latency = 300;
    reset_during(int'(rng.range(800, 2500)), 5);
    reset_during(int'(rng.range(300, 1500)), 1);

    // Reset again while the array walk is running
    phase("reset during the array walk");
    env.apply_reset(3);
    env.wait_reset_done();
    env.wait_cycles(20);
    check(!env.up_vif.arready, "array walk already over at the second reset");
    env.apply_reset(3);
    env.wait_reset_done();
    reset_during(int'(rng.range(500, 1500)), 7);

    phase("traffic after the last reset");
    traffic.stop = 1'b0;
    markers.stop = 1'b0;
    fork
      begin
        traffic.run(1500);
        markers.stop = 1'b1;
      end
      markers.run();
    join
  endtask

endclass

class tb_illegal_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  task body();
    tb_traffic traffic;
    bit [31:0] value;
    bit slverr;

    // Legal, illegal and exclusive requests on the same IDs
    traffic = new(env, rng);
    traffic.sets = '{1, 2};
    traffic.tags = '{3, 4, 5};
    traffic.id_count = 4;
    traffic.illegal_percent = 40;
    traffic.lock_percent = 20;
    traffic.gap_percent = 5;
    phase("legal, illegal and exclusive requests interleaved");
    traffic.run(600);
    env.wait_idle();

    // Register errors
    phase("register access errors");
    env.apb_write(12'h008, 32'h3, slverr);
    check(slverr, "POLICY 3 accepted");
    env.reg_read(12'h008, value);
    check(value == 0, $sformatf("POLICY reads %h after a refused write", value));
    env.apb_write(12'h030, 32'h0, slverr);
    check(slverr, "MAINT_CMD 0 accepted");
    env.apb_write(12'h030, 32'h3, slverr);
    check(slverr, "MAINT_CMD 3 accepted");
    env.apb_write(12'h100, 32'h5, slverr);
    check(slverr, "write to HITS accepted");
    env.apb_write(12'h064, 32'h1, slverr);
    check(slverr, "write to DBG_STATUS accepted");
    env.apb_read(12'h0B0, value, slverr);
    check(slverr, "read of 0x0B0 accepted");
    env.apb_read(12'hFFC, value, slverr);
    check(slverr, "read of 0xFFC accepted");

    // More traffic so that the refused writes show in the order
    traffic.illegal_percent = 20;
    traffic.run(200);
  endtask

endclass

class tb_flush_test extends tb_test;

  int sets;
  bit [511:0] written[bit [47:0]];

  function new(string name, tb_env env);
    super.new(name, env);
    sets = SETS < 16 ? SETS : 16;
  endfunction

  task write_lines(int tag_lo, int tag_hi);
    bit [ 47:0] addr;
    bit [511:0] data;
    for (int t = tag_lo; t <= tag_hi; t++) begin
      for (int s = 0; s < sets; s++) begin
        for (int k = 0; k < 3; k++) begin
          addr = env.addr_of(t, s, int'(rng.range(0, SB_LINES - 1)));
          data = rng.line();
          void'(env.write(
              addr,
              int'(rng.range(
                  0, 7
              )),
              16'(t * 16 + k),
              data,
              rng.chance(
                  50) ? '1 : rng.strobes()
          ));
          written[addr] = data;
        end
      end
    end
    env.drain();
  endtask

  // Read back every written line of tags lo..hi and compare with far memory
  task read_back(int tag_lo, int tag_hi, bit expect_far);
    int first;
    bit [47:0] addr;
    longint line_addr;
    first = env.sb.entries.size();
    foreach (written[a]) begin
      if (env.tag_of(a) >= tag_lo && env.tag_of(a) <= tag_hi) void'(env.read(a, 9, 16'h1));
    end
    env.wait_idle();
    env.sb.feed_all();
    for (int i = first; i < env.sb.entries.size(); i++) begin
      line_addr = (longint'(env.sb.entries[i].addr) >> 6);
      if (expect_far)
        check(env.far_mem.line_data(line_addr) == env.sb.entries[i].expected_data, $sformatf(
              "line %h not in far memory after flush", env.sb.entries[i].addr));
    end
  endtask

  task irq_check();
    bit [31:0] value;
    env.reg_read(12'h044, value);
    check(value[0] && env.slice_vif.irq, $sformatf(
          "IRQ_STATUS %h irq %0d after maintenance", value, env.slice_vif.irq));
    env.reg_write(12'h044, 32'h1);
    env.reg_read(12'h044, value);
    env.wait_cycles(2);
    check(!value[0] && !env.slice_vif.irq, "maintenance interrupt not cleared");
  endtask

  task body();
    tb_traffic traffic;
    int counts[longint];
    bit slverr;
    bit [47:0] top;

    top = env.base_of(0, SETS - 1);
    env.reg_write(12'h040, 32'h1);

    // Flush on a quiet slice
    phase("dirty lines in tags 1 to 6");
    write_lines(1, 6);
    phase("flush tags 1 and 2");
    env.set_maint_range(env.base_of(1, 0), env.base_of(2, SETS - 1));
    env.reg_write(12'h030, 32'h1);
    env.apb_write(12'h030, 32'h1, slverr);
    check(slverr, "second MAINT_CMD accepted while busy");
    env.wait_maint_done(SETS * 20 + 20000);
    irq_check();
    env.drain();
    read_back(1, 2, 1'b1);

    // Invalidate drops dirty lines
    phase("invalidate tags 3 and 4");
    foreach (written[a]) counts[longint'(a)>>6] = env.far_mem.writes_to(longint'(a) >> 6);
    env.set_maint_range(env.base_of(3, 0), env.base_of(4, SETS - 1));
    env.reg_write(12'h030, 32'h2);
    env.wait_maint_done(SETS * 20 + 20000);
    irq_check();
    env.drain();
    foreach (written[a]) begin
      if (env.tag_of(a) == 3 || env.tag_of(a) == 4) begin
        check(env.far_mem.writes_to(longint'(a) >> 6) == counts[longint'(a)>>6], $sformatf(
              "invalidated line %h written to far memory", a));
      end
    end
    read_back(3, 4, 1'b1);

    // Flush and invalidate under traffic
    traffic = new(env, rng);
    for (int s = 0; s < sets; s++) traffic.sets.push_back(s);
    traffic.tags = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10};
    traffic.write_percent = 50;
    traffic.queue_depth = 12;
    traffic.gap_percent = 0;
    env.far_mem.write_jitter = 100;
    phase("flush tags 1 to 5 under traffic");
    fork
      traffic.run(1500 + SETS);
      begin
        env.wait_cycles(300);
        env.set_maint_range(env.base_of(1, 0), env.base_of(5, SETS - 1));
        env.reg_write(12'h030, 32'h1);
        env.wait_maint_done(SETS * 20 + 40000);
        phase("invalidate tags 6 to 10 under traffic");
        env.set_maint_range(env.base_of(6, 0), env.base_of(10, SETS - 1));
        env.reg_write(12'h030, 32'h2);
        env.wait_maint_done(SETS * 20 + 40000);
        phase("flush everything under traffic");
        env.set_maint_range('0, '1);
        env.reg_write(12'h030, 32'h1);
        env.wait_maint_done(SETS * 20 + 40000);
      end
    join
  endtask

endclass
