// Front end cover points

`include "plc_assert.svh"

module plc_front_end_cover
  import plc_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       take_read,
    input logic       take_write,
    input logic [7:0] s_axi_arlen_i,
    input logic       s_axi_arlock_i,
    input logic       s_axi_awlock_i,
    input logic       drain_beat
);

  // Illegal and exclusive requests
  `PLC_COVER(cp_request_illegal_read_length, take_read && s_axi_arlen_i != 8'd0)
  `PLC_COVER(cp_request_illegal_write_beats, drain_beat)
  `PLC_COVER(cp_request_exclusive, (take_read && s_axi_arlock_i) || (take_write && s_axi_awlock_i))

endmodule

bind plc_front_end plc_front_end_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take_read     (take_read),
    .take_write    (take_write),
    .s_axi_arlen_i (s_axi_arlen_i),
    .s_axi_arlock_i(s_axi_arlock_i),
    .s_axi_awlock_i(s_axi_awlock_i),
    .drain_beat    (drain_beat)
);
