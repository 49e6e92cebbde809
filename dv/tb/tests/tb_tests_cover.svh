// Resource limit tests

class tb_cover_limits_test extends tb_test;

  int near_reads_peak;
  int near_writes_peak;
  bit sampling;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Track the near operations outstanding at the near memory
  task sample_near();
    forever begin
      @(posedge env.slice_vif.clk);
      if (sampling) begin
        if (env.near_mem.reads.size() > near_reads_peak)
          near_reads_peak = env.near_mem.reads.size();
        if (env.near_mem.writes.size() + env.near_mem.aw_id_queue.size() > near_writes_peak)
          near_writes_peak = env.near_mem.writes.size() + env.near_mem.aw_id_queue.size();
      end
    end
  endtask

  // Bring a 16-line super-block of tag into each of the first sets
  task warm(int tag, int sets);
    for (int s = 0; s < sets; s++)
      void'(env.read(env.addr_of(tag, s, 0), s % 64, env.fresh_hint()));
    env.drain();
  endtask

  // Hold RREADY low until the response buffer is full
  task fill_response_buffer();
    int count;
    longint responses;
    phase($sformatf("%0d read hits with RREADY low", RBUF_ENTRIES + 16));
    env.master.rready_percent = 0;
    count = env.sb.entries.size();
    responses = env.sb.r_count;
    for (int i = 0; i < RBUF_ENTRIES + 16; i++) begin
      void'(env.read(env.addr_of(40, i % 16, i / 16 % 16), i % 256, env.fresh_hint()));
    end
    env.wait_accepted(count + RBUF_ENTRIES);
    env.wait_cycles(200);
    $display("[%0d] %0d reads open, %0d accepted of %0d", env.cycle, env.sb.open_reads,
             env.sb.entries.size() - count, RBUF_ENTRIES + 16);
    check(env.sb.open_reads == RBUF_ENTRIES && env.sb.entries.size() - count == RBUF_ENTRIES,
          $sformatf("%0d reads open with RREADY low, expected %0d", env.sb.open_reads, RBUF_ENTRIES
          ));
    check(env.sb.r_count == responses, "R handshake while RREADY was low");
    phase("release RREADY");
    env.master.rready_percent = 100;
    env.wait_idle();
  endtask

  // Stream hits behind a slow near read channel
  task fill_near_reads();
    phase("read hits with a near read latency of 400");
    env.near_mem.read_latency = 400;
    near_reads_peak = 0;
    sampling = 1'b1;
    for (int i = 0; i < 2 * NEAR_RD_MAX; i++) begin
      void'(env.read(env.addr_of(40, i % 16, 1 + i / 16), i % 64, env.fresh_hint()));
    end
    env.wait_idle();
    sampling = 1'b0;
    env.near_mem.read_latency = 40;
    $display("[%0d] at most %0d near reads outstanding", env.cycle, near_reads_peak);
    check(near_reads_peak == NEAR_RD_MAX, $sformatf(
          "%0d near reads outstanding at most, expected %0d", near_reads_peak, NEAR_RD_MAX));
  endtask

  // Stream misses whose fills meet a slow near write channel
  task fill_near_writes();
    phase("read misses with a near write latency of 400");
    env.near_mem.write_latency = 400;
    near_writes_peak = 0;
    sampling = 1'b1;
    for (int s = 0; s < 32; s++) void'(env.read(env.addr_of(41, s, 0), s, env.fresh_hint()));
    env.wait_idle();
    sampling = 1'b0;
    env.near_mem.write_latency = 40;
    $display("[%0d] at most %0d near writes outstanding", env.cycle, near_writes_peak);
    check(near_writes_peak == NEAR_WR_MAX, $sformatf(
          "%0d near writes outstanding at most, expected %0d", near_writes_peak, NEAR_WR_MAX));
  endtask

  // Evict dirty super-blocks of whole rows while far B is delayed
  task fill_write_back_buffer();
    int row_sbs;
    int sets;
    int first_set;
    longint writes_before;
    row_sbs = ROW_SLOTS / SB_LINES;
    sets = WBB_ENTRIES / SB_LINES + 1;
    first_set = SETS / 2;
    phase($sformatf("%0d dirty super-blocks of %0d lines evicted with far B delayed", sets, SB_LINES
          ));
    env.set_default_fp(all_lines());
    for (int s = 0; s < sets; s++) begin
      for (int l = 0; l < SB_LINES; l++) begin
        void'(env.write(env.addr_of(50, first_set + s, l), s, env.fresh_hint(), rng.line(), '1));
      end
      env.wait_idle();
      for (int t = 1; t < row_sbs; t++) send_read(50 + t, first_set + s, 0, 1);
    end
    env.drain();
    env.far_mem.write_latency = 3000;
    writes_before = env.far_mem.aw_count;
    for (int s = 0; s < sets; s++) send_read(50 + row_sbs, first_set + s, 0, 2);
    env.drain();
    env.far_mem.write_latency = 150;
    $display("[%0d] %0d far write-backs", env.cycle, env.far_mem.aw_count - writes_before);
    check(env.far_mem.aw_count - writes_before == longint'(sets * SB_LINES), $sformatf(
          "%0d far write-backs, expected %0d", env.far_mem.aw_count - writes_before, sets * SB_LINES
          ));
    env.set_default_fp(lines(0, 15));
  endtask

  task body();
    env.set_default_fp(lines(0, 15));
    fork
      sample_near();
    join_none
    phase("warming 16 sets");
    warm(40, 16);
    fill_response_buffer();
    fill_near_reads();
    fill_near_writes();
    fill_write_back_buffer();
  endtask

endclass
