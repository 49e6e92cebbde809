// Hazard CAM

`include "plc_assert.svh"

module plc_hazard_cam
  import plc_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                alloc_i,
    input  logic        [MSHR_W-1:0]            alloc_idx_i,
    // Each unit reads only its own fields of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_alloc_t                         alloc_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ MSHRS-1:0]            live_i,
    input  logic        [ MSHRS-1:0][MSHRS-1:0] older_i,
    input  logic                                query_valid_i,
    input  cam_query_t                          query_i,
    output cam_result_t                         result_o,
    output logic        [ MSHRS-1:0]            hit_o
);

  // Hold one entry for the own super-block and one for a relocated neighbour
  logic [MSHRS-1:0][SB_ADDR_W-1:0] own_sb_q;
  line_vec_t [MSHRS-1:0] own_pending_q;
  logic [MSHRS-1:0] nb_valid_q;
  logic [MSHRS-1:0][SB_ADDR_W-1:0] nb_sb_q;
  line_vec_t [MSHRS-1:0] nb_pending_q;

  // Mark the pending lines of a new entry
  line_vec_t from_line;
  line_vec_t own_pending;

  always_comb begin
    for (int j = 0; j < SB_LINES; j++) begin
      from_line[j] = LINE_W'(j) >= alloc_op_i.line;
    end
  end

  assign own_pending = (alloc_op_i.kind == OP_FILL) ? alloc_op_i.present
                                                     : (alloc_op_i.present & from_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nb_valid_q <= '0;
    end else if (alloc_i) begin
      nb_valid_q[alloc_idx_i] <= alloc_op_i.kind == OP_RELOCATE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      own_sb_q[alloc_idx_i] <= {alloc_op_i.tag, alloc_op_i.set};
      own_pending_q[alloc_idx_i] <= own_pending;
      nb_sb_q[alloc_idx_i] <= {alloc_op_i.nb_tag, alloc_op_i.set};
      nb_pending_q[alloc_idx_i] <= alloc_op_i.nb_present;
    end
  end

  // Match every live entry
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      hit_o[m] = query_valid_i && live_i[m] &&
          ((own_sb_q[m] == query_i.sb && own_pending_q[m][query_i.line]) ||
           (nb_valid_q[m] && nb_sb_q[m] == query_i.sb && nb_pending_q[m][query_i.line]));
    end
  end

  // Pick the youngest match
  logic [MSHRS-1:0] youngest;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      logic younger_hit;
      younger_hit = 1'b0;
      for (int j = 0; j < MSHRS; j++) begin
        younger_hit |= hit_o[j] && older_i[j][m];
      end
      youngest[m] = hit_o[m] && !younger_hit;
    end
  end

  always_comb begin
    result_o.hit = |hit_o;
    result_o.mshr = '0;
    // The failure check of the line is added by the miss engine
    result_o.failed = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (youngest[m]) result_o.mshr |= MSHR_W'(m);
    end
  end

  // Check invariants
  `PLC_ASSERT(a_one_youngest, $onehot0(youngest))
  `PLC_ASSERT(a_hit_has_youngest, |hit_o |-> |youngest)
  `PLC_ASSERT(a_alloc_free_entry, alloc_i |-> !live_i[alloc_idx_i])

endmodule
