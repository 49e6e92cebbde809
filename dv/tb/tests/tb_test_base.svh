// Test base

class tb_test;

  string name;
  tb_env env;
  tb_rng rng;
  int settle = 32;

  function new(string name, tb_env env);
    this.name = name;
    this.env = env;
    rng = new(longint'(env.seed) * 4);
  endfunction

  virtual task body();
  endtask

  task run();
    $display("[%0d] test %s, seed %0d, SETS %0d TAGS %0d SB_LINES %0d, slice %0d", env.cycle, name,
             env.seed, SETS, TAGS, SB_LINES, env.slice_id);
    env.wait_reset_done();
    env.wait_cycles(settle);
    body();
    env.finish();
  endtask

  function void phase(string text);
    $display("[%0d] %s: %s", env.cycle, name, text);
  endfunction

  function void check(bit condition, string text);
    env.sb.check(condition, text);
  endfunction

  // Footprint of lines lo to hi
  function bit [63:0] lines(int lo, int hi);
    bit [63:0] mask;
    mask = '0;
    for (int j = lo; j <= hi && j < SB_LINES; j++) mask[j] = 1'b1;
    return mask;
  endfunction

  function bit [63:0] all_lines();
    return lines(0, SB_LINES - 1);
  endfunction

  // Issue one request and wait until it is accepted, to fix the order
  task send_read(int tag, int set, int line, int id);
    int count;
    count = env.sb.entries.size();
    void'(env.read(env.addr_of(tag, set, line), id, env.fresh_hint()));
    env.wait_accepted(count + 1);
  endtask

  task send_write(int tag, int set, int line, int id, bit [63:0] strb);
    int count;
    count = env.sb.entries.size();
    void'(env.write(env.addr_of(tag, set, line), id, env.fresh_hint(), rng.line(), strb));
    env.wait_accepted(count + 1);
  endtask

  // Latency of entry order from AR handshake to R handshake
  function longint latency(int order);
    return env.sb.entries[order].done_cycle - env.sb.entries[order].accept_cycle;
  endfunction

  // Highest occupancy seen from the ports during one stream
  function void start_peaks();
    env.sb.peak_open_reads  = env.sb.open_reads;
    env.far_mem.peak_reads  = env.far_mem.reads.size();
    env.far_mem.peak_writes = env.far_mem.writes.size() + env.far_mem.aw_id_queue.size();
  endfunction

  function void report_peaks(string label);
    $display(
        "[%0d] %s: at most %0d reads awaiting R, %0d far reads and %0d far writes outstanding",
        env.cycle, label, env.sb.peak_open_reads, env.far_mem.peak_reads, env.far_mem.peak_writes);
  endfunction

  // Fail unless the geometry allows the directed layout
  function bit needs_default_lines();
    if (SB_LINES == 64 && TAGS >= 8 && SETS >= 64) return 1'b1;
    check(1'b0, $sformatf("%s needs SB_LINES = 64", name));
    return 1'b0;
  endfunction

endclass
