// Predictor update queue

`include "plc_assert.svh"

module plc_tag_updates
  import plc_pkg::*;
#(
    // The record pointers wrap, so RECORDS must be a power of two
    parameter  int unsigned RECORDS = 4,
    localparam int unsigned REC_W   = $clog2(RECORDS)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // finished batch
    input  logic                     push_i,
    input  logic         [   TAGS:0] push_valid_i,
    input  pred_update_t [   TAGS:0] push_update_i,
    // record reserved now and filled later
    input  logic                     reserve_i,
    output logic         [REC_W-1:0] reserve_idx_o,
    input  logic                     fill_i,
    input  logic         [REC_W-1:0] fill_idx_i,
    input  logic         [   TAGS:0] fill_valid_i,
    input  pred_update_t [   TAGS:0] fill_update_i,
    output logic                     space_o,
    output logic                     drained_o,
    output logic                     update_valid_o,
    output pred_update_t             update_o,
    input  logic                     update_ready_i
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
  // Nothing older is left once the last update is handed, so a lookup can go out with it
  assign drained_o      = count_q == '0 || (count_q == (REC_W + 1)'(1) && pop);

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
        valid_q[tail_q] <= push ? push_valid_i : '0;
        filled_q[tail_q] <= push;
        tail_q <= tail_q + 1'b1;
      end
      if (fill_i) begin
        valid_q[fill_idx_i]  <= fill_valid_i;
        filled_q[fill_idx_i] <= 1'b1;
      end
      count_q <= count_q + (REC_W + 1)'(push || reserve_i) - (REC_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) update_q[tail_q] <= push_update_i;
    if (fill_i) update_q[fill_idx_i] <= fill_update_i;
  end

  // Records between the head and the filled one
  logic [REC_W-1:0] fill_age;

  assign fill_age = fill_idx_i - head_q;

  `PLC_ASSERT(a_push_space, push || reserve_i |-> space_o)
  `PLC_ASSERT(a_push_or_reserve, !(push_i && reserve_i))
  `PLC_ASSERT(a_fill_reserved, fill_i |-> !filled_q[fill_idx_i] && (REC_W + 1)'(fill_age) < count_q)
  `PLC_ASSERT(a_update_stable, update_valid_o && !update_ready_i |=> $stable(update_o))

endmodule
