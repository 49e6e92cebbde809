// Near scheduler cover points

`include "plc_assert.svh"

// Same layout as the scheduler's own entry
typedef struct packed {
  logic [plc_pkg::SET_W-1:0] set;
  logic [plc_pkg::SLOT_W-1:0] slot;
  plc_pkg::near_buf_e buffer;
  logic [plc_pkg::BUF_IDX_W-1:0] index;
} plc_near_track_t;

module plc_near_sched_cover
  import plc_pkg::*;
#(
    localparam int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH)
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               q_empty,
    input logic            [QUEUE_DEPTH-1:0]                  q_valid_q,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older_q,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_dep_q,
    input plc_near_track_t [QUEUE_DEPTH-1:0]                  q_track_q,
    input logic            [QUEUE_DEPTH-1:0]                  leave,
    input logic                                               issue_rd,
    input logic                                               issue_wr,
    input logic            [QUEUE_IDX_W-1:0]                  rd_entry,
    input logic            [QUEUE_IDX_W-1:0]                  wr_entry,
    input logic            [            1:0]                  raw_wait_o,
    input logic            [NEAR_RD_MAX-1:0]                  rd_busy_q,
    input logic            [NEAR_WR_MAX-1:0]                  wr_busy_q
);

  // Find older waiting operations of other slots that stay behind
  logic [QUEUE_DEPTH-1:0][SET_W+SLOT_W-1:0] q_slot;
  logic passed_rd;
  logic passed_wr;
  logic kept;

  always_comb begin
    passed_rd = 1'b0;
    passed_wr = 1'b0;
    kept = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) q_slot[e] = {q_track_q[e].set, q_track_q[e].slot};
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (q_valid_q[e] && !leave[e]) begin
        if (q_older_q[rd_entry][e] && q_slot[e] != q_slot[rd_entry]) passed_rd = 1'b1;
        if (q_older_q[wr_entry][e] && q_slot[e] != q_slot[wr_entry]) passed_wr = 1'b1;
      end
      if (q_valid_q[e] && q_dep_q[e] != '0) kept = 1'b1;
    end
  end

  `PLC_COVER(cp_near_pass_other_slot,
             !q_empty && ((issue_rd && passed_rd) || (issue_wr && passed_wr)))
  `PLC_COVER(cp_near_kept_own_slot, kept)
  `PLC_COVER(cp_near_read_after_write, raw_wait_o != '0)

  // Full queue and ID tables
  `PLC_COVER(cp_full_near_queue, &q_valid_q)
  `PLC_COVER(cp_full_near_reads, &rd_busy_q)
  `PLC_COVER(cp_full_near_writes, &wr_busy_q)

endmodule

bind plc_near_sched plc_near_sched_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .q_empty   (q_empty),
    .q_valid_q (q_valid_q),
    .q_older_q (q_older_q),
    .q_dep_q   (q_dep_q),
    .q_track_q (q_track_q),
    .leave     (leave),
    .issue_rd  (issue_rd),
    .issue_wr  (issue_wr),
    .rd_entry  (rd_entry),
    .wr_entry  (wr_entry),
    .raw_wait_o(raw_wait_o),
    .rd_busy_q (rd_busy_q),
    .wr_busy_q (wr_busy_q)
);
