// Directed cases from the design reviews

class tb_r1_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A fill and a shift both move line 8, with requests held on each
  task body();
    int set;
    int tag;
    if (!needs_default_lines()) return;
    for (int k = 0; k < 4; k++) begin
      set = 5 + 3 * k;
      tag = 17 + k;
      phase($sformatf("fill, shift and held requests in set %0d", set));
      env.set_default_fp(64'h10F);
      send_read(tag, set, 0, 1);
      send_read(tag, set, 8, 2);
      if (k % 2 == 1) send_write(tag, set, 8, 3, rng.strobes());
      send_read(tag, set, 5, 4);
      send_read(tag, set, 8, 5);
      send_write(tag, set, 8, 6, '1);
      send_read(tag, set, 8, 7);
      send_write(tag, set, 8, 8, 64'h0000_0000_FFFF_0000);
      send_read(tag, set, 8, 9);
      check(env.far_mem.outstanding() != 0, "fill finished before the requests were decided");
    end
  endtask

endclass

class tb_r2_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A flush evicts V behind filling S, then a block miss grows S into V's slots. The far
  // reads of S are held until the block miss is accepted, so the fill is still running at
  // the flush step on every seed.
  task body();
    int set;
    bit busy_fill;
    longint start;
    if (!needs_default_lines()) return;
    set = 2;
    phase("dirty V at slot 0, three full super-blocks after it");
    env.set_maint_range(env.base_of(33, set), env.base_of(33, set));
    env.set_default_fp(lines(0, 15));
    send_write(33, set, 0, 1, '1);
    for (int l = 1; l < 4; l++) send_write(33, set, l, 1, rng.strobes());
    env.set_default_fp(all_lines());
    for (int t = 34; t < 37; t++) send_read(t, set, 0, 2);
    env.drain();

    // Hold the fill of S in the far model
    phase("S fills the last 48 slots while V is flushed");
    for (int l = 0; l < 48; l++) env.far_mem.hold_read(env.addr_of(37, set, l));
    env.set_default_fp(lines(0, 47));
    send_read(37, set, 0, 3);
    start = env.cycle;
    while (env.far_mem.held_reads() < 48 && env.cycle - start < 2000) env.wait_cycles(1);
    check(env.far_mem.held_reads() == 48, $sformatf(
          "%0d far reads of S held, expected 48", env.far_mem.held_reads()));

    // Flush V, then grow S past its fill
    env.reg_write(12'h030, 32'h1);
    env.wait_maint_step(set);
    busy_fill = env.far_mem.held_reads() != 0;
    send_read(37, set, SB_LINES - 1, 4);
    send_read(37, set, 30, 5);
    send_read(33, set, 1, 6);
    send_read(33, set, 0, 7);
    check(busy_fill, "S's fill ended before the flush step");

    phase("release the fill of S");
    env.far_mem.release_all();
    env.wait_maint_done(SETS * 20 + 20000);
  endtask

endclass

class tb_r3_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // N is evicted by a block miss of S while N fills and holds a write
  task body();
    int set;
    bit busy_fill;
    if (!needs_default_lines()) return;

    // Build S, a 48-line placeholder and a full row, then drop the placeholder
    phase("S, a placeholder and a full row in sets 7 and 8");
    for (int k = 0; k < 2; k++) begin
      set = 7 + k;
      env.set_default_fp(lines(0, 15));
      send_read(49, set, 0, 1);
      env.set_default_fp(lines(0, 47));
      send_read(55, set, 0, 2);
      env.set_default_fp(all_lines());
      for (int t = 51; t < 54; t++) send_read(t, set, 0, 3);
    end
    env.drain();
    env.set_maint_range(env.base_of(55, 0), env.base_of(55, SETS - 1));
    env.reg_write(12'h030, 32'h2);
    env.wait_maint_done(SETS * 20 + 20000);

    // N takes the placeholder's slots, right after S
    for (int k = 0; k < 2; k++) begin
      set = 7 + k;
      phase($sformatf("fill N, write N.40, block miss on S in set %0d", set));
      env.set_default_fp(lines(0, 47));
      send_read(50, set, 0, 2);
      send_write(50, set, 40, 4, k == 0 ? rng.strobes() : '1);
      send_read(49, set, 20, 5);
      env.wait_cycles(30);
      busy_fill = env.far_mem.outstanding() != 0;
      send_read(50, set, 40, 6);
      send_read(50, set, 41, 7);
      check(busy_fill, "N's fill ended before the block miss");
      env.drain();
    end
  endtask

endclass

class tb_r4_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Line 5 of Y is evicted dirty twice while the far model reorders writes
  task body();
    int set;
    if (!needs_default_lines()) return;
    set = 0;
    env.far_mem.write_latency = 200;
    env.far_mem.write_jitter = 600;
    env.set_maint_range(env.base_of(65, set), env.base_of(65, set));
    env.set_default_fp(lines(0, 15));
    phase("Y dirty, then a full set behind it");
    send_write(65, set, 5, 1, '1);
    env.drain();
    for (int t = 66; t < 65 + TAGS; t++) send_read(t, set, 0, 2);

    phase("evict Y, refetch and rewrite line 5, flush Y");
    send_read(65 + TAGS, set, 0, 3);
    send_read(65, set, 5, 4);
    send_write(65, set, 5, 5, '1);
    env.reg_write(12'h030, 32'h1);
    env.wait_maint_step(set);
    send_read(65, set, 5, 6);
    send_write(65, set, 5, 7, rng.strobes());
    send_read(65, set, 5, 8);
    env.wait_maint_done(SETS * 20 + 20000);
  endtask

endclass

class tb_r5_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // A flush over an evicted super-block waits for its far B
  task body();
    int set;
    bit [31:0] value;
    set = SETS / 2;
    env.far_mem.write_latency = SETS * 3 + 2000;
    env.set_maint_range(env.base_of(81, set), env.base_of(81, set));
    env.set_default_fp(lines(0, 15));
    phase("S dirty, then a full set");
    send_write(81, set, 0, 1, '1);
    for (int l = 1; l < 4; l++) send_write(81, set, l, 1, rng.strobes());
    env.drain();
    for (int t = 82; t < 82 + TAGS - 1; t++) send_read(t, set, 0, 2);

    phase("evict S, then flush its range with far B delayed");
    send_read(82 + TAGS, set, 0, 3);
    env.reg_write(12'h030, 32'h1);
    env.reg_read(12'h034, value);
    check(value[0], "MAINT_STATUS not busy right after the command");
    env.wait_maint_done(SETS * 3 + 30000);
  endtask

endclass

class tb_r11_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Read right after a write to the same line
  task body();
    int set;
    int order;
    int slow;
    longint value;
    bit [31:0] raw_waits;
    set = 9;
    env.set_default_fp(lines(0, 15));
    send_read(97, set, 0, 1);
    env.drain();
    slow = 0;
    for (int i = 0; i < 8; i++) begin
      phase($sformatf("write then read line %0d", i + 1));
      send_write(97, set, i + 1, 1, i % 2 == 0 ? rng.strobes() : '1);
      order = env.sb.entries.size();
      send_read(97, set, i + 1, 2);
      env.wait_idle();
      value = latency(order);
      $display("[%0d] read after write: %0d cycles", env.cycle, value);
      if (value > longint'(env.near_mem.read_latency) + 8) slow++;
    end
    env.drain();
    env.reg_read(12'h130, raw_waits);
    $display("[%0d] RAW_WAITS %0d, slow reads %0d", env.cycle, raw_waits, slow);
    check(int'(raw_waits) >= slow, "reads delayed behind writes not counted in RAW_WAITS");
  endtask

endclass

class tb_c1_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Requests to a relocating neighbour keep their order
  task body();
    int set;
    if (!needs_default_lines()) return;
    for (int k = 0; k < 4; k++) begin
      set = 11 + k;
      phase($sformatf("relocate N in set %0d with a write held on it", set));
      env.set_default_fp(lines(0, 15));
      send_read(113, set, 0, 1);
      send_read(114, set, 0, 1);
      env.drain();
      send_read(113, set, 20, 2);
      send_write(114, set, 3, 3, k < 2 ? '1 : rng.strobes());
      send_read(114, set, 3, 4);
      send_write(114, set, 3, 5, rng.strobes());
      send_read(114, set, 3, 6);
      send_read(114, set, 15, 7);
      env.drain();
    end
  endtask

endclass

class tb_c2_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Writes and far traffic complete while RREADY is low
  task body();
    longint writes_before;
    longint start;
    int count;
    env.set_default_fp(lines(0, 15));
    env.master.rready_percent = 0;
    phase("16 read misses with RREADY low");
    count = env.sb.entries.size();
    for (int i = 0; i < 16; i++)
      void'(env.read(env.addr_of(129, (20 + i) % SETS, 0), i, env.fresh_hint()));
    env.wait_accepted(count + 16);

    phase("writes behind the held reads");
    writes_before = env.sb.b_count;
    for (int i = 0; i < 16; i++) begin
      void'(env.write(
          env.addr_of(130, (20 + i) % SETS, 0), 16 + i, env.fresh_hint(), rng.line(), '1
      ));
      void'(env.write(
          env.addr_of(
              129, (20 + i) % SETS, 1 + i % 8
          ),
          32 + i,
          env.fresh_hint(),
          rng.line(),
          rng.strobes()
      ));
    end
    start = env.cycle;
    while (env.sb.b_count - writes_before < 32 && env.cycle - start < 10000)
      @(posedge env.slice_vif.clk);
    check(env.sb.b_count - writes_before == 32, $sformatf(
          "%0d of 32 writes answered with RREADY low", env.sb.b_count - writes_before));
    while (env.far_mem.outstanding() != 0 && env.cycle - start < 10000)
      @(posedge env.slice_vif.clk);
    check(env.far_mem.outstanding() == 0, "far traffic stalled with RREADY low");
    check(env.sb.r_count == 0, "R handshake while RREADY was low");

    phase("release RREADY");
    env.master.rready_percent = 100;
  endtask

endclass

class tb_c3_test extends tb_test;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Fill, flush of a dirty line, its refetch and three full-row misses in one set
  task body();
    int set;
    if (!needs_default_lines()) return;
    set = 1;
    env.set_maint_range(env.base_of(145, set), env.base_of(145, set));
    env.set_default_fp(lines(0, 15));
    phase("dirty D");
    send_write(145, set, 0, 1, '1);
    for (int l = 1; l < 4; l++) send_write(145, set, l, 1, rng.strobes());
    env.drain();

    phase("fill A, flush D, refetch D, three 64-line misses");
    env.set_default_fp(all_lines());
    send_read(146, set, 0, 2);
    env.reg_write(12'h030, 32'h1);
    env.wait_maint_step(set);
    send_read(145, set, 1, 3);
    for (int t = 147; t < 150; t++) send_read(t, set, 0, 4 + t - 147);
    env.wait_maint_done(SETS * 20 + 20000);
  endtask

endclass
