// CSR block cover points

`include "plc_assert.svh"

module plc_csr_cover
  import plc_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input err_event_t       near_rd_err_i,
    input err_event_t       near_wr_err_i,
    input err_event_t       far_rd_err_i,
    input err_event_t       far_wr_err_i,
    input logic             err_event,
    input logic             err_valid_q,
    input logic             err_clear,
    input logic       [1:0] irq_enable_q
);

  // Errors
  `PLC_COVER(cp_error_near_read, near_rd_err_i.valid)
  `PLC_COVER(cp_error_near_write, near_wr_err_i.valid)
  `PLC_COVER(cp_error_far_read, far_rd_err_i.valid)
  `PLC_COVER(cp_error_far_write, far_wr_err_i.valid)
  `PLC_COVER(cp_error_second_while_captured, err_event && err_valid_q && !err_clear)
  `PLC_COVER(cp_error_interrupt_enabled, err_event && irq_enable_q[plc_regs_pkg::REG_IRQ_ERROR_LSB])

endmodule

bind plc_csr plc_csr_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .near_rd_err_i(near_rd_err_i),
    .near_wr_err_i(near_wr_err_i),
    .far_rd_err_i (far_rd_err_i),
    .far_wr_err_i (far_wr_err_i),
    .err_event    (err_event),
    .err_valid_q  (err_valid_q),
    .err_clear    (err_clear),
    .irq_enable_q (irq_enable_q)
);
