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

  typedef enum logic [1:0] {
    INIT,
    IDLE,
    UPDATE
  } state_e;

  // Row as left by the reset walk
  function automatic pred_row_t empty_row();
    pred_row_t row;
    row = '0;
    for (int w = 0; w < PRED_WAYS; w++) row.rank[w] = LRU_W'(w);
    return row;
  endfunction

  state_e state_q;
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

  // A lookup reads its row in the cycle it is taken and goes ahead of a waiting update.
  // It is refused only in the write cycle of an update, which must follow that update's read.
  logic lookup_take;

  assign lookup_ready_o = state_q == IDLE;
  assign lookup_take = lookup_valid_i && lookup_ready_o;

  // One port shared by the walk, updates and lookups
  logic ram_en;
  logic ram_we;
  logic [PRED_IDX_W-1:0] ram_addr;
  pred_row_t ram_wdata;
  pred_row_t ram_rdata;
  logic start_update;
  pred_update_t head;

  assign head = queue_q[head_q];
  assign start_update = state_q == IDLE && !lookup_valid_i && count_q != '0;

  // Merge the head update into its row
  pred_row_t row_new;

  always_comb begin
    logic [LRU_W-1:0] target;
    logic found;
    row_new = ram_rdata;
    found   = 1'b0;
    target  = '0;
    for (int w = PRED_WAYS - 1; w >= 0; w--) begin
      if (ram_rdata.rank[w] == LRU_W'(PRED_WAYS - 1)) target = LRU_W'(w);
    end
    for (int w = PRED_WAYS - 1; w >= 0; w--) begin
      if (!ram_rdata.way[w].valid) target = LRU_W'(w);
    end
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (!found && ram_rdata.way[w].valid && ram_rdata.way[w].ptag == pred_ptag(head.key)) begin
        found  = 1'b1;
        target = LRU_W'(w);
      end
    end
    row_new.way[target].valid = 1'b1;
    row_new.way[target].ptag = pred_ptag(head.key);
    row_new.way[target].footprint = head.used;
    for (int w = 0; w < PRED_WAYS; w++) begin
      if (ram_rdata.rank[w] < ram_rdata.rank[target]) row_new.rank[w] = ram_rdata.rank[w] + 1'b1;
    end
    row_new.rank[target] = '0;
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = pred_index(head.key);
    ram_wdata = row_new;
    unique case (state_q)
      INIT: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = init_index_q;
        ram_wdata = empty_row();
      end
      UPDATE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      default: begin
        ram_en = lookup_take || start_update;
        if (lookup_take) ram_addr = pred_index(lookup_key_i);
      end
    endcase
  end

  plc_ram_1p #(
      .WIDTH($bits(pred_row_t)),
      .DEPTH(PRED_SETS)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign pop = state_q == UPDATE;

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT;
      init_index_q <= '0;
    end else begin
      unique case (state_q)
        INIT: begin
          init_index_q <= init_index_q + 1'b1;
          if (init_index_q == PRED_IDX_W'(PRED_SETS - 1)) state_q <= IDLE;
        end
        IDLE: if (start_update) state_q <= UPDATE;
        default: state_q <= IDLE;
      endcase
    end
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

  // Mark the updates older than a lookup, counting one accepted in the same cycle. The
  // marked entries are still queued when the row arrives, because no update could start
  // its read while the lookup held the port.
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
      if (ram_rdata.way[w].valid && ram_rdata.way[w].ptag == pred_ptag(check_key_q)) begin
        row_hit = 1'b1;
        row_rank = ram_rdata.rank[w];
        row_footprint = ram_rdata.way[w].footprint;
      end
    end
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      newer_row[k] = last[k];
      for (int w = 0; w < PRED_WAYS; w++) begin
        if (ram_rdata.way[w].valid && ram_rdata.rank[w] < row_rank &&
            ram_rdata.way[w].ptag == queued_ptag[k])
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

  assign init_done_o    = state_q != INIT;
  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  `PLC_ASSERT(a_queue_bounds, count_q <= (QUEUE_W + 1)'(QUEUE_DEPTH))
  `PLC_ASSERT(a_pop_nonempty, pop |-> count_q != '0)
  `PLC_ASSERT(a_lookup_reads, lookup_take |-> ram_en && !ram_we)
  `PLC_ASSERT(a_older_kept, check_q |-> !pop)
  `PLC_ASSERT(a_one_newest, check_q |-> $onehot0(newest))
  `PLC_ASSERT(a_result_latency, lookup_take |-> ##2 result_valid_o)
  `PLC_ASSERT(a_lookup_stable, lookup_valid_i && !lookup_ready_o |=> $stable(lookup_key_i))
  `PLC_ASSERT(a_update_stable, update_valid_i && !update_ready_o |=> $stable(update_i))

endmodule
