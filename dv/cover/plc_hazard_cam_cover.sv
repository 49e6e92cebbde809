// Hazard CAM cover points

`include "plc_assert.svh"

module plc_hazard_cam_cover
  import plc_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             query_valid_i,
    input logic [MSHRS-1:0] hit_o
);

  // Two live MSHRs move the line, so the request is held on the younger
  `PLC_COVER(cp_holding_younger_mshr, query_valid_i && !$onehot0(hit_o))

endmodule

bind plc_hazard_cam plc_hazard_cam_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .query_valid_i(query_valid_i),
    .hit_o        (hit_o)
);
