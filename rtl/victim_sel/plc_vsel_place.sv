// Super-block placement

`include "plc_assert.svh"

module plc_vsel_place
  import plc_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  vsel_req_t    req_i,
    output logic         valid_o,
    output vsel_result_t result_o
);

  localparam int unsigned NUM_W = $clog2(TAGS + 1);
  localparam int unsigned EXT = 2 * TAGS;
  localparam int unsigned SUM_W = $clog2(TAGS * TAGS + 1);
  localparam int unsigned SPAN_W = SLOT_W + 1;

  typedef logic [EXT-1:0][WAY_W-1:0] way_list_t;
  typedef logic [EXT-1:0][SLOT_W-1:0] slot_list_t;
  typedef logic [EXT-1:0][SLOT_W:0] size_list_t;
  typedef logic [EXT-1:0][RANK_W-1:0] rank_list_t;

  // Stage 1: slot order
  logic [NUM_W-1:0] count;
  logic [TAGS-1:0][NUM_W-1:0] pos;
  way_list_t sort_way;
  slot_list_t sort_start;
  slot_list_t sort_end;
  // Only a sole resident's size is needed here, for its gap.
  /* verilator lint_off UNUSEDSIGNAL */
  size_list_t sort_size;
  /* verilator lint_on UNUSEDSIGNAL */
  rank_list_t sort_rank;

  plc_vsel_sort u_sort (
      .valid_i(req_i.valid),
      .start_i(req_i.start),
      .size_i (req_i.size),
      .rank_i (req_i.rank),
      .count_o(count),
      .pos_o  (pos),
      .way_o  (sort_way),
      .start_o(sort_start),
      .end_o  (sort_end),
      .size_o (sort_size),
      .rank_o (sort_rank)
  );

  logic [NUM_W-1:0] lru_pos;
  logic [WAY_W-1:0] free_way;

  always_comb begin
    lru_pos  = '0;
    free_way = '0;
    for (int i = TAGS - 1; i >= 0; i--) begin
      if (req_i.valid[i] && NUM_W'(req_i.rank[i]) == count - 1'b1) lru_pos = pos[i];
      if (!req_i.valid[i]) free_way = WAY_W'(i);
    end
  end

  logic r1_valid_q;
  logic [NUM_W-1:0] r1_count_q;
  logic r1_any_free_q;
  logic [WAY_W-1:0] r1_free_way_q;
  logic [NUM_W-1:0] r1_lru_pos_q;
  policy_e r1_policy_q;
  logic [SPAN_W-1:0] r1_need_q;
  way_list_t r1_way_q;
  slot_list_t r1_start_q;
  slot_list_t r1_end_q;
  logic [SLOT_W:0] r1_first_size_q;
  rank_list_t r1_rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r1_valid_q <= 1'b0;
    else r1_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      r1_count_q      <= count;
      r1_any_free_q   <= !(&req_i.valid);
      r1_free_way_q   <= free_way;
      r1_lru_pos_q    <= lru_pos;
      r1_policy_q     <= req_i.policy;
      r1_need_q       <= req_i.need;
      r1_way_q        <= sort_way;
      r1_start_q      <= sort_start;
      r1_end_q        <= sort_end;
      r1_first_size_q <= sort_size[0];
      r1_rank_q       <= sort_rank;
    end
  end

  // Balanced reductions
  // Each function builds a tree through its data dependencies. Folding the values into one
  // accumulator instead maps to a chain TAGS long, which misses timing at TAGS 16.
  typedef logic [TAGS-1:0][RANK_W-1:0] rank_row_t;

  function automatic logic [TAGS-1:0] below(input int n);
    logic [TAGS-1:0] mask;
    for (int b = 0; b < TAGS; b++) mask[b] = b < n;
    return mask;
  endfunction

  function automatic logic [RANK_W-1:0] min_rank(input rank_row_t value);
    logic [2*TAGS-1:1][RANK_W-1:0] node;
    for (int n = 0; n < TAGS; n++) node[TAGS+n] = value[n];
    for (int n = TAGS - 1; n >= 1; n--) begin
      node[n] = (node[2*n+1] < node[2*n]) ? node[2*n+1] : node[2*n];
    end
    return node[1];
  endfunction

  function automatic logic [SUM_W-1:0] sum_ranks(input rank_row_t value);
    logic [2*TAGS-1:1][SUM_W-1:0] node;
    for (int n = 0; n < TAGS; n++) node[TAGS+n] = SUM_W'(value[n]);
    for (int n = TAGS - 1; n >= 1; n--) node[n] = node[2*n] + node[2*n+1];
    return node[1];
  endfunction

  function automatic logic [NUM_W-1:0] count_ones(input logic [TAGS-1:0] value);
    logic [2*TAGS-1:1][NUM_W-1:0] node;
    for (int n = 0; n < TAGS; n++) node[TAGS+n] = NUM_W'(value[n]);
    for (int n = TAGS - 1; n >= 1; n--) node[n] = node[2*n] + node[2*n+1];
    return node[1];
  endfunction

  // Running minimum by recursive doubling
  function automatic rank_row_t running_min(input rank_row_t value);
    rank_row_t scan;
    rank_row_t next;
    scan = value;
    for (int shift = 1; shift < TAGS; shift *= 2) begin
      next = scan;
      for (int j = shift; j < TAGS; j++) begin
        if (scan[j-shift] < scan[j]) next[j] = scan[j-shift];
      end
      scan = next;
    end
    return scan;
  endfunction

  // Stage 2: gaps
  logic [TAGS-1:0] fit;
  logic [TAGS-1:0][SPAN_W-1:0] gap;
  logic [TAGS-1:0][SLOT_W-1:0] gap_place;

  always_comb begin
    for (int k = 0; k < TAGS; k++) begin
      if (r1_count_q == NUM_W'(1)) gap[k] = SPAN_W'(ROW_SLOTS) - r1_first_size_q;
      else gap[k] = {1'b0, r1_start_q[k+1] - r1_end_q[k]};
      fit[k] = NUM_W'(k) < r1_count_q && gap[k] >= r1_need_q;
      gap_place[k] = r1_end_q[k];
    end
  end

  // Stage 2: candidate runs
  logic [TAGS-1:0] cand;
  logic [TAGS-1:0][SPAN_W-1:0] run_span;
  logic [TAGS-1:0][SLOT_W-1:0] run_place;
  logic [TAGS-1:0][NUM_W-1:0] run_len;
  logic [TAGS-1:0][RANK_W-1:0] run_min;
  logic [TAGS-1:0][SUM_W-1:0] run_sum;
  logic [TAGS-1:0][TAGS-1:0] run_mask;

  // Member n of the run from resident i is resident i + n. The span after every member is
  // compared at once, and the first span that covers the block closes the run. Each run has
  // its own block to stay under the unroll limit of the synthesis front end.
  for (genvar i = 0; i < TAGS; i++) begin : g_run
    logic [SLOT_W-1:0] end_prev;
    logic [TAGS-1:0][SPAN_W-1:0] span;
    logic [TAGS-1:0] covers;
    logic [TAGS-1:0] member;
    logic [TAGS-1:0] last;
    logic [TAGS-1:0] at_count;
    rank_row_t min_leaf;
    rank_row_t sum_leaf;

    always_comb begin
      // Spans after each member
      end_prev = (i == 0) ? r1_end_q[r1_count_q-1'b1] : r1_end_q[(i+EXT-1)%EXT];
      for (int n = 0; n < TAGS; n++) begin
        if (NUM_W'(n + 1) == r1_count_q) span[n] = SPAN_W'(ROW_SLOTS);
        else span[n] = {1'b0, r1_start_q[i+n+1] - end_prev};
        covers[n] = NUM_W'(n + 1) <= r1_count_q && span[n] >= r1_need_q;
      end

      // Close the run at the first covering span
      for (int n = 0; n < TAGS; n++) begin
        member[n]   = (covers & below(n)) == '0;
        last[n]     = member[n] && covers[n];
        at_count[n] = last[n] && NUM_W'(n + 1) == r1_count_q;
        min_leaf[n] = member[n] ? r1_rank_q[i+n] : '1;
        sum_leaf[n] = member[n] ? r1_rank_q[i+n] : '0;
      end

      // Score the members
      cand[i]    = NUM_W'(i) < r1_count_q;
      run_min[i] = min_rank(min_leaf);
      run_sum[i] = sum_ranks(sum_leaf);
      for (int w = 0; w < TAGS; w++) begin
        logic [TAGS-1:0] holds;
        for (int n = 0; n < TAGS; n++) holds[n] = member[n] && r1_way_q[i+n] == WAY_W'(w);
        run_mask[i][w] = |holds;
      end

      // Length, span and place of the closed run
      if (covers == '0) begin
        run_len[i]  = r1_count_q;
        run_span[i] = SPAN_W'(ROW_SLOTS);
      end else begin
        run_len[i]  = '0;
        run_span[i] = '0;
        for (int n = 0; n < TAGS; n++) begin
          if (last[n]) begin
            run_len[i]  = run_len[i] | NUM_W'(n + 1);
            run_span[i] = run_span[i] | span[n];
          end
        end
      end
      run_place[i] = (covers == '0 || at_count != '0) ? r1_start_q[i] : end_prev;
    end
  end

  // Stage 2: expansion from the least recent resident
  logic [SLOT_W-1:0] lru_start;
  logic [WAY_W-1:0] lru_way;
  rank_row_t left_rank;
  rank_row_t right_rank;
  logic [TAGS-1:0][WAY_W-1:0] left_way;
  logic [TAGS-1:0][WAY_W-1:0] right_way;
  logic [TAGS-1:0][RANK_W-1:0] left_min;
  logic [TAGS-1:0][RANK_W-1:0] right_min;
  logic [TAGS-1:0][NUM_W-1:0] left_pos;
  logic [TAGS-1:0][SPAN_W-1:0] left_reach;
  logic [TAGS-1:0][SPAN_W-1:0] right_reach;
  logic [TAGS-1:0][TAGS-1:0] left_mask;
  logic [TAGS-1:0][TAGS-1:0] right_mask;
  logic [TAGS-1:0][SLOT_W-1:0] left_place;
  logic [TAGS-1:0][SLOT_W-1:0] left_first;

  // Gather both sides of the least recent resident
  always_comb begin
    lru_start  = r1_start_q[r1_lru_pos_q];
    lru_way    = r1_way_q[r1_lru_pos_q];
    left_rank  = '1;
    right_rank = '1;
    left_way   = '0;
    right_way  = '0;
    for (int j = 1; j < TAGS; j++) begin
      left_rank[j]  = r1_rank_q[r1_lru_pos_q+r1_count_q-NUM_W'(j)];
      right_rank[j] = r1_rank_q[r1_lru_pos_q+NUM_W'(j)];
      left_way[j]   = r1_way_q[r1_lru_pos_q+r1_count_q-NUM_W'(j)];
      right_way[j]  = r1_way_q[r1_lru_pos_q+NUM_W'(j)];
    end
  end

  // Take the running minimum of each side
  always_comb begin
    left_min     = running_min(left_rank);
    right_min    = running_min(right_rank);
    left_min[0]  = '0;
    right_min[0] = '0;
  end

  // Greedy expansion takes whole runs of the two sides in descending order of their running
  // minimum rank, so each resident's step number can be computed without iterating.
  for (genvar j = 0; j < TAGS; j++) begin : g_side
    logic [TAGS-1:0] ahead;

    always_comb begin
      // Ways taken after j steps on each side
      for (int w = 0; w < TAGS; w++) begin
        logic [TAGS-1:0] left_hits;
        logic [TAGS-1:0] right_hits;
        for (int l = 0; l < TAGS; l++) begin
          left_hits[l]  = l >= 1 && l <= j && left_way[l] == WAY_W'(w);
          right_hits[l] = l >= 1 && l <= j && right_way[l] == WAY_W'(w);
        end
        left_mask[j][w]  = lru_way == WAY_W'(w) || left_hits != '0;
        right_mask[j][w] = right_hits != '0;
      end

      // Step of left resident j and the reach of j steps
      for (int l = 0; l < TAGS; l++) begin
        ahead[l] = l >= 1 && NUM_W'(l) < r1_count_q && right_min[l] > left_min[j];
      end
      left_pos[j]    = NUM_W'(j) - 1'b1 + count_ones(ahead);
      left_reach[j]  = {1'b0, lru_start - r1_end_q[r1_lru_pos_q+r1_count_q-NUM_W'(j)-1'b1]};
      right_reach[j] = {1'b0, r1_start_q[r1_lru_pos_q+NUM_W'(j)+1'b1] - lru_start};
      left_place[j]  = r1_end_q[r1_lru_pos_q+r1_count_q-NUM_W'(j)-1'b1];
      left_first[j]  = r1_start_q[r1_lru_pos_q+r1_count_q-NUM_W'(j)];
    end
  end

  logic r2_valid_q;
  logic [NUM_W-1:0] r2_count_q;
  logic r2_any_free_q;
  logic [WAY_W-1:0] r2_free_way_q;
  policy_e r2_policy_q;
  logic [SPAN_W-1:0] r2_need_q;
  logic [TAGS-1:0] r2_fit_q;
  logic [TAGS-1:0][SPAN_W-1:0] r2_gap_q;
  logic [TAGS-1:0][SLOT_W-1:0] r2_gap_place_q;
  logic [TAGS-1:0] r2_cand_q;
  logic [TAGS-1:0][SPAN_W-1:0] r2_run_span_q;
  logic [TAGS-1:0][SLOT_W-1:0] r2_run_place_q;
  logic [TAGS-1:0][NUM_W-1:0] r2_run_len_q;
  logic [TAGS-1:0][RANK_W-1:0] r2_run_min_q;
  logic [TAGS-1:0][SUM_W-1:0] r2_run_sum_q;
  logic [TAGS-1:0][TAGS-1:0] r2_run_mask_q;
  logic [TAGS-1:0][NUM_W-1:0] r2_left_pos_q;
  logic [TAGS-1:0][SPAN_W-1:0] r2_left_reach_q;
  logic [TAGS-1:0][SPAN_W-1:0] r2_right_reach_q;
  logic [TAGS-1:0][TAGS-1:0] r2_left_mask_q;
  logic [TAGS-1:0][TAGS-1:0] r2_right_mask_q;
  logic [TAGS-1:0][SLOT_W-1:0] r2_left_place_q;
  logic [TAGS-1:0][SLOT_W-1:0] r2_left_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r2_valid_q <= 1'b0;
    else r2_valid_q <= r1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (r1_valid_q) begin
      r2_count_q       <= r1_count_q;
      r2_any_free_q    <= r1_any_free_q;
      r2_free_way_q    <= r1_free_way_q;
      r2_policy_q      <= r1_policy_q;
      r2_need_q        <= r1_need_q;
      r2_fit_q         <= fit;
      r2_gap_q         <= gap;
      r2_gap_place_q   <= gap_place;
      r2_cand_q        <= cand;
      r2_run_span_q    <= run_span;
      r2_run_place_q   <= run_place;
      r2_run_len_q     <= run_len;
      r2_run_min_q     <= run_min;
      r2_run_sum_q     <= run_sum;
      r2_run_mask_q    <= run_mask;
      r2_left_pos_q    <= left_pos;
      r2_left_reach_q  <= left_reach;
      r2_right_reach_q <= right_reach;
      r2_left_mask_q   <= left_mask;
      r2_right_mask_q  <= right_mask;
      r2_left_place_q  <= left_place;
      r2_left_first_q  <= left_first;
    end
  end

  // Stage 3: best fit
  logic [TAGS-1:0] fit_win;

  always_comb begin
    for (int k = 0; k < TAGS; k++) begin
      fit_win[k] = r2_fit_q[k];
      for (int j = 0; j < TAGS; j++) begin
        if (j != k && r2_fit_q[j]) begin
          if (r2_gap_q[j] < r2_gap_q[k] || (r2_gap_q[j] == r2_gap_q[k] &&
              (r2_gap_place_q[j] < r2_gap_place_q[k] ||
               (r2_gap_place_q[j] == r2_gap_place_q[k] && j < k)))) begin
            fit_win[k] = 1'b0;
          end
        end
      end
    end
  end

  // Stage 3: scored runs
  logic [TAGS-1:0][TAGS-1:0] run_beats;
  logic [TAGS-1:0] run_win;

  function automatic logic run_better(
      input int a, input int b, input policy_e policy,
      input logic [TAGS-1:0][RANK_W-1:0] run_min_in, input logic [TAGS-1:0][SUM_W-1:0] run_sum_in,
      input logic [TAGS-1:0][NUM_W-1:0] run_len_in, input logic [TAGS-1:0][SPAN_W-1:0] run_span_in,
      input logic [TAGS-1:0][SLOT_W-1:0] run_place_in);
    logic [SUM_W+NUM_W-1:0] score_a;
    logic [SUM_W+NUM_W-1:0] score_b;
    if (policy == POLICY_MAX_AVG) begin
      score_a = run_sum_in[a] * run_len_in[b];
      score_b = run_sum_in[b] * run_len_in[a];
    end else begin
      score_a = (SUM_W + NUM_W)'(run_min_in[a]);
      score_b = (SUM_W + NUM_W)'(run_min_in[b]);
    end
    if (score_a != score_b) return score_a > score_b;
    if (run_span_in[a] != run_span_in[b]) return run_span_in[a] < run_span_in[b];
    if (run_place_in[a] != run_place_in[b]) return run_place_in[a] < run_place_in[b];
    return a < b;
  endfunction

  // Compare every pair of runs
  always_comb begin
    for (int a = 0; a < TAGS; a++) begin
      for (int b = 0; b < TAGS; b++) begin
        run_beats[a][b] = run_better(a, b, r2_policy_q, r2_run_min_q, r2_run_sum_q, r2_run_len_q,
                                     r2_run_span_q, r2_run_place_q);
      end
    end
  end

  // Keep the run that beats every other candidate
  always_comb begin
    for (int a = 0; a < TAGS; a++) begin
      run_win[a] = r2_cand_q[a];
      for (int b = 0; b < TAGS; b++) begin
        if (b != a && r2_cand_q[b] && !run_beats[a][b]) run_win[a] = 1'b0;
      end
    end
  end

  // Stage 3: expansion length
  logic [TAGS-1:0] step_ok;
  logic [TAGS-1:0] step_first;
  logic [TAGS-1:0][NUM_W-1:0] step_left;
  logic [TAGS-1:0][NUM_W-1:0] step_right;
  logic [TAGS-1:0][TAGS-1:0] step_evict;
  logic [TAGS-1:0][SLOT_W-1:0] step_place;

  always_comb begin
    for (int k = 0; k < TAGS; k++) begin
      logic [TAGS-1:0] earlier;
      logic [SPAN_W:0] span;

      // Split k steps between the sides
      for (int j = 0; j < TAGS; j++) begin
        earlier[j] = j >= 1 && NUM_W'(j) < r2_count_q && r2_left_pos_q[j] < NUM_W'(k);
      end
      step_left[k] = count_ones(earlier);
      step_right[k] = NUM_W'(k) - step_left[k];

      // Check the block fits
      span = (SPAN_W + 1)'(r2_left_reach_q[step_left[k]]) +
          (SPAN_W + 1)'(r2_right_reach_q[step_right[k]]);
      if (NUM_W'(k) + 1'b1 == r2_count_q) span = (SPAN_W + 1)'(ROW_SLOTS);
      step_ok[k] = NUM_W'(k) < r2_count_q && span >= (SPAN_W + 1)'(r2_need_q);

      step_evict[k] = r2_left_mask_q[step_left[k]] | r2_right_mask_q[step_right[k]];
      step_place[k] = (NUM_W'(k) + 1'b1 == r2_count_q) ?
          r2_left_first_q[step_left[k]] : r2_left_place_q[step_left[k]];
    end

    // Take the fewest steps
    for (int k = 0; k < TAGS; k++) begin
      step_first[k] = step_ok[k] && (step_ok & below(k)) == '0;
    end
  end

  // Final choice
  vsel_result_t result;

  always_comb begin
    logic [TAGS-1:0] lowest;
    result = '0;
    if (r2_count_q != '0) begin
      if (r2_any_free_q && r2_fit_q != '0) begin
        for (int k = 0; k < TAGS; k++) begin
          if (fit_win[k]) result.place = result.place | r2_gap_place_q[k];
        end
      end else if (r2_policy_q == POLICY_MAX_MIN || r2_policy_q == POLICY_MAX_AVG) begin
        for (int a = 0; a < TAGS; a++) begin
          if (run_win[a]) begin
            result.place = result.place | r2_run_place_q[a];
            result.evict = result.evict | r2_run_mask_q[a];
          end
        end
      end else begin
        for (int k = 0; k < TAGS; k++) begin
          if (step_first[k]) begin
            result.place = result.place | step_place[k];
            result.evict = result.evict | step_evict[k];
          end
        end
      end
    end

    // Take the lowest evicted way, or a free one
    for (int i = 0; i < TAGS; i++) begin
      lowest[i] = result.evict[i] && (result.evict & below(i)) == '0;
      if (lowest[i]) result.way = result.way | WAY_W'(i);
    end
    if (result.evict == '0) result.way = r2_free_way_q;
  end

  logic r3_valid_q;
  vsel_result_t r3_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r3_valid_q <= 1'b0;
    else r3_valid_q <= r2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (r2_valid_q) r3_result_q <= result;
  end

  assign valid_o  = r3_valid_q;
  assign result_o = r3_result_q;

  `PLC_ASSERT(a_one_fit, r2_valid_q && r2_fit_q != '0 |-> $onehot(fit_win))
  `PLC_ASSERT(a_one_run, r2_valid_q && r2_cand_q != '0 |-> $onehot(run_win))
  `PLC_ASSERT(a_one_step, r2_valid_q && step_ok != '0 |-> $onehot(step_first))

`ifndef SYNTHESIS
  // Placement properties over the original request
  vsel_req_t req_q[VSEL_LATENCY];

  always_ff @(posedge clk_i) begin
    req_q[0] <= req_i;
    for (int i = 1; i < VSEL_LATENCY; i++) req_q[i] <= req_q[i-1];
  end

  function automatic logic overlaps(input logic [SLOT_W-1:0] a_start, input logic [SLOT_W:0] a_len,
                                    input logic [SLOT_W-1:0] b_start, input logic [SLOT_W:0] b_len);
    logic [SLOT_W-1:0] ab;
    logic [SLOT_W-1:0] ba;
    ab = b_start - a_start;
    ba = a_start - b_start;
    return ((SLOT_W + 1)'(ab) < a_len && b_len != '0) || ((SLOT_W + 1)'(ba) < b_len && a_len != '0);
  endfunction

  vsel_req_t req_out;
  logic no_overlap;
  logic equal_sizes;
  logic equal_gaps;
  logic [TAGS-1:0][SLOT_W-1:0] gap_after;
  logic [NUM_W-1:0] evicted;
  logic [RANK_W:0] min_evicted_rank;

  always_comb begin
    req_out = req_q[VSEL_LATENCY-1];
    no_overlap = 1'b1;
    equal_sizes = &req_out.valid;
    equal_gaps = 1'b1;
    evicted = '0;
    min_evicted_rank = '1;
    for (int i = 0; i < TAGS; i++) begin
      if (req_out.valid[i] && !result_o.evict[i] && overlaps(
              result_o.place, req_out.need, req_out.start[i], req_out.size[i]
          )) begin
        no_overlap = 1'b0;
      end
      if (req_out.size[i] != req_out.size[0]) equal_sizes = 1'b0;
      gap_after[i] = '1;
      for (int j = 0; j < TAGS; j++) begin
        logic [SLOT_W-1:0] distance;
        distance = req_out.start[j] - req_out.start[i] - req_out.size[i][SLOT_W-1:0];
        if (j != i && distance < gap_after[i]) gap_after[i] = distance;
      end
      if (gap_after[i] != gap_after[0]) equal_gaps = 1'b0;
      if (result_o.evict[i]) begin
        evicted = evicted + 1'b1;
        if ((RANK_W + 1)'(req_out.rank[i]) < min_evicted_rank) begin
          min_evicted_rank = (RANK_W + 1)'(req_out.rank[i]);
        end
      end
    end
  end

  `PLC_ASSERT(a_no_overlap, valid_o |-> no_overlap)
  `PLC_ASSERT(a_evict_residents, valid_o |-> (result_o.evict & ~req_out.valid) == '0)
  `PLC_ASSERT(
      a_lru_keeps_mru,
      valid_o && equal_sizes && req_out.policy == POLICY_LRU_EXPAND |-> min_evicted_rank != '0)
  // Every candidate run has the same length only when the gaps are equal as well.
  `PLC_ASSERT(
      a_max_min_keeps_recent,
      valid_o && equal_sizes && equal_gaps && evicted != '0 && req_out.policy == POLICY_MAX_MIN |-> min_evicted_rank + 1'b1 >= (RANK_W + 1)'(TAGS / evicted))
`endif

endmodule
