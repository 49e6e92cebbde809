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
    logic [NUM_W-1:0]            count;
    logic                        any_free;
    logic [WAY_W-1:0]            free_way;
    logic [NUM_W-1:0]            lru_pos;
    policy_e                     policy;
    logic [SLOT_W:0]             need;
    logic [EXT-1:0][WAY_W-1:0]   way;
    logic [EXT-1:0][SLOT_W-1:0]  start;
    logic [EXT-1:0][SLOT_W-1:0]  stop;
    logic [SLOT_W:0]             first_size;
    logic [EXT-1:0][RANK_W-1:0]  rank;
  } sorted_t;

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
  function automatic logic placed_clear(vsel_req_t req, vsel_result_t res);
    logic ok;

    ok = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      if (req.valid[i] && !res.evict[i]) begin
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

  // Check a slot-ordered resident list the selector can hold after stage 1
  function automatic logic sorted_ok(sorted_t list);
    logic             ok;
    logic [SLOT_W:0]  size;
    logic [SLOT_W+1:0] reach;

    ok = list.count <= NUM_W'(TAGS) && list.any_free == (list.count < NUM_W'(TAGS));
    ok = ok && list.need != '0 && list.need <= (SLOT_W + 1)'(SB_LINES);
    ok = ok && list.policy <= POLICY_MAX_MIN;
    if (list.count != '0) begin
      ok = ok && list.lru_pos < list.count;
      ok = ok && NUM_W'(list.rank[list.lru_pos]) == list.count - 1'b1;
      ok = ok && list.first_size == {1'b0, list.stop[0] - list.start[0]};
    end

    for (int k = 0; k < TAGS; k++) begin
      if (NUM_W'(k) < list.count) begin
        size = {1'b0, list.stop[k] - list.start[k]};
        ok = ok && size != '0 && size <= (SLOT_W + 1)'(SB_LINES);
        ok = ok && NUM_W'(list.rank[k]) < list.count;
        ok = ok && !(list.any_free && list.way[k] == list.free_way);
        for (int j = 0; j < TAGS; j++) begin
          if (j != k && NUM_W'(j) < list.count) begin
            ok = ok && list.way[j] != list.way[k] && list.rank[j] != list.rank[k];
          end
        end

        // Each resident ends before the next one starts
        reach = (SLOT_W + 2)'(list.start[k]) + (SLOT_W + 2)'(size);
        if (NUM_W'(k + 1) < list.count) begin
          ok = ok && reach <= (SLOT_W + 2)'(list.start[k+1]);
        end else if (NUM_W'(k + 1) == list.count) begin
          ok = ok && reach <= (SLOT_W + 2)'(list.start[0]) + (SLOT_W + 2)'(ROW_SLOTS);
        end
      end
    end

    // The second copy repeats the first
    for (int k = 1; k < EXT; k++) begin
      for (int n = 1; n <= TAGS; n++) begin
        if (NUM_W'(n) == list.count && k >= n && k < 2 * n) begin
          ok = ok && list.way[k] == list.way[k-n] && list.start[k] == list.start[k-n];
          ok = ok && list.stop[k] == list.stop[k-n] && list.rank[k] == list.rank[k-n];
        end
      end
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
      req.size[k] = {1'b0, list.stop[k] - list.start[k]};
      req.rank[k] = list.rank[k];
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

endpackage
