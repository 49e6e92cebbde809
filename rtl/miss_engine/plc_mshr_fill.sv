// MSHR fill parking

`include "plc_assert.svh"

module plc_mshr_fill
  import plc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  mshr_alloc_t [    MSHRS-1:0] op_i,
    input  logic        [    MSHRS-1:0] live_i,
    input  logic                        far_fill_valid_i,
    input  far_fill_t                   far_fill_i,
    input  logic        [    MSHRS-1:0] fill_ok_i,
    input  logic                        take_i,
    output logic                        cand_valid_o,
    output logic        [   MSHR_W-1:0] cand_mshr_o,
    output logic        [FRB_IDX_W-1:0] cand_frb_o,
    output logic        [   SLOT_W-1:0] cand_slot_o,
    output logic        [   LINE_W-1:0] cand_line_o,
    output logic                        cand_error_o
);

  localparam int unsigned CHUNKS = SB_LINES / 8;
  localparam int unsigned CHUNK_W = 4;

  typedef logic [CHUNKS-1:0][CHUNK_W-1:0] chunk_count_t;

  // Register the returning fill
  // A failed far read still fills its slot, because error repair is not done here
  logic f1_valid_q;
  far_fill_t f1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= far_fill_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (far_fill_valid_i) f1_q <= far_fill_i;
  end

  // Count present lines below the filled line
  line_vec_t below;
  chunk_count_t below_chunks;

  always_comb begin
    for (int j = 0; j < SB_LINES; j++) begin
      below[j] = op_i[f1_q.mshr].present[j] && (LINE_W'(j) < f1_q.line);
    end
    for (int c = 0; c < CHUNKS; c++) begin
      below_chunks[c] = '0;
      for (int b = 0; b < 8; b++) begin
        below_chunks[c] = below_chunks[c] + CHUNK_W'(below[c*8+b]);
      end
    end
  end

  logic f2_valid_q;
  logic [MSHR_W-1:0] f2_mshr_q;
  logic [FRB_IDX_W-1:0] f2_frb_q;
  logic [SLOT_W-1:0] f2_start_q;
  logic [LINE_W-1:0] f2_line_q;
  logic f2_error_q;
  chunk_count_t f2_chunks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_valid_q) begin
      f2_mshr_q <= f1_q.mshr;
      f2_frb_q <= f1_q.frb;
      f2_start_q <= op_i[f1_q.mshr].start;
      f2_line_q <= f1_q.line;
      f2_error_q <= f1_q.error;
      f2_chunks_q <= below_chunks;
    end
  end

  // Add the start slot
  logic [SLOT_W-1:0] fill_slot;

  always_comb begin
    fill_slot = f2_start_q;
    for (int c = 0; c < CHUNKS; c++) begin
      fill_slot = fill_slot + SLOT_W'(f2_chunks_q[c]);
    end
  end

  // Park each fill under its FRB entry until its MSHR may write it
  logic [FRB_ENTRIES-1:0] park_valid_q;
  logic [FRB_ENTRIES-1:0] park_ok_q;
  logic [FRB_ENTRIES-1:0][MSHR_W-1:0] park_mshr_q;
  logic [FRB_ENTRIES-1:0][SLOT_W-1:0] park_slot_q;
  logic [FRB_ENTRIES-1:0][LINE_W-1:0] park_line_q;
  logic [FRB_ENTRIES-1:0] park_error_q;

  always_ff @(posedge clk_i) begin
    if (f2_valid_q) begin
      park_mshr_q[f2_frb_q]  <= f2_mshr_q;
      park_slot_q[f2_frb_q]  <= fill_slot;
      park_line_q[f2_frb_q]  <= f2_line_q;
      park_error_q[f2_frb_q] <= f2_error_q;
    end
  end

  // Pick a ready fill round-robin over FRB entries
  logic [FRB_ENTRIES-1:0] ready;
  logic [FRB_ENTRIES-1:0] upper;
  logic [FRB_IDX_W-1:0] ptr_q;
  logic pick_found;
  logic [FRB_IDX_W-1:0] pick;
  logic load;

  assign ready = park_valid_q & park_ok_q;

  always_comb begin
    for (int f = 0; f < FRB_ENTRIES; f++) begin
      upper[f] = FRB_IDX_W'(f) >= ptr_q;
    end
  end

  always_comb begin
    pick_found = |ready;
    pick = '0;
    if ((ready & upper) != '0) begin
      for (int f = FRB_ENTRIES - 1; f >= 0; f--) begin
        if (ready[f] && upper[f]) pick = FRB_IDX_W'(f);
      end
    end else begin
      for (int f = FRB_ENTRIES - 1; f >= 0; f--) begin
        if (ready[f]) pick = FRB_IDX_W'(f);
      end
    end
  end

  assign load = pick_found && (!cand_valid_o || take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
      park_ok_q <= '0;
      ptr_q <= '0;
    end else begin
      for (int f = 0; f < FRB_ENTRIES; f++) begin
        park_ok_q[f] <= fill_ok_i[park_mshr_q[f]] && !(f2_valid_q && f2_frb_q == FRB_IDX_W'(f));
      end
      if (load) begin
        park_valid_q[pick] <= 1'b0;
        ptr_q <= (pick == FRB_IDX_W'(FRB_ENTRIES - 1)) ? '0 : pick + FRB_IDX_W'(1);
      end
      if (f2_valid_q) park_valid_q[f2_frb_q] <= 1'b1;
    end
  end

  // Register the candidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
    end else if (!cand_valid_o || take_i) begin
      cand_valid_o <= pick_found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cand_mshr_o  <= park_mshr_q[pick];
      cand_frb_o   <= pick;
      cand_slot_o  <= park_slot_q[pick];
      cand_line_o  <= park_line_q[pick];
      cand_error_o <= park_error_q[pick];
    end
  end

  // Check fill bookkeeping
  `PLC_ASSERT(a_fill_frb_range, far_fill_valid_i |-> 32'(far_fill_i.frb) < FRB_ENTRIES)
  `PLC_ASSERT(a_fill_live, far_fill_valid_i |-> live_i[far_fill_i.mshr])
  `PLC_ASSERT(a_park_free, f2_valid_q |-> !park_valid_q[f2_frb_q])
  `PLC_ASSERT(a_park_no_clash, f2_valid_q && load |-> pick != f2_frb_q)
  `PLC_ASSERT(a_take_valid, take_i |-> cand_valid_o)

endmodule
