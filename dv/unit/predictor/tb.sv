// Predictor unit testbench

module tb;
  import plc_pkg::*;

  localparam int unsigned RANDOM_OPERATIONS = 20000;
  localparam int unsigned DENSE_OPERATIONS = 20000;
  localparam int unsigned INIT_LIMIT = 520;
  localparam int unsigned RESULT_LATENCY = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic init_done;
  logic lookup_valid;
  pred_key_t lookup_key;
  logic lookup_ready;
  logic result_valid;
  pred_result_t result;
  logic update_valid;
  pred_update_t update;
  logic update_ready;

  plc_predictor dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_done_o   (init_done),
      .lookup_valid_i(lookup_valid),
      .lookup_key_i  (lookup_key),
      .lookup_ready_o(lookup_ready),
      .result_valid_o(result_valid),
      .result_o      (result),
      .update_valid_i(update_valid),
      .update_i      (update),
      .update_ready_o(update_ready)
  );

  // Update queue of the tag pipeline, with records reserved and filled later
  localparam int unsigned RECORDS = 4;
  localparam int unsigned REC_W = $clog2(RECORDS);
  localparam int unsigned QUEUE_OPERATIONS = 20000;

  logic queue_push;
  logic [TAGS:0] queue_push_valid;
  pred_update_t [TAGS:0] queue_push_update;
  logic queue_reserve;
  logic [TAGS:0] queue_reserve_valid;
  pred_key_t [TAGS:0] queue_reserve_key;
  logic [REC_W-1:0] queue_reserve_idx;
  logic [1:0] queue_fill;
  logic [1:0][REC_W-1:0] queue_fill_idx;
  logic [1:0][TAGS:0] queue_fill_valid;
  pred_update_t [1:0][TAGS:0] queue_fill_update;
  logic [1:0][PRED_IDX_W-1:0] queue_query;
  logic [1:0] queue_clash;
  logic queue_last_valid;
  pred_update_t queue_last;
  logic queue_space;
  logic queue_out_valid;
  pred_update_t queue_out;
  logic queue_out_ready;

  plc_tag_updates #(
      .RECORDS(RECORDS)
  ) queue (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .push_i             (queue_push),
      .push_valid_i       (queue_push_valid),
      .push_update_i      (queue_push_update),
      .reserve_i          (queue_reserve),
      .reserve_valid_i    (queue_reserve_valid),
      .reserve_key_i      (queue_reserve_key),
      .reserve_idx_o      (queue_reserve_idx),
      .place_fill_i       (queue_fill[0]),
      .place_fill_idx_i   (queue_fill_idx[0]),
      .place_fill_valid_i (queue_fill_valid[0]),
      .place_fill_update_i(queue_fill_update[0]),
      .dec_fill_i         (queue_fill[1]),
      .dec_fill_idx_i     (queue_fill_idx[1]),
      .dec_fill_valid_i   (queue_fill_valid[1]),
      .dec_fill_update_i  (queue_fill_update[1]),
      .query_index_i      (queue_query),
      .clash_o            (queue_clash),
      .last_valid_o       (queue_last_valid),
      .last_update_o      (queue_last),
      .space_o            (queue_space),
      .update_valid_o     (queue_out_valid),
      .update_o           (queue_out),
      .update_ready_i     (queue_out_ready)
  );

  // Queue model: records in decision order, a reserved one without its updates yet
  typedef struct {
    bit filled;
    int index;
    bit early;
    pred_update_t updates[$];
    pred_key_t named[$];
  } model_record_t;

  model_record_t records[$];
  int queue_handed = 0;
  int queue_stopped = 0;
  int queue_clashes = 0;
  int queue_lasts = 0;

  function automatic void record_updates(ref pred_update_t updates[$], input logic [TAGS:0] valid,
                                         input pred_update_t [TAGS:0] items);
    updates.delete();
    for (int i = 0; i <= TAGS; i++) if (valid[i]) updates.push_back(items[i]);
  endfunction

  // Table model: per set, ways with ptag, footprint and recency rank
  typedef struct {
    bit valid;
    logic [PRED_PTAG_W-1:0] ptag;
    line_vec_t footprint;
    int rank;
  } model_way_t;

  typedef model_way_t model_table_t[PRED_SETS][PRED_WAYS];

  // Every accepted update applied in order, and only those written by the DUT so far
  model_table_t table_model;
  model_table_t written_model;
  pred_update_t unwritten[$];
  pred_result_t expected[$];
  longint take_cycle[$];
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int lookups = 0;
  int hits = 0;
  int refused_run = 0;
  int worst_refused = 0;
  bit update_taken = 1'b0;
  bit lookup_taken = 1'b0;

  // Lookups whose answer depends on unwritten updates
  int bypass_lookups = 0;
  int bypass_hits = 0;
  int bypass_evictions = 0;
  int bypass_refreshes = 0;

  // Reads of a row in the cycle it is written
  int lookup_forwards = 0;
  int update_forwards = 0;

  function automatic void model_reset(ref model_table_t table_ref);
    for (int s = 0; s < PRED_SETS; s++) begin
      for (int w = 0; w < PRED_WAYS; w++) begin
        table_ref[s][w].valid = 1'b0;
        table_ref[s][w].ptag = '0;
        table_ref[s][w].footprint = '0;
        table_ref[s][w].rank = w;
      end
    end
  endfunction

  function automatic void model_update(ref model_table_t table_ref, input pred_update_t item);
    int set;
    int target;
    set = int'(pred_index(item.key));
    target = -1;
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (target < 0 && table_ref[set][w].valid && table_ref[set][w].ptag == pred_ptag(item.key))
        target = w;
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (target < 0 && !table_ref[set][w].valid) target = w;
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (target < 0 && table_ref[set][w].rank == PRED_WAYS - 1) target = w;
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (table_ref[set][w].rank < table_ref[set][target].rank) table_ref[set][w].rank++;
    end
    table_ref[set][target].rank = 0;
    table_ref[set][target].valid = 1'b1;
    table_ref[set][target].ptag = pred_ptag(item.key);
    table_ref[set][target].footprint = item.used;
  endfunction

  function automatic pred_result_t model_lookup(ref model_table_t table_ref, input pred_key_t key);
    pred_result_t answer;
    int set;
    answer = '0;
    set = int'(pred_index(key));
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (table_ref[set][w].valid && table_ref[set][w].ptag == pred_ptag(key)) begin
        answer.hit = 1'b1;
        answer.footprint = table_ref[set][w].footprint;
      end
    end
    return answer;
  endfunction

  // Key that lands in a chosen set with a chosen partial tag
  function automatic pred_key_t key_for(int set, int ptag);
    logic [PRED_PTAG_W-1:0] tag_bits;
    logic [ PRED_IDX_W-1:0] low;
    tag_bits = PRED_PTAG_W'(ptag);
    low = PRED_IDX_W'(set) ^ tag_bits[8:0] ^ {5'b0, tag_bits[12:9]};
    return {tag_bits, low};
  endfunction

  // Classify a lookup by what the unwritten updates change
  function automatic void count_bypass(pred_key_t key, pred_result_t want);
    pred_result_t stale;
    bit touched;
    stale   = model_lookup(written_model, key);
    touched = 1'b0;
    foreach (unwritten[i]) begin
      if (pred_index(unwritten[i].key) == pred_index(key)) touched = 1'b1;
    end
    if (touched) bypass_lookups++;
    if (want.hit && !stale.hit) bypass_hits++;
    if (!want.hit && stale.hit) bypass_evictions++;
    if (want.hit && stale.hit && want.footprint != stale.footprint) bypass_refreshes++;
  endfunction

  // Check the update queue against its model
  always @(posedge clk) begin
    if (rst_n) begin
      bit handed;
      bit pop;
      handed = queue_out_valid && queue_out_ready;
      pop = records.size() != 0 && records[0].filled &&
          (records[0].updates.size() == 0 || (records[0].updates.size() == 1 && handed));
      if (records.size() != 0 && !records[0].filled) begin
        queue_stopped++;
        if (queue_out_valid) begin
          failed++;
          $display("FAIL update queue handed an update past a reserved record");
        end
      end
      // History sets still outside the predictor, and the youngest update
      for (int q = 0; q < 2; q++) begin
        bit want;
        want = 1'b0;
        foreach (records[r]) begin
          if (!records[r].filled) begin
            foreach (records[r].named[k])
            if (pred_index(records[r].named[k]) == queue_query[q]) want = 1'b1;
          end else begin
            foreach (records[r].updates[k])
            if (!(r == 0 && k == 0 && handed) && pred_index(
                    records[r].updates[k].key
                ) == queue_query[q])
              want = 1'b1;
          end
        end
        if (queue_clash[q] == want) passed++;
        else begin
          failed++;
          $display("FAIL update queue clash %0b for set %0d, expected %0b", queue_clash[q],
                   queue_query[q], want);
        end
        if (want) queue_clashes++;
      end
      begin
        bit want;
        int live;
        want = 1'b0;
        if (records.size() != 0) begin
          live = records[$].updates.size() - ((records.size() == 1 && handed) ? 1 : 0);
          want = records[$].filled && records[$].early && live > 0;
        end
        if (queue_last_valid != want) begin
          failed++;
          $display("FAIL update queue last flag %0b, expected %0b", queue_last_valid, want);
        end else if (want && queue_last != records[$].updates[$]) begin
          failed++;
          $display("FAIL update queue last key %h, expected %h", queue_last.key,
                   records[$].updates[$].key);
        end else begin
          passed++;
          if (want) queue_lasts++;
        end
      end
      if (handed) begin
        if (records.size() == 0 || !records[0].filled || records[0].updates.size() == 0) begin
          failed++;
          $display("FAIL update queue handed an update with none due");
        end else begin
          if (queue_out == records[0].updates[0]) passed++;
          else begin
            failed++;
            $display("FAIL update queue handed key %h, expected %h", queue_out.key,
                     records[0].updates[0].key);
          end
          void'(records[0].updates.pop_front());
          queue_handed++;
        end
      end
      if (pop) void'(records.pop_front());
      for (int f = 0; f < 2; f++) begin
        if (queue_fill[f]) begin
          int found;
          found = -1;
          foreach (records[i]) begin
            if (!records[i].filled && records[i].index == int'(queue_fill_idx[f])) found = i;
          end
          if (found < 0) begin
            failed++;
            $display("FAIL fill of record %0d, which is not reserved", queue_fill_idx[f]);
          end else begin
            records[found].filled = 1'b1;
            records[found].early  = queue_fill_valid[f][TAGS];
            record_updates(records[found].updates, queue_fill_valid[f], queue_fill_update[f]);
          end
        end
      end
      if ((queue_push && queue_push_valid != '0) || queue_reserve) begin
        model_record_t item;
        item.filled = !queue_reserve;
        item.index  = int'(queue_reserve_idx);
        item.early  = !queue_reserve && queue_push_valid[TAGS];
        item.updates.delete();
        item.named.delete();
        if (!queue_reserve) record_updates(item.updates, queue_push_valid, queue_push_update);
        else for (int k = 0; k <= TAGS; k++) item.named.push_back(queue_reserve_key[k]);
        records.push_back(item);
      end
    end
  end

  // Random pushes, reservations and late fills, with a random ready
  task automatic queue_traffic(int operations);
    int waiting[$];
    int age[$];
    pred_key_t named[RECORDS][TAGS+1];
    for (int n = 0; n < operations; n++) begin
      @(negedge clk);
      queue_push = 1'b0;
      queue_reserve = 1'b0;
      queue_fill = '0;
      queue_out_ready = $urandom_range(99) < 60;
      for (int q = 0; q < 2; q++)
      queue_query[q] = pred_index(key_for($urandom_range(7), $urandom_range(31)));
      for (int i = 0; i < age.size(); i++) age[i]++;

      // Fill one or two reserved records, with keys their reservation named
      for (int f = 0; f < 2; f++) begin
        if (waiting.size() != 0 && age[0] > 12 && $urandom_range(99) < 20) begin
          int record;
          record = waiting.pop_front();
          void'(age.pop_front());
          queue_fill[f] = 1'b1;
          queue_fill_idx[f] = REC_W'(record);
          queue_fill_valid[f] = (TAGS + 1)'($urandom_range(3) == 0 ? 0 : $urandom());
          for (int i = 0; i <= TAGS; i++) begin
            queue_fill_update[f][i].key  = named[record][$urandom_range(TAGS)];
            queue_fill_update[f][i].used = {$urandom(), $urandom()};
          end
        end
      end

      if (queue_space && $urandom_range(99) < 50) begin
        if ($urandom_range(99) < 40 && waiting.size() < 2) begin
          queue_reserve = 1'b1;
          queue_reserve_valid = '1;
          for (int i = 0; i <= TAGS; i++) begin
            queue_reserve_key[i] = key_for($urandom_range(7), $urandom_range(31));
            named[queue_reserve_idx][i] = queue_reserve_key[i];
          end
          waiting.push_back(int'(queue_reserve_idx));
          age.push_back(0);
        end else begin
          queue_push = 1'b1;
          queue_push_valid = (TAGS + 1)'($urandom());
          for (int i = 0; i <= TAGS; i++) begin
            queue_push_update[i].key  = key_for($urandom_range(7), $urandom_range(31));
            queue_push_update[i].used = {$urandom(), $urandom()};
          end
        end
      end
    end
    @(negedge clk);
    queue_push = 1'b0;
    queue_reserve = 1'b0;
    queue_fill = '0;
    while (waiting.size() != 0) begin
      queue_fill[0] = 1'b1;
      queue_fill_idx[0] = REC_W'(waiting.pop_front());
      queue_fill_valid[0] = '0;
      @(negedge clk);
    end
    queue_fill = '0;
    queue_out_ready = 1'b1;
    repeat (4 * (TAGS + 1) * RECORDS) @(negedge clk);
    check(records.size() == 0 && queue_clash == '0 && !queue_last_valid,
          "update queue drained at the end");
    $display("predictor: update queue handed %0d updates, stopped at a reserved record %0d cycles",
             queue_handed, queue_stopped);
    $display("predictor: %0d history set clashes and %0d youngest updates checked", queue_clashes,
             queue_lasts);
    check(queue_clashes > 1000 && queue_lasts > 1000, "update queue clashes and youngest updates");
    check(queue_handed > 1000, "update queue handed updates");
    check(queue_stopped > 1000, "update queue stopped at reserved records");
  endtask

  // Apply handshakes to the models in acceptance order; same-cycle updates come first. The
  // written model follows the DUT's own table writes, and is used only to classify lookups.
  always @(posedge clk) begin
    update_taken <= update_valid && update_ready;
    lookup_taken <= lookup_valid && lookup_ready;
    if (rst_n) begin
      cycle++;
      if (dut.forward_q && dut.check_q) lookup_forwards++;
      if (dut.forward_q && dut.merge_q) update_forwards++;
      if (dut.pop) begin
        if (unwritten.size() == 0) begin
          failed++;
          $display("FAIL table write without a queued update");
        end else begin
          model_update(written_model, unwritten.pop_front());
        end
      end
      if (update_valid && update_ready) begin
        model_update(table_model, update);
        unwritten.push_back(update);
      end
      if (lookup_valid && !lookup_ready) begin
        refused_run++;
        if (refused_run > worst_refused) worst_refused = refused_run;
      end else begin
        refused_run = 0;
      end
      if (lookup_valid && lookup_ready) begin
        pred_result_t want;
        want = model_lookup(table_model, lookup_key);
        count_bypass(lookup_key, want);
        expected.push_back(want);
        take_cycle.push_back(cycle);
      end
      if (result_valid) begin
        pred_result_t want;
        longint taken;
        if (expected.size() == 0) begin
          failed++;
          $display("FAIL result without a lookup");
        end else begin
          want  = expected.pop_front();
          taken = take_cycle.pop_front();
          lookups++;
          if (want.hit) hits++;
          if (result.hit == want.hit && (!want.hit || result.footprint == want.footprint)) begin
            passed++;
          end else begin
            failed++;
            $display("FAIL lookup %0d: got hit %0b fp %h, expected hit %0b fp %h", lookups,
                     result.hit, result.footprint, want.hit, want.footprint);
          end
          if (cycle - taken != longint'(RESULT_LATENCY)) begin
            failed++;
            $display("FAIL lookup %0d answered %0d cycles after it was taken", lookups,
                     cycle - taken);
          end
        end
      end
    end
  end

  task automatic send_update(pred_key_t key, line_vec_t used);
    update_valid = 1'b1;
    update.key   = key;
    update.used  = used;
    do @(posedge clk); while (!update_ready);
    #1 update_valid = 1'b0;
  endtask

  task automatic send_lookup(pred_key_t key);
    lookup_valid = 1'b1;
    lookup_key   = key;
    do @(posedge clk); while (!lookup_ready);
    #1 lookup_valid = 1'b0;
  endtask

  // Queue updates back to back, then look up at once while they are unwritten
  task automatic send_burst(pred_update_t items[$], pred_key_t key);
    foreach (items[i]) begin
      update_valid = 1'b1;
      update = items[i];
      do @(posedge clk); while (!update_ready);
      #1;
    end
    update_valid = 1'b0;
    send_lookup(key);
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((expected.size() != 0 || dut.count_q != '0) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    #1;
  endtask

  // Check a condition and count it
  task automatic check(bit condition, string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Hold an update valid every cycle, with a lookup every few cycles if asked
  task automatic update_stream(int cycles, int lookup_every, int sets, string label);
    int accepted;
    int looked;
    int most_queued;
    accepted = 0;
    looked = 0;
    most_queued = 0;
    for (int n = 0; n <= cycles; n++) begin
      @(negedge clk);
      if (n > 0 && update_taken) accepted++;
      if (n > 0 && lookup_taken) looked++;
      if (int'(dut.count_q) > most_queued) most_queued = int'(dut.count_q);
      if (n == cycles) break;
      if (!update_valid || update_taken) begin
        update_valid = 1'b1;
        update.key   = key_for($urandom_range(sets - 1) * 97, $urandom_range(5));
        update.used  = {$urandom(), $urandom()};
      end
      if (!lookup_valid || lookup_taken) begin
        lookup_valid = lookup_every != 0 && n % lookup_every == lookup_every - 1;
        lookup_key   = key_for($urandom_range(sets - 1) * 97, $urandom_range(5));
      end
      @(posedge clk);
    end
    update_valid = 1'b0;
    lookup_valid = 1'b0;
    $display("predictor: %s, %0d updates and %0d lookups in %0d cycles, queue reached %0d", label,
             accepted, looked, cycles, most_queued);
    if (lookup_every == 0) begin
      check(accepted == cycles, $sformatf("%s: %0d updates in %0d cycles", label, accepted, cycles
            ));
      check(most_queued <= 1, $sformatf("%s: queue reached %0d", label, most_queued));
    end else begin
      check(looked == cycles / lookup_every, $sformatf("%s: %0d lookups taken", label, looked));
      check(accepted >= cycles - looked, $sformatf(
            "%s: %0d updates beside %0d lookups in %0d cycles", label, accepted, looked, cycles));
    end
    drain();
  endtask

  // Random traffic over a few sets and keys; a rate of 100 keeps a valid every cycle
  task automatic random_traffic(int operations, int update_rate, int lookup_rate, int sets,
                                int ptags, string label);
    for (int n = 0; n < operations; n++) begin
      int set;
      @(negedge clk);
      if (!update_valid || update_taken) begin
        update_valid = $urandom_range(99) < update_rate;
        set = $urandom_range(sets - 1);
        update.key = key_for(set * 97, $urandom_range(ptags - 1));
        update.used = {$urandom(), $urandom()};
      end
      if (!lookup_valid || lookup_taken) begin
        lookup_valid = $urandom_range(99) < lookup_rate;
        set = $urandom_range(sets - 1);
        lookup_key = key_for(set * 97, $urandom_range(ptags - 1));
      end
      @(posedge clk);
      if (n % 5000 == 4999)
        $display(
            "predictor: %s, %0d operations, %0d passed, %0d failed", label, n + 1, passed, failed
        );
    end
    @(negedge clk);
    update_valid = 1'b0;
    lookup_valid = 1'b0;
    drain();
  endtask

  initial begin
    int cycles;
    pred_update_t items[$];
    update_valid = 1'b0;
    lookup_valid = 1'b0;
    update = '0;
    lookup_key = '0;
    queue_push = 1'b0;
    queue_push_valid = '0;
    queue_push_update = '0;
    queue_reserve = 1'b0;
    queue_fill = '0;
    queue_reserve_valid = '0;
    queue_reserve_key = '0;
    queue_query = '0;
    queue_fill_idx = '0;
    queue_fill_valid = '0;
    queue_fill_update = '0;
    queue_out_ready = 1'b0;
    void'($urandom(32'h5EED_0002));
    model_reset(table_model);
    model_reset(written_model);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("predictor: reset walk");
    cycles = 0;
    while (!init_done && cycles < 1000) begin
      @(posedge clk);
      cycles++;
    end
    #1;
    check(init_done && cycles <= INIT_LIMIT, $sformatf("reset walk took %0d cycles", cycles));

    $display("predictor: lookups after reset miss");
    send_lookup(key_for(5, 100));
    send_lookup(key_for(0, 0));
    drain();

    $display("predictor: update then lookup, same cycle and back to back");
    update_valid = 1'b1;
    update.key   = key_for(7, 1);
    update.used  = line_vec_t'(64'hA5);
    lookup_valid = 1'b1;
    lookup_key   = key_for(7, 1);
    @(posedge clk);
    #1 update_valid = 1'b0;
    while (!lookup_ready) @(posedge clk);
    #1 lookup_valid = 1'b0;
    send_update(key_for(7, 1), line_vec_t'(64'h5A));
    send_lookup(key_for(7, 1));
    drain();

    $display("predictor: replacement of the least recent way");
    for (int p = 10; p < 14; p++) send_update(key_for(33, p), line_vec_t'(p));
    send_update(key_for(33, 10), line_vec_t'(64'hF0));
    send_update(key_for(33, 14), line_vec_t'(64'h0F));
    for (int p = 10; p < 15; p++) send_lookup(key_for(33, p));
    drain();
    check(model_lookup(table_model, key_for(33, 11)).hit == 1'b0,
          "model keeps the least recent way");

    // Set 40 holds ptags 20 to 23, with 20 least recent
    $display("predictor: unwritten updates evict, refresh and insert the looked-up key");
    for (int p = 20; p < 24; p++) send_update(key_for(40, p), line_vec_t'(p));
    drain();
    items = '{'{key_for(40, 24), line_vec_t'(24)}};
    send_burst(items, key_for(40, 20));
    items = '{'{key_for(40, 21), line_vec_t'(64'h21)}, '{key_for(40, 25), line_vec_t'(25)}};
    send_burst(items, key_for(40, 21));
    drain();
    check(expected.size() == 0, "directed lookups answered");

    // Key refreshed, then pushed out by four newer keys, one of them repeated
    items = '{
        '{key_for(41, 1), line_vec_t'(1)},
        '{key_for(41, 2), line_vec_t'(2)},
        '{key_for(41, 3), line_vec_t'(3)},
        '{key_for(41, 2), line_vec_t'(22)},
        '{key_for(41, 4), line_vec_t'(4)}
    };
    send_burst(items, key_for(41, 1));
    items = '{'{key_for(41, 5), line_vec_t'(5)}};
    send_burst(items, key_for(41, 1));
    send_lookup(key_for(41, 2));
    drain();

    // Row key at rank 1 survives three queued keys when one of them is already above it
    items = '{'{key_for(42, 1), line_vec_t'(1)}, '{key_for(42, 2), line_vec_t'(2)}};
    send_burst(items, key_for(42, 1));
    drain();
    items = '{
        '{key_for(42, 2), line_vec_t'(12)},
        '{key_for(42, 3), line_vec_t'(3)},
        '{key_for(42, 4), line_vec_t'(4)}
    };
    send_burst(items, key_for(42, 1));
    items = '{'{key_for(42, 5), line_vec_t'(5)}};
    send_burst(items, key_for(42, 1));
    drain();

    $display("predictor: one update per cycle, alone and with lookups in between");
    update_stream(200, 0, 1, "updates alone, one set");
    update_stream(200, 0, 3, "updates alone, three sets");
    update_stream(200, 4, 1, "lookup every 4 cycles, one set");
    update_stream(200, 2, 2, "lookup every 2 cycles, two sets");

    $display("predictor: %0d random operations", RANDOM_OPERATIONS);
    random_traffic(RANDOM_OPERATIONS, 33, 25, 4, 8, "mixed");

    $display("predictor: %0d operations with updates and lookups back to back", DENSE_OPERATIONS);
    random_traffic(DENSE_OPERATIONS, 100, 50, 2, 6, "back to back");
    random_traffic(DENSE_OPERATIONS, 90, 40, 1, 7, "one set");

    // Lookups every cycle keep the port, so they also see a full queue of unwritten updates
    random_traffic(DENSE_OPERATIONS / 10, 100, 100, 1, 6, "lookup every cycle");

    check(expected.size() == 0, "every lookup answered");
    check(hits > 100 && hits < lookups - 100, $sformatf("%0d hits over %0d lookups", hits, lookups
          ));
    check(worst_refused == 0, $sformatf("a lookup was refused %0d cycles in a row", worst_refused));
    $display("predictor: %0d lookups behind unwritten updates of their set", bypass_lookups);
    $display("predictor: unwritten updates gave %0d hits, %0d evictions, %0d new footprints",
             bypass_hits, bypass_evictions, bypass_refreshes);
    check(bypass_hits > 100, "lookups hit on an unwritten update");
    check(bypass_evictions > 100, "lookups missed on an unwritten eviction");
    check(bypass_refreshes > 100, "lookups took an unwritten footprint");
    $display("predictor: %0d lookups and %0d updates read a row in its write cycle",
             lookup_forwards, update_forwards);
    check(lookup_forwards > 100, "lookups took the row being written");
    check(update_forwards > 100, "updates took the row being written");

    $display("predictor: %0d operations on the tag pipeline's update queue", QUEUE_OPERATIONS);
    queue_traffic(QUEUE_OPERATIONS);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "predictor unit test failed");
    $finish;
  end

endmodule
