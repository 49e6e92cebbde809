// Stage 4 order of a write against a block miss of its set

class tb_dec_stage4_write_test extends tb_stage4_test;

  int shift_tag = 471;
  int move_tag  = 472;
  int first_set = 2;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Build the layout of one round on an empty set and return the line the write goes to.
  // Shift: S holds lines 0 and 2 at slots 0 and 1, and the block miss on line 1 moves
  // line 2 up. Relocation: S holds line 0 at slot 0 and N line 0 at slot 1, and the block
  // miss on line 1 of S moves N to slot 2. Each move reads the written slot first.
  task prepare(int set, bit relocate, output int target_tag, output int target_line);
    if (relocate) begin
      env.set_default_fp(64'h0);
      send_read(shift_tag, set, 0, 1);
      send_read(move_tag, set, 0, 1);
      target_tag  = move_tag;
      target_line = 0;
    end else begin
      env.set_default_fp(64'h5);
      send_read(shift_tag, set, 0, 1);
      target_tag  = shift_tag;
      target_line = 2;
    end
    env.set_default_fp(64'h0);
    env.drain();
  endtask

  // A full write hit waits in stage 4 behind stalled near reads, and a block miss of its
  // set that moves the written line follows it. The move must read the slot only after
  // the write, so the moved line holds the written data.
  task body();
    int depth;
    int set;
    int round;
    int first;
    int target_tag;
    int target_line;
    int moves;
    if (!needs_default_lines()) return;

    // Make the queue line present and measure the pipeline depth
    phase("queue line and the depth of the stalled pipeline");
    env.set_default_fp(64'h0);
    send_read(queue_tag, queue_set, 0, 10);
    env.drain();
    measure_depth(depth);

    // Sweep the reads ahead of the write, so that one round leaves it in stage 4
    round = 0;
    moves = 0;
    for (int ahead = 4; ahead <= depth - 2; ahead++) begin
      for (int relocate = 0; relocate < 2; relocate++) begin
        set = first_set + round;
        round++;
        phase($sformatf(
              "round %0d: %s in set %0d, full write behind %0d stalled reads",
              round,
              relocate ? "relocation" : "shift",
              set,
              ahead
              ));
        prepare(set, relocate[0], target_tag, target_line);

        // Stall the near reads and queue the write and the block miss behind them
        env.near_mem.ar_ready_percent = 0;
        first = env.sb.entries.size();
        for (int q = 0; q < ahead; q++) push_read(queue_tag, queue_set, 0, 10);
        env.wait_accepted(first + ahead);
        void'(env.write(
            env.addr_of(target_tag, set, target_line), 4, env.fresh_hint(), rng.line(), '1
        ));
        env.wait_accepted(first + ahead + 1);
        push_read(shift_tag, set, 1, 6);
        env.wait_accepted(first + ahead + 2);
        env.wait_cycles(60);
        env.near_mem.ar_ready_percent = 100;
        env.wait_idle();

        // Read the moved line and its neighbors back against the model
        send_read(target_tag, set, target_line, 7);
        send_read(shift_tag, set, 0, 7);
        send_read(shift_tag, set, 1, 7);
        env.wait_idle();
        check_layout(set);
        if (model_slot(target_tag, set, target_line) == 2) moves++;
      end
    end

    // Every round must have moved the written line to slot 2
    $display("[%0d] %0d of %0d rounds moved the written line", env.cycle, moves, round);
    check(moves == round, $sformatf("%0d of %0d rounds moved the written line", moves, round));
  endtask

endclass
