// Performance target tests

class tb_holes_test extends tb_test;

  int blocks_per_class = 8;
  int warmup_visits = 1000;
  int measure_visits = 1000;
  int sample_every = 100;
  real target_percent = 10.0;
  int queue_depth = 16;

  // Requester classes of the 16/32/64 mix
  int classes = 3;
  bit [15:0] class_hint[3] = '{16'h0101, 16'h0102, 16'h0103};
  int class_lines[3] = '{16, 32, 64};
  int class_weight[3] = '{34, 33, 33};

  bit [31:0] lcg_state;
  int next_id;
  int samples;
  real slice_sum;
  real model_sum;

  function new(string name, tb_env env);
    super.new(name, env);
  endfunction

  // Step the LCG
  function int unsigned lcg_next();
    lcg_state = lcg_state * 32'd1664525 + 32'd1013904223;
    return lcg_state >> 8;
  endfunction

  function real percent(int slots);
    return 100.0 * real'(slots) / real'(SETS * ROW_SLOTS);
  endfunction

  // Read every line of one footprint from line 0 up
  task visit(int set, int tag, int lines, bit [15:0] hint);
    for (int line = 0; line < lines; line++) begin
      while (env.master.read_queue.size() >= queue_depth) @(posedge env.slice_vif.clk);
      void'(env.read(env.addr_of(tag, set, line), next_id, hint));
      next_id = (next_id + 1) % 64;
    end
  endtask

  // Compare the gauge with the model on a drained slice
  task read_gauge(int number);
    bit [31:0] value;
    int expected;
    env.drain();
    env.sb.feed_all();
    env.reg_read(12'h144, value);
    expected = plc_ref_counter('h144);
    $display("[%0d] %s: visit %0d, HOLE_SLOTS %0d (%0.2f%%), model %0d (%0.2f%%)", env.cycle, name,
             number, value, percent(int'(value)), expected, percent(expected));
    check(int'(value) == expected, $sformatf(
          "HOLE_SLOTS after visit %0d reads %0d, model %0d", number, value, expected));
    slice_sum += percent(int'(value));
    model_sum += percent(expected);
    samples++;
  endtask

  task body();
    int  pick;
    int  set;
    int  block;
    int  index;
    int  limit;
    real slice_mean;
    real model_mean;

    if (SETS != 64 || TAGS != 8 || SB_LINES != 64) begin
      check(1'b0, $sformatf("%s needs SETS 64, TAGS 8 and SB_LINES 64", name));
      return;
    end

    env.set_policy(2);
    lcg_state = 1;
    phase($sformatf("warm-up of %0d visits", warmup_visits));
    for (int number = 1; number <= warmup_visits + measure_visits; number++) begin
      pick  = int'(lcg_next() % 100);
      set   = int'(lcg_next() % SETS);
      block = int'(lcg_next() % blocks_per_class);

      // Pick the class by its weight
      index = 0;
      limit = class_weight[0];
      while (pick >= limit && index + 1 < classes) begin
        index++;
        limit += class_weight[index];
      end

      visit(set, index * blocks_per_class + block + 1, class_lines[index], class_hint[index]);

      // Report and sample
      if (number == warmup_visits)
        phase($sformatf("measuring %0d visits, sampled every %0d", measure_visits, sample_every));
      if (number > warmup_visits && number % sample_every == 0) read_gauge(number);
      else if (number % 250 == 0) phase($sformatf("%0d visits issued", number));
    end

    slice_mean = slice_sum / samples;
    model_mean = model_sum / samples;
    phase(
        $sformatf(
        "slice %0.2f%% model %0.2f%% (target below %0.0f%%)", slice_mean, model_mean, target_percent
        ));
    check(slice_mean < target_percent, $sformatf(
          "mean hole fraction %0.2f%% not below %0.0f%%", slice_mean, target_percent));
  endtask

endclass
