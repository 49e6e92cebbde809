// Hold queue cover points

`include "plc_assert.svh"

module plc_hold_queue_cover
  import plc_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          insert_o,
    input hold_req_t                     hold_req_i,
    input logic       [HOLD_ENTRIES-1:0] valid_q,
    input cam_query_t [HOLD_ENTRIES-1:0] line_q
);

  // Look for an older entry of the same line
  logic line_held;

  always_comb begin
    line_held = 1'b0;
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      if (valid_q[i] && line_q[i].sb == hold_req_i.sb && line_q[i].line == hold_req_i.line) begin
        line_held = 1'b1;
      end
    end
  end

  `PLC_COVER(cp_holding_behind_held, insert_o && line_held)

endmodule

bind plc_hold_queue plc_hold_queue_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .insert_o  (insert_o),
    .hold_req_i(hold_req_i),
    .valid_q   (valid_q),
    .line_q    (line_q)
);
