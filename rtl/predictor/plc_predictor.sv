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
    UPDATE,
    LOOKUP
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

  // Pending lookup and the updates it must see first
  logic lookup_pending_q;
  pred_key_t lookup_key_q;
  logic [QUEUE_W:0] ahead_q;
  logic lookup_take;

  assign lookup_ready_o = state_q != INIT && !lookup_pending_q;
  assign lookup_take = lookup_valid_i && lookup_ready_o;

  // One port shared by the walk, updates and lookups
  logic ram_en;
  logic ram_we;
  logic [PRED_IDX_W-1:0] ram_addr;
  pred_row_t ram_wdata;
  pred_row_t ram_rdata;
  logic start_update;
  logic start_lookup;
  pred_update_t head;

  assign head = queue_q[head_q];
  assign start_lookup = state_q == IDLE && lookup_pending_q && ahead_q == '0;
  assign start_update = state_q == IDLE && !start_lookup && count_q != '0;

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
        ram_en = start_lookup || start_update;
        if (start_lookup) ram_addr = pred_index(lookup_key_q);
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
        IDLE: begin
          if (start_lookup) state_q <= LOOKUP;
          else if (start_update) state_q <= UPDATE;
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      lookup_pending_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);

      // Updates accepted in the same cycle as a lookup count as older
      if (lookup_take) begin
        ahead_q <= count_q + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);
        lookup_pending_q <= 1'b1;
      end else begin
        if (pop && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
        if (start_lookup) lookup_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[tail_q] <= update_i;
    if (lookup_take) lookup_key_q <= lookup_key_i;
  end

  // Lookup result
  logic result_valid_q;
  pred_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) result_valid_q <= 1'b0;
    else result_valid_q <= state_q == LOOKUP;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LOOKUP) begin
      result_q <= '0;
      for (int w = 0; w < PRED_WAYS; w++) begin
        if (ram_rdata.way[w].valid && ram_rdata.way[w].ptag == pred_ptag(lookup_key_q)) begin
          result_q.hit <= 1'b1;
          result_q.footprint <= ram_rdata.way[w].footprint;
        end
      end
    end
  end

  assign init_done_o    = state_q != INIT;
  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  `PLC_ASSERT(a_queue_bounds, count_q <= (QUEUE_W + 1)'(QUEUE_DEPTH))
  `PLC_ASSERT(a_pop_nonempty, pop |-> count_q != '0)
  `PLC_ASSERT(a_ahead_bounds, lookup_pending_q |-> ahead_q <= count_q)
  `PLC_ASSERT(a_lookup_stable, lookup_valid_i && !lookup_ready_o |=> $stable(lookup_key_i))
  `PLC_ASSERT(a_update_stable, update_valid_i && !update_ready_o |=> $stable(update_i))

endmodule
