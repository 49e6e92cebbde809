// Victim selector

`include "plc_assert.svh"

module plc_victim_sel
  import plc_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         vsel_valid_i,
    input  vsel_req_t    vsel_req_i,
    output logic         vsel_valid_o,
    output vsel_result_t vsel_result_o,
    input  logic         bm_valid_i,
    input  bm_req_t      bm_req_i,
    output logic         bm_valid_o,
    output bm_result_t   bm_result_o
);

  plc_vsel_place u_place (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (vsel_valid_i),
      .req_i   (vsel_req_i),
      .valid_o (vsel_valid_o),
      .result_o(vsel_result_o)
  );

  plc_vsel_bm u_bm (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (bm_valid_i),
      .req_i   (bm_req_i),
      .valid_o (bm_valid_o),
      .result_o(bm_result_o)
  );

  `PLC_ASSERT(a_vsel_latency, vsel_valid_i |-> ##VSEL_LATENCY vsel_valid_o)
  `PLC_ASSERT(a_bm_latency, bm_valid_i |-> ##VSEL_LATENCY bm_valid_o)
  `PLC_ASSERT(a_need_fits,
              vsel_valid_i |-> vsel_req_i.need != '0 && vsel_req_i.need <= (SLOT_W + 1)'(SB_LINES))

endmodule
