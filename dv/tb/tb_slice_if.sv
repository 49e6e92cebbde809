// Testbench reset, strap and trace bundle

interface tb_slice_if (
    input logic clk
);

  logic                        rst_n;
  logic [                 2:0] slice_id;
  logic                        irq;
  logic                        trace_valid;
  logic [plc_pkg::TRACE_W-1:0] trace;

endinterface
