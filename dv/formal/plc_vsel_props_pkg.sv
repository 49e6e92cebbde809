// Victim selector property functions

package plc_vsel_props_pkg;
  import plc_pkg::*;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W+1:0] span_t;
  typedef logic [RANK_W:0] count_t;
  typedef logic [TAGS-1:0][WAY_W-1:0] ring_t;

  localparam int unsigned NUM_W = $clog2(TAGS + 1);
  localparam int unsigned EXT = 2 * TAGS;

  // Stage 1 registers of the selector: residents in slot order, repeated once
  typedef struct packed {
    logic [NUM_W-1:0]           count;
    logic                       any_free;
    logic [WAY_W-1:0]           free_way;
    logic [NUM_W-1:0]           lru_pos;
    policy_e                    policy;
    logic [SLOT_W:0]            need;
    logic [EXT-1:0][WAY_W-1:0]  way;
    logic [EXT-1:0][SLOT_W-1:0] start;
    logic [EXT-1:0][SLOT_W-1:0] stop;
    logic [SLOT_W:0]            first_size;
    logic [EXT-1:0][RANK_W-1:0] rank;
  } sorted_t;

  localparam int unsigned SUM_W = $clog2(TAGS * TAGS + 1);

  // Stage 2 registers of the selector
  typedef struct packed {
    logic [NUM_W-1:0]            count;
    logic                        any_free;
    logic [WAY_W-1:0]            free_way;
    policy_e                     policy;
    logic [SLOT_W:0]             need;
    logic [TAGS-1:0]             fit;
    logic [TAGS-1:0][SLOT_W:0]   gap;
    logic [TAGS-1:0][SLOT_W-1:0] gap_place;
    logic [TAGS-1:0]             cand;
    logic [TAGS-1:0][SLOT_W:0]   run_span;
    logic [TAGS-1:0][SLOT_W-1:0] run_place;
    logic [TAGS-1:0][NUM_W-1:0]  run_len;
    logic [TAGS-1:0][RANK_W-1:0] run_min;
    logic [TAGS-1:0][SUM_W-1:0]  run_sum;
    logic [TAGS-1:0][TAGS-1:0]   run_mask;
    logic [TAGS-1:0][NUM_W-1:0]  left_pos;
    logic [TAGS-1:0][SLOT_W:0]   left_reach;
    logic [TAGS-1:0][SLOT_W:0]   right_reach;
    logic [TAGS-1:0][TAGS-1:0]   left_mask;
    logic [TAGS-1:0][TAGS-1:0]   right_mask;
    logic [TAGS-1:0][SLOT_W-1:0] left_place;
    logic [TAGS-1:0][SLOT_W-1:0] left_first;
  } choice_t;

  // One candidate run of stage 2, with its index for ties
  typedef struct packed {
    logic [RANK_W-1:0] min;
    logic [SUM_W-1:0]  sum;
    logic [NUM_W-1:0]  len;
    logic [SLOT_W:0]   span;
    logic [SLOT_W-1:0] place;
    logic [WAY_W-1:0]  index;
  } run_t;

  // Count slots upward from one slot to another, wrapping at the row end
  function automatic slot_t slot_dist(slot_t from, slot_t to);
    return slot_t'(to - from);
  endfunction

  // Check a request the tag pipeline can send
  function automatic logic layout_ok(vsel_req_t req);
    logic   ok;
    count_t count;

    count = '0;
    for (int i = 0; i < TAGS; i++) begin
      count = count + count_t'(req.valid[i]);
    end

    ok = req.need != '0 && req.need <= (SLOT_W + 1)'(SB_LINES) && req.policy <= POLICY_MAX_MIN;

    for (int i = 0; i < TAGS; i++) begin
      if (req.valid[i]) begin
        ok = ok && req.size[i] != '0 && req.size[i] <= (SLOT_W + 1)'(SB_LINES);
        ok = ok && count_t'(req.rank[i]) < count;
        for (int j = 0; j < TAGS; j++) begin
          if (j != i && req.valid[j]) begin
            ok = ok && req.rank[i] != req.rank[j];
            ok = ok && (SLOT_W + 1)'(slot_dist(req.start[i], req.start[j])) >= req.size[i];
          end
        end
      end
    end
    return ok;
  endfunction

  // Check the placed block against every surviving resident
  function automatic logic placed_clear(vsel_req_t req, vsel_result_t res, int only = -1);
    logic ok;

    ok = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      if ((only < 0 || only == i) && req.valid[i] && !res.evict[i]) begin
        ok = ok && (SLOT_W + 1)'(slot_dist(res.place, req.start[i])) >= req.need;
        ok = ok && (SLOT_W + 1)'(slot_dist(req.start[i], res.place)) >= req.size[i];
      end
    end
    return ok;
  endfunction

  // Check the new tag goes to a free or evicted way
  function automatic logic way_ok(vsel_req_t req, vsel_result_t res);
    return !req.valid[res.way] || res.evict[res.way];
  endfunction

  // Check every tag holds a resident of one size
  function automatic logic full_equal(vsel_req_t req);
    logic ok;

    ok = &req.valid;
    for (int i = 1; i < TAGS; i++) begin
      ok = ok && req.size[i] == req.size[0];
    end
    return ok;
  endfunction

  // Check valid ways are numbered in slot order
  function automatic logic ways_sorted(vsel_req_t req);
    logic ok;

    ok = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      for (int j = i + 1; j < TAGS; j++) begin
        ok = ok && (!req.valid[i] || !req.valid[j] || req.start[i] < req.start[j]);
      end
    end
    return ok;
  endfunction

  // List the ways in their own order
  function automatic ring_t way_order();
    ring_t ring;

    for (int k = 0; k < TAGS; k++) begin
      ring[k] = WAY_W'(k);
    end
    return ring;
  endfunction

  // Order the ways by start slot, assuming every tag is valid
  function automatic ring_t slot_order(vsel_req_t req);
    ring_t  ring;
    count_t position;

    ring = '0;
    for (int i = 0; i < TAGS; i++) begin
      position = '0;
      for (int j = 0; j < TAGS; j++) begin
        position = position + count_t'(req.start[j] < req.start[i]);
      end
      ring[position[RANK_W-1:0]] = WAY_W'(i);
    end
    return ring;
  endfunction

  // Find the longest of the shortest covering runs, one run per resident
  function automatic count_t longest_run(vsel_req_t req, ring_t ring);
    span_t gap[TAGS];
    span_t span;
    count_t shortest;
    count_t longest;
    logic [WAY_W-1:0] way;
    logic [WAY_W-1:0] next_way;

    for (int k = 0; k < TAGS; k++) begin
      way = ring[k];
      next_way = ring[(k+1)%TAGS];
      gap[k] = span_t'(slot_dist(slot_t'(req.start[way] + req.size[way]), req.start[next_way]));
    end

    longest = '0;
    for (int k = 0; k < TAGS; k++) begin
      span = gap[(k+TAGS-1)%TAGS];
      shortest = count_t'(TAGS);
      for (int r = 1; r < TAGS; r++) begin
        span = span + span_t'(req.size[ring[(k+r-1)%TAGS]]) + gap[(k+r-1)%TAGS];
        if (shortest == count_t'(TAGS) && span >= span_t'(req.need)) begin
          shortest = count_t'(r);
        end
      end
      if (shortest > longest) begin
        longest = shortest;
      end
    end
    return longest;
  endfunction

  // Count the most recent residents MAX_MIN keeps when runs hold at most run residents
  function automatic count_t max_min_kept(count_t run);
    return count_t'(TAGS / int'(run)) - count_t'(1);
  endfunction

  // Check no evicted resident ranks below a limit
  function automatic logic ranks_kept(vsel_req_t req, vsel_result_t res, count_t kept);
    logic ok;

    ok = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      if (res.evict[i]) begin
        ok = ok && count_t'(req.rank[i]) >= kept;
      end
    end
    return ok;
  endfunction

  // Check the counts, request fields and least recent position of a resident list
  function automatic logic sorted_head_ok(sorted_t list);
    logic ok;

    ok = list.count <= NUM_W'(TAGS) && list.any_free == (list.count < NUM_W'(TAGS));
    ok = ok && list.need != '0 && list.need <= (SLOT_W + 1)'(SB_LINES);
    ok = ok && list.policy <= POLICY_MAX_MIN;
    if (list.count != '0) begin
      ok = ok && list.lru_pos < list.count;
      ok = ok && NUM_W'(list.rank[list.lru_pos]) == list.count - 1'b1;
      ok = ok && list.first_size == {1'b0, list.stop[0] - list.start[0]};
    end
    return ok;
  endfunction

  // Check the size, rank and way of every listed resident
  function automatic logic sorted_entries_ok(sorted_t list);
    logic            ok;
    logic [SLOT_W:0] size;

    ok = 1'b1;
    for (int k = 0; k < TAGS; k++) begin
      if (NUM_W'(k) < list.count) begin
        size = {1'b0, list.stop[k] - list.start[k]};
        ok   = ok && size != '0 && size <= (SLOT_W + 1)'(SB_LINES);
        ok   = ok && NUM_W'(list.rank[k]) < list.count;
        ok   = ok && !(list.any_free && list.way[k] == list.free_way);
        for (int j = 0; j < TAGS; j++) begin
          if (j != k && NUM_W'(j) < list.count) begin
            ok = ok && list.way[j] != list.way[k] && list.rank[j] != list.rank[k];
          end
        end
      end
    end
    return ok;
  endfunction

  // Check every pair of residents is apart in slot order, and the second copy repeats the first
  function automatic logic sorted_order_ok(sorted_t list, int only = -1);
    logic                          ok;
    logic [SLOT_W-1:0]             size;
    logic [  TAGS-1:0][SLOT_W+1:0] reach;

    ok = 1'b1;
    for (int k = 0; k < TAGS; k++) begin
      size = list.stop[k] - list.start[k];
      reach[k] = (SLOT_W + 2)'(list.start[k]) + (SLOT_W + 2)'(size);
    end

    // A later resident starts after an earlier one ends, and ends before it starts again
    for (int j = 0; j < TAGS; j++) begin
      for (int k = j + 1; k < TAGS; k++) begin
        if ((only < 0 || only == k) && NUM_W'(k) < list.count) begin
          ok = ok && reach[j] <= (SLOT_W + 2)'(list.start[k]);
          ok = ok && reach[k] <= (SLOT_W + 2)'(list.start[j]) + (SLOT_W + 2)'(ROW_SLOTS);
        end
      end
    end

    for (int k = 1; k < EXT; k++) begin
      for (int n = 1; n <= TAGS; n++) begin
        if ((only < 0 || only == k - n) && NUM_W'(n) == list.count && k >= n && k < 2 * n) begin
          ok = ok && list.way[k] == list.way[k-n] && list.start[k] == list.start[k-n];
          ok = ok && list.stop[k] == list.stop[k-n] && list.rank[k] == list.rank[k-n];
        end
      end
    end
    return ok;
  endfunction

  // Check a slot-ordered resident list the selector can hold after stage 1
  function automatic logic sorted_ok(sorted_t list);
    return sorted_head_ok(list) && sorted_entries_ok(list) && sorted_order_ok(list);
  endfunction

  // Check the slot-order position of every valid resident
  function automatic logic positions_ok(vsel_req_t req, logic [NUM_W-1:0] count,
                                        logic [TAGS-1:0][NUM_W-1:0] pos);
    logic             ok;
    logic [NUM_W-1:0] valid_count;
    logic             taken;

    valid_count = '0;
    for (int i = 0; i < TAGS; i++) begin
      valid_count = valid_count + NUM_W'(req.valid[i]);
    end

    ok = count == valid_count;
    for (int i = 0; i < TAGS; i++) begin
      if (req.valid[i]) begin
        ok = ok && pos[i] < count;
        for (int j = 0; j < TAGS; j++) begin
          if (j != i && req.valid[j] && req.start[i] < req.start[j]) begin
            ok = ok && pos[i] < pos[j];
          end

          // A later position starts after this resident ends, and ends before it starts again
          if (j != i && req.valid[j] && pos[i] < pos[j]) begin
            ok = ok && (SLOT_W + 2)'(req.start[i]) + (SLOT_W + 2)'(req.size[i]) <=
                (SLOT_W + 2)'(req.start[j]);
            ok = ok && (SLOT_W + 2)'(req.start[j]) + (SLOT_W + 2)'(req.size[j]) <=
                (SLOT_W + 2)'(req.start[i]) + (SLOT_W + 2)'(ROW_SLOTS);
          end
        end
      end
    end

    // Every position below the count is taken
    for (int k = 0; k < TAGS; k++) begin
      taken = 1'b0;
      for (int i = 0; i < TAGS; i++) begin
        if (req.valid[i] && pos[i] == NUM_W'(k)) taken = 1'b1;
      end
      ok = ok && (NUM_W'(k) >= count || taken);
    end
    return ok;
  endfunction

  // Check a resident list holds the valid residents of a request in slot order
  function automatic logic sorted_from(vsel_req_t req, sorted_t list);
    logic             ok;
    logic [NUM_W-1:0] count;
    logic [WAY_W-1:0] way;

    count = '0;
    for (int i = 0; i < TAGS; i++) begin
      count = count + NUM_W'(req.valid[i]);
    end

    ok = list.count == count && list.any_free == !(&req.valid);
    ok = ok && !(list.any_free && req.valid[list.free_way]);
    ok = ok && list.policy == req.policy && list.need == req.need;
    for (int k = 0; k < TAGS; k++) begin
      way = list.way[k];
      if (NUM_W'(k) < list.count) begin
        ok = ok && req.valid[way] && list.start[k] == req.start[way];
        ok = ok && list.stop[k] == req.start[way] + req.size[way][SLOT_W-1:0];
        ok = ok && list.rank[k] == req.rank[way];
      end
    end
    return ok;
  endfunction

  // Restate a resident list as a request whose ways are the list positions
  function automatic vsel_req_t sorted_request(sorted_t list);
    vsel_req_t req;

    req = '0;
    req.policy = list.policy;
    req.need = list.need;
    for (int k = 0; k < TAGS; k++) begin
      req.valid[k] = NUM_W'(k) < list.count;
      req.start[k] = list.start[k];
      req.size[k]  = {1'b0, list.stop[k] - list.start[k]};
      req.rank[k]  = list.rank[k];
    end
    return req;
  endfunction

  // Restate a result by list position, with a free way mapped to the first free position
  function automatic vsel_result_t sorted_result(sorted_t list, vsel_result_t res);
    vsel_result_t pos_res;

    pos_res = '0;
    pos_res.place = res.place;
    pos_res.way = WAY_W'(list.count);
    for (int k = 0; k < TAGS; k++) begin
      if (NUM_W'(k) < list.count) begin
        pos_res.evict[k] = res.evict[list.way[k]];
        if (res.way == list.way[k]) pos_res.way = WAY_W'(k);
      end
    end
    return pos_res;
  endfunction

  // Check a result evicts only ways on the list
  function automatic logic sorted_evict_ok(sorted_t list, vsel_result_t res);
    logic ok;
    logic listed;

    ok = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      listed = 1'b0;
      for (int k = 0; k < TAGS; k++) begin
        if (NUM_W'(k) < list.count && list.way[k] == WAY_W'(i)) listed = 1'b1;
      end
      ok = ok && (!res.evict[i] || listed);
    end
    return ok;
  endfunction

  // Check a block placed at a slot, evicting a set of ways, clears the other residents
  function automatic logic mask_clear(sorted_t list, logic [SLOT_W-1:0] place,
                                      logic [TAGS-1:0] mask);
    vsel_result_t res;

    res = '0;
    res.place = place;
    res.evict = mask;
    return placed_clear(
        sorted_request(list), sorted_result(list, res)
    ) && sorted_evict_ok(
        list, res
    );
  endfunction

  // Check the stage 2 fields that every policy passes on
  function automatic logic choice_copy_ok(sorted_t list, choice_t choice);
    return choice.count == list.count && choice.any_free == list.any_free &&
        choice.free_way == list.free_way && choice.policy == list.policy &&
        choice.need == list.need;
  endfunction

  // Check every fitting gap takes the block without eviction
  function automatic logic choice_fit_ok(sorted_t list, choice_t choice, int only = -1);
    logic ok;

    ok = 1'b1;
    for (int k = 0; k < TAGS; k++) begin
      if ((only < 0 || only == k) && choice.fit[k]) begin
        ok = ok && NUM_W'(k) < list.count && mask_clear(list, choice.gap_place[k], '0);
      end
    end
    return ok;
  endfunction

  // Check every candidate run takes the block once its residents are evicted
  function automatic logic choice_run_ok(sorted_t list, choice_t choice, int only = -1);
    logic ok;

    ok = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      ok = ok && choice.cand[i] == (NUM_W'(i) < list.count);
      if ((only < 0 || only == i) && NUM_W'(i) < list.count) begin
        ok = ok && choice.run_len[i] != '0 && choice.run_len[i] <= list.count;
        ok = ok && choice.run_mask[i] != '0;
        ok = ok && mask_clear(list, choice.run_place[i], choice.run_mask[i]);
      end
    end
    return ok;
  endfunction

  // Check the step order and masks that the expansion result relies on
  function automatic logic choice_steps_ok(sorted_t list, choice_t choice);
    logic ok;

    ok = 1'b1;
    for (int j = 1; j < TAGS; j++) begin
      if (NUM_W'(j) < list.count) begin
        ok = ok && choice.left_pos[j] + 1'b1 >= NUM_W'(j);
      end
    end
    for (int a = 0; a < TAGS; a++) begin
      if (NUM_W'(a) < list.count) begin
        ok = ok && choice.left_mask[a] != '0;
      end
    end
    return ok;
  endfunction

  // Check every expansion from the least recent resident that covers the block clears it
  function automatic logic choice_lru_ok(sorted_t list, choice_t choice, int only = -1);
    logic              ok;
    logic [SLOT_W+1:0] span;
    logic [  TAGS-1:0] mask;

    ok = 1'b1;
    for (int a = 0; a < TAGS; a++) begin
      for (int b = 0; (only < 0 || only == a) && a + b < TAGS; b++) begin
        span = (SLOT_W + 2)'(choice.left_reach[a]) + (SLOT_W + 2)'(choice.right_reach[b]);
        mask = choice.left_mask[a] | choice.right_mask[b];
        if (NUM_W'(a + b + 1) < list.count && span >= (SLOT_W + 2)'(list.need)) begin
          ok = ok && mask_clear(list, choice.left_place[a], mask);
        end
        if (NUM_W'(a + b + 1) == list.count) begin
          ok = ok && mask_clear(list, choice.left_first[a], mask);
        end
      end
    end
    return ok;
  endfunction

  // Check MAX_MIN has a run that keeps the most recent residents
  function automatic logic choice_max_min_ok(sorted_t list, choice_t choice);
    vsel_req_t req;
    count_t    kept;
    logic      ok;
    logic      found;

    req = sorted_request(list);
    kept = max_min_kept(longest_run(req, way_order()));
    ok = 1'b1;
    found = 1'b0;
    if (full_equal(req) && req.policy == POLICY_MAX_MIN) begin
      for (int i = 0; i < TAGS; i++) begin
        for (int k = 0; k < TAGS; k++) begin
          if (choice.run_mask[i][list.way[k]]) begin
            ok = ok && choice.run_min[i] <= list.rank[k];
          end
        end
        if (count_t'(choice.run_min[i]) >= kept) found = 1'b1;
      end
      ok = ok && found;
    end
    return ok;
  endfunction

  // Check run a scores above run b, in the order the selector uses between candidate runs
  function automatic logic run_above(policy_e policy, run_t a, run_t b);
    logic [SUM_W+NUM_W-1:0] score_a;
    logic [SUM_W+NUM_W-1:0] score_b;

    if (policy == POLICY_MAX_AVG) begin
      score_a = a.sum * b.len;
      score_b = b.sum * a.len;
    end else begin
      score_a = (SUM_W + NUM_W)'(a.min);
      score_b = (SUM_W + NUM_W)'(b.min);
    end
    if (score_a != score_b) return score_a > score_b;
    if (a.span != b.span) return a.span < b.span;
    if (a.place != b.place) return a.place < b.place;
    return a.index < b.index;
  endfunction

  // Take candidate run i of stage 2
  function automatic run_t run_of(choice_t choice, int i);
    run_t run;

    run.min   = choice.run_min[i];
    run.sum   = choice.run_sum[i];
    run.len   = choice.run_len[i];
    run.span  = choice.run_span[i];
    run.place = choice.run_place[i];
    run.index = WAY_W'(i);
    return run;
  endfunction

  // Check a matrix of pairwise wins between candidate runs follows run_above
  function automatic logic runs_compared(choice_t choice, logic [TAGS-1:0][TAGS-1:0] beats);
    logic ok;

    ok = 1'b1;
    for (int a = 0; a < TAGS; a++) begin
      for (int b = 0; b < TAGS; b++) begin
        if (a != b && choice.cand[a] && choice.cand[b]) begin
          ok = ok && beats[a][b] == run_above(choice.policy, run_of(choice, a), run_of(choice, b));
        end
      end
    end
    return ok;
  endfunction

  // Check a result is one of the stage 2 candidates the policy allows
  function automatic logic result_pick_ok(choice_t choice, vsel_result_t res);
    logic              picked;
    logic [SLOT_W+1:0] span;
    logic [  TAGS-1:0] mask;

    picked = 1'b0;
    if (choice.count == '0) begin
      picked = res.evict == '0;
    end else if (choice.any_free && choice.fit != '0) begin
      for (int k = 0; k < TAGS; k++) begin
        if (choice.fit[k] && res.place == choice.gap_place[k] && res.evict == '0 &&
            res.way == choice.free_way) begin
          picked = 1'b1;
        end
      end
    end else if (choice.policy != POLICY_LRU_EXPAND) begin
      for (int i = 0; i < TAGS; i++) begin
        if (choice.cand[i] && res.place == choice.run_place[i] &&
            res.evict == choice.run_mask[i] && res.evict[res.way]) begin
          picked = 1'b1;
        end
      end
    end else begin
      for (int a = 0; a < TAGS; a++) begin
        for (int b = 0; a + b < TAGS; b++) begin
          span = (SLOT_W + 2)'(choice.left_reach[a]) + (SLOT_W + 2)'(choice.right_reach[b]);
          mask = choice.left_mask[a] | choice.right_mask[b];
          if (res.evict == mask && res.evict[res.way]) begin
            if (NUM_W'(a + b + 1) < choice.count && span >= (SLOT_W + 2)'(choice.need) &&
                res.place == choice.left_place[a]) begin
              picked = 1'b1;
            end
            if (NUM_W'(a + b + 1) == choice.count && res.place == choice.left_first[a]) begin
              picked = 1'b1;
            end
          end
        end
      end
    end
    return picked;
  endfunction

  // Check MAX_MIN takes a candidate run whose minimum rank no other candidate exceeds
  function automatic logic result_best_ok(choice_t choice, vsel_result_t res);
    logic best;
    logic top;

    if (choice.count == '0 || (choice.any_free && choice.fit != '0)) return 1'b1;
    best = 1'b0;
    for (int i = 0; i < TAGS; i++) begin
      if (choice.cand[i] && res.evict == choice.run_mask[i] &&
          res.place == choice.run_place[i]) begin
        top = 1'b1;
        for (int j = 0; j < TAGS; j++) begin
          if (choice.cand[j] && choice.run_min[j] > choice.run_min[i]) top = 1'b0;
        end
        best = best || top;
      end
    end
    return best;
  endfunction

endpackage
