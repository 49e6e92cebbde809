// MSHR setup counts

`include "plc_assert.svh"

module plc_mshr_setup
  import plc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      alloc_i,
    input  logic        [ MSHR_W-1:0] alloc_idx_i,
    // Each unit reads only its own fields of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_alloc_t               alloc_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      done_o,
    output logic        [ MSHR_W-1:0] done_idx_o,
    output logic        [COUNT_W-1:0] fetch_count_o,
    output logic        [COUNT_W-1:0] reloc_count_o,
    output logic        [COUNT_W-1:0] shift_count_o,
    output logic        [ SLOT_W-1:0] shift_top_o
);

  localparam int unsigned CHUNKS = SB_LINES / 8;
  localparam int unsigned CHUNK_W = 4;

  typedef logic [CHUNKS-1:0][CHUNK_W-1:0] chunk_count_t;

  function automatic chunk_count_t chunk_counts(input line_vec_t vec);
    chunk_count_t counts;
    for (int c = 0; c < CHUNKS; c++) begin
      counts[c] = '0;
      for (int b = 0; b < 8; b++) begin
        counts[c] = counts[c] + CHUNK_W'(vec[c*8+b]);
      end
    end
    return counts;
  endfunction

  function automatic logic [COUNT_W-1:0] chunk_sum(input chunk_count_t counts);
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      sum = sum + COUNT_W'(counts[c]);
    end
    return sum;
  endfunction

  // Mask lines around the demanded line
  line_vec_t below_line;
  line_vec_t above_line;
  line_vec_t shifted_lines;
  line_vec_t moved_lines;

  always_comb begin
    for (int j = 0; j < SB_LINES; j++) begin
      below_line[j] = LINE_W'(j) < alloc_op_i.line;
      above_line[j] = LINE_W'(j) > alloc_op_i.line;
    end
  end

  assign shifted_lines = (alloc_op_i.kind == OP_FILL) ? '0 : (alloc_op_i.present & above_line);
  assign moved_lines   = (alloc_op_i.kind == OP_RELOCATE) ? alloc_op_i.nb_present : '0;

  // Count lines per byte
  logic s1_valid_q;
  logic [MSHR_W-1:0] s1_idx_q;
  logic [SLOT_W-1:0] s1_start_q;
  chunk_count_t s1_fetch_q;
  chunk_count_t s1_below_q;
  chunk_count_t s1_shift_q;
  chunk_count_t s1_reloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      s1_idx_q   <= alloc_idx_i;
      s1_start_q <= alloc_op_i.start;
      s1_fetch_q <= chunk_counts(alloc_op_i.fetch);
      s1_below_q <= chunk_counts(alloc_op_i.present & below_line);
      s1_shift_q <= chunk_counts(shifted_lines);
      s1_reloc_q <= chunk_counts(moved_lines);
    end
  end

  // Add the byte counts
  logic s2_valid_q;
  logic [MSHR_W-1:0] s2_idx_q;
  logic [SLOT_W-1:0] s2_start_q;
  logic [COUNT_W-1:0] s2_fetch_q;
  logic [COUNT_W-1:0] s2_below_q;
  logic [COUNT_W-1:0] s2_shift_q;
  logic [COUNT_W-1:0] s2_reloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_idx_q   <= s1_idx_q;
      s2_start_q <= s1_start_q;
      s2_fetch_q <= chunk_sum(s1_fetch_q);
      s2_below_q <= chunk_sum(s1_below_q);
      s2_shift_q <= chunk_sum(s1_shift_q);
      s2_reloc_q <= chunk_sum(s1_reloc_q);
    end
  end

  // Place the demanded line and the top of the shift
  logic [SLOT_W-1:0] line_slot;

  assign line_slot = s2_start_q + SLOT_W'(s2_below_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      done_idx_o <= s2_idx_q;
      fetch_count_o <= s2_fetch_q;
      reloc_count_o <= s2_reloc_q;
      shift_count_o <= s2_shift_q;
      shift_top_o <= line_slot + SLOT_W'(s2_shift_q);
    end
  end

  // Check the operation
  `PLC_ASSERT(a_line_present, alloc_i |-> alloc_op_i.present[alloc_op_i.line])
  `PLC_ASSERT(a_fetch_in_present, alloc_i |-> (alloc_op_i.fetch & ~alloc_op_i.present) == '0)
  `PLC_ASSERT(a_shift_fits, done_o |-> 32'(reloc_count_o) + 32'(shift_count_o) <= 2 * SB_LINES)

endmodule
