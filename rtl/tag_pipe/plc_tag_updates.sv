// Predictor update queue

`include "plc_assert.svh"

module plc_tag_updates
  import plc_pkg::*;
#(
    // The record pointers wrap, so RECORDS must be a power of two
    parameter  int unsigned RECORDS = 4,
    parameter  int unsigned QUERIES = 2,
    localparam int unsigned REC_W   = $clog2(RECORDS)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // finished batch
    input  logic                                       push_i,
    input  logic         [     TAGS:0]                 push_valid_i,
    input  pred_update_t [     TAGS:0]                 push_update_i,
    // record reserved now and filled later, with the keys it can hold
    input  logic                                       reserve_i,
    input  logic         [     TAGS:0]                 reserve_valid_i,
    input  pred_key_t    [     TAGS:0]                 reserve_key_i,
    output logic         [  REC_W-1:0]                 reserve_idx_o,
    // fill by a placement
    input  logic                                       place_fill_i,
    input  logic         [  REC_W-1:0]                 place_fill_idx_i,
    input  logic         [     TAGS:0]                 place_fill_valid_i,
    input  pred_update_t [     TAGS:0]                 place_fill_update_i,
    // fill by a one-step decision
    input  logic                                       dec_fill_i,
    input  logic         [  REC_W-1:0]                 dec_fill_idx_i,
    input  logic         [     TAGS:0]                 dec_fill_valid_i,
    input  pred_update_t [     TAGS:0]                 dec_fill_update_i,
    // history sets still outside the predictor
    input  logic         [QUERIES-1:0][PRED_IDX_W-1:0] query_index_i,
    output logic         [QUERIES-1:0]                 clash_o,
    output logic                                       last_valid_o,
    output pred_update_t                               last_update_o,
    output logic                                       space_o,
    output logic                                       update_valid_o,
    output pred_update_t                               update_o,
    input  logic                                       update_ready_i
);

  localparam int unsigned PICK_W = $clog2(TAGS + 1);

  logic         [RECORDS-1:0][TAGS:0] valid_q;
  pred_update_t [RECORDS-1:0][TAGS:0] update_q;
  logic         [RECORDS-1:0]         filled_q;
  logic         [  REC_W-1:0]         head_q;
  logic         [  REC_W-1:0]         tail_q;
  logic         [    REC_W:0]         count_q;

  logic         [ PICK_W-1:0]         pick;
  logic         [     TAGS:0]         head_left;
  logic                               head_ready;
  logic                               pop;
  logic                               push;

  // Pick the oldest update of the head record
  always_comb begin
    pick = '0;
    for (int i = TAGS; i >= 0; i--) begin
      if (valid_q[head_q][i]) pick = PICK_W'(i);
    end
    head_left = valid_q[head_q];
    if (update_valid_o && update_ready_i) head_left[pick] = 1'b0;
  end

  // Stop at a reserved record until it is filled, so the table is written in decision
  // order. A filled record without updates is dropped in one cycle.
  assign head_ready     = count_q != '0 && filled_q[head_q];
  assign update_valid_o = head_ready && valid_q[head_q] != '0;
  assign update_o       = update_q[head_q][pick];
  assign pop            = head_ready && head_left == '0;
  assign push           = push_i && push_valid_i != '0;
  assign space_o        = count_q < (REC_W + 1)'(RECORDS);
  assign reserve_idx_o  = tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      filled_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
    end else begin
      if (update_valid_o) valid_q[head_q] <= head_left;
      if (pop) head_q <= head_q + 1'b1;
      if (push || reserve_i) begin
        valid_q[tail_q]  <= push ? push_valid_i : reserve_valid_i;
        filled_q[tail_q] <= push;
        tail_q           <= tail_q + 1'b1;
      end
      if (place_fill_i) begin
        valid_q[place_fill_idx_i]  <= place_fill_valid_i;
        filled_q[place_fill_idx_i] <= 1'b1;
      end
      if (dec_fill_i) begin
        valid_q[dec_fill_idx_i]  <= dec_fill_valid_i;
        filled_q[dec_fill_idx_i] <= 1'b1;
      end
      count_q <= count_q + (REC_W + 1)'(push || reserve_i) - (REC_W + 1)'(pop);
    end
  end

  // Keep the possible keys of a reserved record until its fill replaces them
  always_ff @(posedge clk_i) begin
    if (push) update_q[tail_q] <= push_update_i;
    if (reserve_i) begin
      for (int k = 0; k <= TAGS; k++) begin
        update_q[tail_q][k].key  <= reserve_key_i[k];
        update_q[tail_q][k].used <= '0;
      end
    end
    if (place_fill_i) update_q[place_fill_idx_i] <= place_fill_update_i;
    if (dec_fill_i) update_q[dec_fill_idx_i] <= dec_fill_update_i;
  end

  // Match the history sets of every update not yet handed over. Dropped and handed updates
  // have their valid bits clear, and the update handed in this cycle is already counted by
  // the predictor, so neither blocks a lookup.
  logic [RECORDS-1:0][TAGS:0] live;

  always_comb begin
    live = valid_q;
    live[head_q] = head_left;
    for (int q = 0; q < QUERIES; q++) begin
      clash_o[q] = 1'b0;
      for (int r = 0; r < RECORDS; r++) begin
        for (int k = 0; k <= TAGS; k++) begin
          if (live[r][k] && pred_index(update_q[r][k].key) == query_index_i[q]) clash_o[q] = 1'b1;
        end
      end
    end
  end

  // Youngest update, when it is the early update of a filled record
  logic [REC_W-1:0] last;

  assign last          = tail_q - 1'b1;
  assign last_valid_o  = count_q != '0 && filled_q[last] && live[last][TAGS];
  assign last_update_o = update_q[last][TAGS];

  // Check that a fill holds only keys that its reservation named
  function automatic logic keys_named(input logic [TAGS:0] named, input pred_update_t [TAGS:0] keys,
                                      input logic [TAGS:0] valid,
                                      input pred_update_t [TAGS:0] fill);
    for (int k = 0; k <= TAGS; k++) begin
      logic found;
      found = 1'b0;
      for (int j = 0; j <= TAGS; j++) begin
        if (named[j] && keys[j].key == fill[k].key) found = 1'b1;
      end
      if (valid[k] && !found) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Records between the head and the filled one
  logic [REC_W-1:0] place_fill_age;
  logic [REC_W-1:0] dec_fill_age;

  assign place_fill_age = place_fill_idx_i - head_q;
  assign dec_fill_age   = dec_fill_idx_i - head_q;

  `PLC_ASSERT(a_push_space, push || reserve_i |-> space_o)
  `PLC_ASSERT(a_push_or_reserve, !(push_i && reserve_i))
  `PLC_ASSERT(
      a_place_fill_reserved,
      place_fill_i |-> !filled_q[place_fill_idx_i] && (REC_W + 1)'(place_fill_age) < count_q)
  `PLC_ASSERT(a_dec_fill_reserved,
              dec_fill_i |-> !filled_q[dec_fill_idx_i] && (REC_W + 1)'(dec_fill_age) < count_q)
  `PLC_ASSERT(a_place_keys_named, place_fill_i |-> keys_named(
                                  valid_q[place_fill_idx_i], update_q[place_fill_idx_i],
                                  place_fill_valid_i, place_fill_update_i))
  `PLC_ASSERT(a_dec_keys_named, dec_fill_i |-> keys_named(valid_q[dec_fill_idx_i],
                                                          update_q[dec_fill_idx_i],
                                                          dec_fill_valid_i, dec_fill_update_i))
  `PLC_ASSERT(a_fills_apart, !(place_fill_i && dec_fill_i && place_fill_idx_i == dec_fill_idx_i))
  `PLC_ASSERT(a_update_stable, update_valid_o && !update_ready_i |=> $stable(update_o))

endmodule
