// Predictor update queue

`include "plc_assert.svh"

module plc_tag_updates
  import plc_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic         [TAGS:0] push_valid_i,
    input  pred_update_t [TAGS:0] push_update_i,
    output logic                  space_o,
    output logic                  drained_o,
    output logic                  update_valid_o,
    output pred_update_t          update_o,
    input  logic                  update_ready_i
);

  localparam int unsigned RECORDS = 2;
  localparam int unsigned PICK_W = $clog2(TAGS + 1);

  logic         [RECORDS-1:0][TAGS:0] valid_q;
  pred_update_t [RECORDS-1:0][TAGS:0] update_q;
  logic                               head_q;
  logic                               tail_q;
  logic         [        1:0]         count_q;

  logic         [ PICK_W-1:0]         pick;
  logic         [     TAGS:0]         head_left;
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

  assign update_valid_o = count_q != '0;
  assign update_o       = update_q[head_q][pick];
  assign pop            = update_valid_o && update_ready_i && head_left == '0;
  assign push           = push_i && push_valid_i != '0;
  assign space_o        = count_q < 2'(RECORDS);
  // Nothing older is left once the last update is handed, so a lookup can go out with it
  assign drained_o      = count_q == '0 || (count_q == 2'd1 && pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= 1'b0;
      tail_q  <= 1'b0;
      count_q <= '0;
    end else begin
      if (update_valid_o) valid_q[head_q] <= head_left;
      if (pop) head_q <= !head_q;
      if (push) begin
        valid_q[tail_q] <= push_valid_i;
        tail_q <= !tail_q;
      end
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) update_q[tail_q] <= push_update_i;
  end

  `PLC_ASSERT(a_push_space, push |-> space_o)
  `PLC_ASSERT(a_head_nonempty, update_valid_o |-> valid_q[head_q] != '0)
  `PLC_ASSERT(a_update_stable, update_valid_o && !update_ready_i |=> $stable(update_o))

endmodule
