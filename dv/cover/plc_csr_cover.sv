// CSR block cover points

`include "plc_assert.svh"

module plc_csr_cover
  import plc_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    maint_start,
    input logic                    busy_q,
    input logic                    walk_flush_q,
    input logic                    last_seen_q,
    input logic                    capture_live,
    input logic       [GROUPS-1:0] wait_mask_q,
    input logic       [GROUPS-1:0] grp_live_i,
    input err_event_t              near_rd_err_i,
    input err_event_t              near_wr_err_i,
    input err_event_t              far_rd_err_i,
    input err_event_t              far_wr_err_i,
    input logic                    err_event,
    input logic                    err_valid_q,
    input logic                    err_clear,
    input logic       [       1:0] irq_enable_q
);

  // Keep the groups that were live when the walk started, until each one finishes
  logic [GROUPS-1:0] earlier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) earlier_q <= '0;
    else if (maint_start) earlier_q <= grp_live_i;
    else earlier_q <= earlier_q & grp_live_i;
  end

  // Flush done walking, waiting for those groups
  `PLC_COVER(
      cp_maintenance_flush_waits_victims,
      busy_q && walk_flush_q && last_seen_q && !capture_live && (wait_mask_q & earlier_q) != '0)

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
    .maint_start  (maint_start),
    .busy_q       (busy_q),
    .walk_flush_q (walk_flush_q),
    .last_seen_q  (last_seen_q),
    .capture_live (capture_live),
    .wait_mask_q  (wait_mask_q),
    .grp_live_i   (grp_live_i),
    .near_rd_err_i(near_rd_err_i),
    .near_wr_err_i(near_wr_err_i),
    .far_rd_err_i (far_rd_err_i),
    .far_wr_err_i (far_wr_err_i),
    .err_event    (err_event),
    .err_valid_q  (err_valid_q),
    .err_clear    (err_clear),
    .irq_enable_q (irq_enable_q)
);
