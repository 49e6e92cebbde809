// Reset synchronizer

`include "plc_assert.svh"

module plc_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage drives asynchronous resets downstream while the stages shift as data
  // verilator lint_off SYNCASYNCNET
  logic [1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  // Assert at once, release after two clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];

  `PLC_ASSERT(a_release_order, rst_no |-> sync_q[0])

endmodule
