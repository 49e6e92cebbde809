// Hold queue

`include "plc_assert.svh"

module plc_hold_queue
  import plc_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   hold_valid_i,
    input  hold_req_t              hold_req_i,
    output logic                   hold_ready_o,
    input  logic      [ MSHRS-1:0] op_ready_i,
    output logic                   insert_o,
    output logic      [MSHR_W-1:0] insert_mshr_o,
    output logic                   release_o,
    output logic      [MSHR_W-1:0] release_mshr_o,
    output logic                   near_valid_o,
    output near_req_t              near_req_o,
    input  logic                   near_ready_i
);

  logic [HOLD_ENTRIES-1:0] valid_q;
  logic [HOLD_ENTRIES-1:0][HOLD_ENTRIES-1:0] older_q;
  near_req_t [HOLD_ENTRIES-1:0] req_q;
  logic [HOLD_ENTRIES-1:0][MSHR_W-1:0] mshr_q;

  // Insert into the lowest free entry
  logic [HOLD_IDX_W-1:0] free_idx;

  always_comb begin
    free_idx = '0;
    for (int i = HOLD_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_idx = HOLD_IDX_W'(i);
    end
  end

  assign hold_ready_o = !(&valid_q);
  assign insert_o = hold_valid_i && hold_ready_o;
  assign insert_mshr_o = hold_req_i.mshr;

  // The super-block and line travel with the request for visibility only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SB_ADDR_W+LINE_W-1:0] unused_address;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_address = {hold_req_i.sb, hold_req_i.line};

  always_ff @(posedge clk_i) begin
    if (insert_o) begin
      req_q[free_idx]  <= hold_req_i.req;
      mshr_q[free_idx] <= hold_req_i.mshr;
    end
  end

  // Release the oldest entry whose MSHR has its data in place
  logic [HOLD_ENTRIES-1:0] eligible;
  logic [HOLD_ENTRIES-1:0] pick;
  logic [HOLD_IDX_W-1:0] pick_idx;
  logic out_valid_q;
  logic [MSHR_W-1:0] out_mshr_q;
  logic load;

  always_comb begin
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      eligible[i] = valid_q[i] && op_ready_i[mshr_q[i]];
    end
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      pick[i] = eligible[i] && ((eligible & older_q[i]) == '0);
    end
    pick_idx = '0;
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      if (pick[i]) pick_idx |= HOLD_IDX_W'(i);
    end
  end

  assign load = (|eligible) && (!out_valid_q || near_ready_i);

  // Update entries and ages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else begin
      if (load) valid_q[pick_idx] <= 1'b0;
      if (insert_o) begin
        valid_q[free_idx] <= 1'b1;
        for (int i = 0; i < HOLD_ENTRIES; i++) begin
          older_q[i][free_idx] <= 1'b0;
        end
        older_q[free_idx] <= valid_q;
      end
    end
  end

  // Register the release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!out_valid_q || near_ready_i) begin
      out_valid_q <= |eligible;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      near_req_o <= req_q[pick_idx];
      out_mshr_q <= mshr_q[pick_idx];
    end
  end

  assign near_valid_o = out_valid_q;
  assign release_o = out_valid_q && near_ready_i;
  assign release_mshr_o = out_mshr_q;

  // Check handshakes and picks
  // A waiting request may be withdrawn when its MSHR retires, but never changed
  `PLC_ASSERT(a_hold_stable, hold_valid_i && !hold_ready_o ##1 hold_valid_i |-> $stable(hold_req_i))
  `PLC_ASSERT(a_near_stable, near_valid_o && !near_ready_i |=> near_valid_o && $stable(near_req_o))
  `PLC_ASSERT(a_one_pick, $onehot0(pick))
  `PLC_ASSERT(a_pick_if_eligible, |eligible |-> |pick)
  `PLC_ASSERT(a_insert_free, insert_o |-> !valid_q[free_idx])

endmodule
