// Footprint predictor

`include "plc_assert.svh"

module plc_predictor
  import plc_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         init_done_o,
    input  logic         lookup_valid_i,
    input  pred_key_t    lookup_key_i,
    output logic         lookup_ready_o,
    output logic         result_valid_o,
    output pred_result_t result_o,
    input  logic         update_valid_i,
    input  pred_update_t update_i,
    output logic         update_ready_o
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned LRU_W = $clog2(PRED_WAYS);
  localparam int unsigned NEWER_W = $clog2(PRED_WAYS + QUEUE_DEPTH);

  typedef struct packed {
    logic valid;
    logic [PRED_PTAG_W-1:0] ptag;
    line_vec_t footprint;
  } pred_way_t;

  typedef struct packed {
    logic [PRED_WAYS-1:0][LRU_W-1:0] rank;
    pred_way_t [PRED_WAYS-1:0] way;
  } pred_row_t;

  // Row as left by the reset walk
  function automatic pred_row_t empty_row();
    pred_row_t row;
    row = '0;
    for (int w = 0; w < PRED_WAYS; w++) row.rank[w] = LRU_W'(w);
    return row;
  endfunction

  logic init_q;
  logic [PRED_IDX_W-1:0] init_index_q;

  // Update queue in decision order
  pred_update_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_W-1:0] head_q;
  logic [QUEUE_W-1:0] tail_q;
  logic [QUEUE_W:0] count_q;
  logic push;
  logic pop;

  assign update_ready_o = count_q < (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign push = update_valid_i && update_ready_o;

  // Read stage: a lookup, else the head update, reads its row
  logic lookup_take;
  logic start_update;
  logic read_en;
  logic [PRED_IDX_W-1:0] read_index;
  pred_update_t head;

  assign lookup_ready_o = !init_q;
  assign lookup_take = lookup_valid_i && lookup_ready_o;
  assign head = queue_q[head_q];
  assign start_update = !init_q && !lookup_take && count_q != '0;
  assign pop = start_update;
  assign read_en = lookup_take || start_update;
  assign read_index = lookup_take ? pred_index(lookup_key_i) : pred_index(head.key);

  // Merge stage: the update read last cycle writes its row
  logic merge_q;
  pred_update_t merge_head_q;
  logic [PRED_IDX_W-1:0] merge_index;
  logic [PRED_PTAG_W-1:0] merge_ptag;
  logic lookup_forward;
  logic head_forward;
  logic forward_d;
  logic forward_q;
  pred_row_t written_row_q;
  pred_row_t ram_rdata;
  pred_row_t read_row;
  pred_row_t row_new;

  assign merge_index = pred_index(merge_head_q.key);
  assign merge_ptag = pred_ptag(merge_head_q.key);

  // A read of the row being written returns the old row, so take the written one instead.
  // The compare is made in the read cycle to keep it off the merge path. Both read indexes
  // are compared ahead of the lookup select, so the late lookup enable only picks a result.
  assign lookup_forward = merge_index == pred_index(lookup_key_i);
  assign head_forward = !init_q && count_q != '0 && merge_index == pred_index(head.key);
  assign forward_d = merge_q && (lookup_take ? lookup_forward : head_forward);
  assign read_row = forward_q ? written_row_q : ram_rdata;

  // Merge the update into its row
  always_comb begin
    logic [LRU_W-1:0] target;
    logic found;
    row_new = read_row;
    found   = 1'b0;
    target  = '0;
    for (int w = PRED_WAYS - 1; w >= 0; w--) begin
      if (read_row.rank[w] == LRU_W'(PRED_WAYS - 1)) target = LRU_W'(w);
    end
    for (int w = PRED_WAYS - 1; w >= 0; w--) begin
      if (!read_row.way[w].valid) target = LRU_W'(w);
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (!found && read_row.way[w].valid && read_row.way[w].ptag == merge_ptag) begin
        found  = 1'b1;
        target = LRU_W'(w);
      end
    end
    row_new.way[target].valid = 1'b1;
    row_new.way[target].ptag = merge_ptag;
    row_new.way[target].footprint = merge_head_q.used;
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (read_row.rank[w] < read_row.rank[target]) row_new.rank[w] = read_row.rank[w] + 1'b1;
    end
    row_new.rank[target] = '0;
  end

  // Reads and writes go to separate ports, so an update starts every cycle
  plc_ram_1r1w #(
      .WIDTH($bits(pred_row_t)),
      .DEPTH(PRED_SETS)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (init_q || merge_q),
      .wr_addr_i(init_q ? init_index_q : merge_index),
      .wr_data_i(init_q ? empty_row() : row_new),
      .rd_en_i  (read_en),
      .rd_addr_i(read_index),
      .rd_data_o(ram_rdata)
  );

  // Reset walk and stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_index_q <= '0;
      merge_q <= 1'b0;
      forward_q <= 1'b0;
    end else begin
      if (init_q) begin
        init_index_q <= init_index_q + 1'b1;
        if (init_index_q == PRED_IDX_W'(PRED_SETS - 1)) init_q <= 1'b0;
      end
      merge_q   <= start_update;
      forward_q <= forward_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_update) merge_head_q <= head;
    if (merge_q) written_row_q <= row_new;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[tail_q] <= update_i;
  end

  // Mark the updates older than a lookup, counting one accepted in the same cycle. No update
  // starts in the lookup's cycle, so the marked entries are still queued when the row
  // arrives. The update written in that cycle reaches the lookup through the forward.
  logic check_q;
  pred_key_t check_key_q;
  logic [QUEUE_DEPTH-1:0] older_d;
  logic [QUEUE_DEPTH-1:0] older_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_W-1:0] age;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      age[j] = QUEUE_W'(j) - head_q;
      older_d[j] = (QUEUE_W + 1)'(age[j]) < count_q || (push && tail_q == QUEUE_W'(j));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_q <= 1'b0;
    else check_q <= lookup_take;
  end

  always_ff @(posedge clk_i) begin
    if (lookup_take) begin
      check_key_q <= lookup_key_i;
      older_q     <= older_d;
    end
  end

  // Older updates of the looked-up set, and the last one of each key among them
  logic [QUEUE_DEPTH-1:0] in_set;
  logic [QUEUE_DEPTH-1:0] own_key;
  logic [QUEUE_DEPTH-1:0] last;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] after;
  logic [QUEUE_DEPTH-1:0][PRED_PTAG_W-1:0] queued_ptag;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      queued_ptag[j] = pred_ptag(queue_q[j].key);
      in_set[j] = older_q[j] && pred_index(queue_q[j].key) == pred_index(check_key_q);
      own_key[j] = in_set[j] && queued_ptag[j] == pred_ptag(check_key_q);
      for (int k = 0; k < QUEUE_DEPTH; k++) after[j][k] = age[k] > age[j];
    end
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      last[j] = in_set[j];
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (in_set[k] && after[j][k] && queued_ptag[k] == queued_ptag[j]) last[j] = 1'b0;
      end
    end
  end

  // The set is a recency stack of distinct keys, so a key survives the older updates while
  // fewer than PRED_WAYS other keys end up more recent than it.
  logic queued;
  logic [QUEUE_DEPTH-1:0] newest;
  logic [QUEUE_DEPTH-1:0] newer_queued;
  line_vec_t queued_footprint;
  logic row_hit;
  logic [LRU_W-1:0] row_rank;
  line_vec_t row_footprint;
  logic [QUEUE_DEPTH-1:0] newer_row;
  logic [NEWER_W-1:0] newer_count;
  pred_result_t result_d;

  always_comb begin
    // Last older update of the key itself
    queued = |own_key;
    newest = own_key & last;
    queued_footprint = '0;
    newer_queued = '0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (newest[j]) queued_footprint = queued_footprint | queue_q[j].used;
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (newest[j] && last[k] && after[j][k]) newer_queued[k] = 1'b1;
      end
    end

    // Key as read from the row
    row_hit = 1'b0;
    row_rank = '0;
    row_footprint = '0;
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (read_row.way[w].valid && read_row.way[w].ptag == pred_ptag(check_key_q)) begin
        row_hit = 1'b1;
        row_rank = read_row.rank[w];
        row_footprint = read_row.way[w].footprint;
      end
    end
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      newer_row[k] = last[k];
      for (int w = 0; w < PRED_WAYS; w++) begin
        if (read_row.way[w].valid && read_row.rank[w] < row_rank &&
            read_row.way[w].ptag == queued_ptag[k])
          newer_row[k] = 1'b0;
      end
    end

    // Count the keys more recent than the looked-up one
    result_d = '0;
    if (queued) begin
      newer_count  = NEWER_W'($countones(newer_queued));
      result_d.hit = newer_count < NEWER_W'(PRED_WAYS);
      if (result_d.hit) result_d.footprint = queued_footprint;
    end else begin
      newer_count  = NEWER_W'(row_rank) + NEWER_W'($countones(newer_row));
      result_d.hit = row_hit && newer_count < NEWER_W'(PRED_WAYS);
      if (result_d.hit) result_d.footprint = row_footprint;
    end
  end

  // Lookup result
  logic result_valid_q;
  pred_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) result_valid_q <= 1'b0;
    else result_valid_q <= check_q;
  end

  always_ff @(posedge clk_i) begin
    if (check_q) result_q <= result_d;
  end

  assign init_done_o    = !init_q;
  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  `PLC_ASSERT(a_queue_bounds, count_q <= (QUEUE_W + 1)'(QUEUE_DEPTH))
  `PLC_ASSERT(a_pop_nonempty, pop |-> count_q != '0)
  `PLC_ASSERT(a_update_rate, !init_q && !lookup_take && count_q != '0 |-> pop)
  `PLC_ASSERT(a_older_kept, lookup_take |-> !pop)
  `PLC_ASSERT(a_one_merge, !(check_q && merge_q))
  `PLC_ASSERT(a_forward_index, forward_d == (merge_q && read_en && merge_index == read_index))
  `PLC_ASSERT(a_one_newest, check_q |-> $onehot0(newest))
  `PLC_ASSERT(a_result_latency, lookup_take |-> ##2 result_valid_o)
  `PLC_ASSERT(a_lookup_stable, lookup_valid_i && !lookup_ready_o |=> $stable(lookup_key_i))
  `PLC_ASSERT(a_update_stable, update_valid_i && !update_ready_o |=> $stable(update_i))

endmodule
