// MSHR near operations

`include "plc_assert.svh"

module plc_mshr_near
  import plc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         alloc_i,
    input  logic        [    MSHR_W-1:0] alloc_idx_i,
    input  mshr_alloc_t [     MSHRS-1:0] op_i,
    input  logic        [     MSHRS-1:0] go_i,
    input  logic                         setup_valid_i,
    input  logic        [    MSHR_W-1:0] setup_idx_i,
    input  logic        [   COUNT_W-1:0] fetch_count_i,
    input  logic        [   COUNT_W-1:0] reloc_count_i,
    input  logic        [   COUNT_W-1:0] shift_count_i,
    input  logic        [    SLOT_W-1:0] shift_top_i,
    input  logic                         cand_valid_i,
    input  logic        [    MSHR_W-1:0] cand_mshr_i,
    input  logic        [ FRB_IDX_W-1:0] cand_frb_i,
    input  logic        [    SLOT_W-1:0] cand_slot_i,
    input  logic        [    LINE_W-1:0] cand_line_i,
    input  logic                         cand_error_i,
    output logic                         cand_take_o,
    output logic        [     MSHRS-1:0] fill_ok_o,
    output logic        [     MSHRS-1:0] idle_o,
    input  logic                         move_wr_en_i,
    input  logic        [MOVE_IDX_W-1:0] move_wr_idx_i,
    input  logic                         move_rd_en_i,
    input  logic        [MOVE_IDX_W-1:0] move_rd_idx_i,
    output logic                         near_valid_o,
    output near_req_t                    near_req_o,
    input  logic                         near_ready_i,
    output line_vec_t   [     MSHRS-1:0] placed_own_o,
    output line_vec_t   [     MSHRS-1:0] placed_nb_o,
    output logic                         moved_valid_o,
    output logic        [    MSHR_W-1:0] moved_mshr_o,
    output logic                         moved_nb_o,
    output logic        [    LINE_W-1:0] moved_line_o
);

  typedef enum logic [1:0] {
    MOVE_FREE = 2'd0,
    MOVE_WAIT = 2'd1,
    MOVE_DATA = 2'd2,
    MOVE_SENT = 2'd3
  } move_state_e;

  // Track the move sequence per MSHR
  logic [MSHRS-1:0] armed_q;
  logic [MSHRS-1:0][COUNT_W-1:0] reloc_left_q;
  logic [MSHRS-1:0][COUNT_W-1:0] shift_left_q;
  logic [MSHRS-1:0][COUNT_W-1:0] fills_left_q;
  logic [MSHRS-1:0][SLOT_W-1:0] src_q;
  logic [MSHRS-1:0][SLOT_W-1:0] dst_q;
  logic [MSHRS-1:0][SLOT_W-1:0] top_q;
  logic [MSHRS-1:0][COUNT_W-1:0] reloc_from_q;
  logic [MSHRS-1:0][COUNT_W-1:0] shift_below_q;

  // Track move-buffer entries
  move_state_e [MOVE_ENTRIES-1:0] move_state_q;
  logic [MOVE_ENTRIES-1:0][MSHR_W-1:0] move_owner_q;
  logic [MOVE_ENTRIES-1:0][SLOT_W-1:0] move_dst_q;
  logic [MOVE_ENTRIES-1:0][LINE_W-1:0] move_line_q;
  logic [MOVE_ENTRIES-1:0] move_nb_q;

  // Register the output
  logic out_valid_q;
  logic [MSHR_W-1:0] out_mshr_q;
  logic out_place_q;
  logic out_nb_q;
  logic [LINE_W-1:0] out_line_q;

  // Name the line each MSHR moves next. The relocation takes the neighbour's lines from the
  // bottom and the shift takes the lines above the demanded line from the top, in the same
  // order as the slots they walk.
  logic [MSHRS-1:0][LINE_W-1:0] reloc_line;
  logic [MSHRS-1:0][LINE_W-1:0] shift_line;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      reloc_line[m] = '0;
      shift_line[m] = '0;
      for (int j = SB_LINES - 1; j >= 0; j--) begin
        if (op_i[m].nb_present[j] && COUNT_W'(j) >= reloc_from_q[m]) reloc_line[m] = LINE_W'(j);
      end
      for (int j = 0; j < SB_LINES; j++) begin
        if (op_i[m].present[j] && LINE_W'(j) > op_i[m].line && COUNT_W'(j) < shift_below_q[m]) begin
          shift_line[m] = LINE_W'(j);
        end
      end
    end
  end

  // Find a free move entry
  logic any_free;
  logic [MOVE_IDX_W-1:0] free_idx;

  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int e = MOVE_ENTRIES - 1; e >= 0; e--) begin
      if (move_state_q[e] == MOVE_FREE) begin
        any_free = 1'b1;
        free_idx = MOVE_IDX_W'(e);
      end
    end
  end

  // Collect requests per MSHR
  logic [MSHRS-1:0] moves_left;
  logic [MSHRS-1:0] write_req;
  logic [MSHRS-1:0] read_req;
  logic [MSHRS-1:0] fill_req;
  logic [MSHRS-1:0] in_flight;
  logic [MSHRS-1:0][MOVE_IDX_W-1:0] write_idx;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      moves_left[m] = (reloc_left_q[m] != '0) || (shift_left_q[m] != '0);
      write_req[m]  = 1'b0;
      in_flight[m]  = 1'b0;
      write_idx[m]  = '0;
      for (int e = MOVE_ENTRIES - 1; e >= 0; e--) begin
        if (move_owner_q[e] == MSHR_W'(m)) begin
          if (move_state_q[e] == MOVE_DATA) begin
            write_req[m] = 1'b1;
            write_idx[m] = MOVE_IDX_W'(e);
          end
          if (move_state_q[e] == MOVE_WAIT || move_state_q[e] == MOVE_DATA) in_flight[m] = 1'b1;
        end
      end
      read_req[m] = armed_q[m] && go_i[m] && moves_left[m] && any_free;
      fill_req[m] = cand_valid_i && cand_mshr_i == MSHR_W'(m);
      fill_ok_o[m] = armed_q[m] && go_i[m] && !moves_left[m];
      idle_o[m] = armed_q[m] && !moves_left[m] && fills_left_q[m] == '0 && !in_flight[m] &&
          !(out_valid_q && out_mshr_q == MSHR_W'(m));
    end
  end

  // Grant MSHRs round-robin, preferring write, then fill, then read
  logic [MSHR_W-1:0] rr_ptr_q;
  logic [MSHRS-1:0] requests;
  logic load;
  logic grant;
  logic [MSHR_W-1:0] grant_idx;
  logic grant_write;
  logic grant_fill;
  logic grant_read;
  logic [MOVE_IDX_W-1:0] grant_entry;

  assign requests = write_req | read_req | fill_req;
  assign load = !out_valid_q || near_ready_i;

  always_comb begin
    grant = 1'b0;
    grant_idx = '0;
    for (int i = 0; i < MSHRS; i++) begin
      logic [MSHR_W-1:0] idx;
      idx = rr_ptr_q + MSHR_W'(i);
      if (!grant && requests[idx]) begin
        grant = 1'b1;
        grant_idx = idx;
      end
    end
    grant = grant && load;
  end

  assign grant_write = grant && write_req[grant_idx];
  assign grant_fill  = grant && !write_req[grant_idx] && fill_req[grant_idx];
  assign grant_read  = grant && !write_req[grant_idx] && !fill_req[grant_idx];
  assign grant_entry = write_idx[grant_idx];
  assign cand_take_o = grant_fill;

  // Build the granted operation
  near_req_t grant_req;
  logic grant_place;
  logic grant_nb;
  logic [LINE_W-1:0] grant_line;
  logic grant_reloc;

  assign grant_reloc = reloc_left_q[grant_idx] != '0;

  always_comb begin
    grant_req.write = !grant_read;
    grant_req.set = op_i[grant_idx].set;
    grant_req.slot = src_q[grant_idx];
    grant_req.buffer = NBUF_MOVE;
    grant_req.index = BUF_IDX_W'(free_idx);
    if (grant_write) begin
      grant_req.slot  = move_dst_q[grant_entry];
      grant_req.index = BUF_IDX_W'(grant_entry);
    end else if (grant_fill) begin
      grant_req.slot   = cand_slot_i;
      grant_req.buffer = NBUF_FRB;
      grant_req.index  = BUF_IDX_W'(cand_frb_i);
    end
  end

  // A failed fill is written but never reported in place, so its requests wait for op_ready
  always_comb begin
    grant_place = grant_write || (grant_fill && !cand_error_i);
    grant_nb = grant_write && move_nb_q[grant_entry];
    grant_line = grant_write ? move_line_q[grant_entry] : cand_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      rr_ptr_q <= '0;
    end else begin
      if (load) out_valid_q <= grant;
      if (grant) rr_ptr_q <= grant_idx + MSHR_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      near_req_o  <= grant_req;
      out_mshr_q  <= grant_idx;
      out_place_q <= grant_place;
      out_nb_q    <= grant_nb;
      out_line_q  <= grant_line;
    end
  end

  assign near_valid_o = out_valid_q;

  // Report a line in place once its final write is handed
  logic placed;
  line_vec_t [MSHRS-1:0] placed_own_q;
  line_vec_t [MSHRS-1:0] placed_nb_q;
  logic moved_valid_q;
  logic [MSHR_W-1:0] moved_mshr_q;
  logic moved_nb_q;
  logic [LINE_W-1:0] moved_line_q;

  assign placed = out_valid_q && near_ready_i && out_place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_own_q  <= '0;
      placed_nb_q   <= '0;
      moved_valid_q <= 1'b0;
    end else begin
      moved_valid_q <= placed;
      if (placed && out_nb_q) placed_nb_q[out_mshr_q][out_line_q] <= 1'b1;
      if (placed && !out_nb_q) placed_own_q[out_mshr_q][out_line_q] <= 1'b1;
      if (alloc_i) begin
        placed_own_q[alloc_idx_i] <= '0;
        placed_nb_q[alloc_idx_i]  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (placed) begin
      moved_mshr_q <= out_mshr_q;
      moved_nb_q   <= out_nb_q;
      moved_line_q <= out_line_q;
    end
  end

  assign placed_own_o  = placed_own_q;
  assign placed_nb_o   = placed_nb_q;
  assign moved_valid_o = moved_valid_q;
  assign moved_mshr_o  = moved_mshr_q;
  assign moved_nb_o    = moved_nb_q;
  assign moved_line_o  = moved_line_q;

  // Advance move-buffer entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_state_q <= {MOVE_ENTRIES{MOVE_FREE}};
      move_owner_q <= '0;
    end else begin
      if (move_wr_en_i) move_state_q[move_wr_idx_i] <= MOVE_DATA;
      if (move_rd_en_i) move_state_q[move_rd_idx_i] <= MOVE_FREE;
      if (grant_write) move_state_q[grant_entry] <= MOVE_SENT;
      if (grant_read) begin
        move_state_q[free_idx] <= MOVE_WAIT;
        move_owner_q[free_idx] <= grant_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_read) begin
      move_dst_q[free_idx]  <= dst_q[grant_idx];
      move_nb_q[free_idx]   <= grant_reloc;
      move_line_q[free_idx] <= grant_reloc ? reloc_line[grant_idx] : shift_line[grant_idx];
    end
  end

  // Update per-MSHR counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      reloc_left_q <= '0;
      shift_left_q <= '0;
      fills_left_q <= '0;
      reloc_from_q <= '0;
      shift_below_q <= '0;
    end else begin
      if (grant_fill) fills_left_q[grant_idx] <= fills_left_q[grant_idx] - COUNT_W'(1);
      if (grant_read) begin
        if (grant_reloc) begin
          reloc_left_q[grant_idx] <= reloc_left_q[grant_idx] - COUNT_W'(1);
          reloc_from_q[grant_idx] <= COUNT_W'(reloc_line[grant_idx]) + COUNT_W'(1);
        end else begin
          shift_left_q[grant_idx]  <= shift_left_q[grant_idx] - COUNT_W'(1);
          shift_below_q[grant_idx] <= COUNT_W'(shift_line[grant_idx]);
        end
      end
      if (setup_valid_i) begin
        armed_q[setup_idx_i] <= 1'b1;
        reloc_left_q[setup_idx_i] <= reloc_count_i;
        shift_left_q[setup_idx_i] <= shift_count_i;
        fills_left_q[setup_idx_i] <= fetch_count_i;
        reloc_from_q[setup_idx_i] <= '0;
        shift_below_q[setup_idx_i] <= COUNT_W'(SB_LINES);
      end
      if (alloc_i) armed_q[alloc_idx_i] <= 1'b0;
    end
  end

  // Relocation walks up from the neighbour's first slot, the shift walks down from the top
  always_ff @(posedge clk_i) begin
    if (grant_read) begin
      if (reloc_left_q[grant_idx] > COUNT_W'(1)) begin
        src_q[grant_idx] <= src_q[grant_idx] + SLOT_W'(1);
        dst_q[grant_idx] <= dst_q[grant_idx] + SLOT_W'(1);
      end else if (reloc_left_q[grant_idx] == COUNT_W'(1)) begin
        src_q[grant_idx] <= top_q[grant_idx] - SLOT_W'(1);
        dst_q[grant_idx] <= top_q[grant_idx];
      end else begin
        src_q[grant_idx] <= src_q[grant_idx] - SLOT_W'(1);
        dst_q[grant_idx] <= dst_q[grant_idx] - SLOT_W'(1);
      end
    end
    if (setup_valid_i) begin
      top_q[setup_idx_i] <= shift_top_i;
      if (reloc_count_i != '0) begin
        src_q[setup_idx_i] <= op_i[setup_idx_i].nb_old_start;
        dst_q[setup_idx_i] <= op_i[setup_idx_i].nb_new_start;
      end else begin
        src_q[setup_idx_i] <= shift_top_i - SLOT_W'(1);
        dst_q[setup_idx_i] <= shift_top_i;
      end
    end
  end

  // Check handshakes and entry states
  `PLC_ASSERT(a_near_stable, near_valid_o && !near_ready_i |=> near_valid_o && $stable(near_req_o))
  `PLC_ASSERT(a_move_data_waited, move_wr_en_i |-> move_state_q[move_wr_idx_i] == MOVE_WAIT)
  `PLC_ASSERT(a_move_read_sent, move_rd_en_i |-> move_state_q[move_rd_idx_i] == MOVE_SENT)
  `PLC_ASSERT(a_fill_count, grant_fill |-> fills_left_q[grant_idx] != '0)
  `PLC_ASSERT(a_read_has_entry, grant_read |-> any_free && moves_left[grant_idx])
  `PLC_ASSERT(a_setup_not_armed, setup_valid_i |-> !armed_q[setup_idx_i])

  // Check that moves walk present lines and that a line is placed once per operation
  `PLC_ASSERT(a_reloc_line_present,
              grant_read && grant_reloc |-> op_i[grant_idx].nb_present[reloc_line[grant_idx]])
  `PLC_ASSERT(a_shift_line_present,
              grant_read && !grant_reloc |-> op_i[grant_idx].present[shift_line[grant_idx]])
  `PLC_ASSERT(a_shift_line_above,
              grant_read && !grant_reloc |-> shift_line[grant_idx] > op_i[grant_idx].line)
  `PLC_ASSERT(a_fill_line_fetched, grant_fill |-> op_i[grant_idx].fetch[cand_line_i])
  `PLC_ASSERT(a_place_own_once, placed && !out_nb_q |-> !placed_own_q[out_mshr_q][out_line_q])
  `PLC_ASSERT(a_place_nb_once, placed && out_nb_q |-> !placed_nb_q[out_mshr_q][out_line_q])
  `PLC_ASSERT(a_place_nb_relocated, placed && out_nb_q |-> op_i[out_mshr_q].kind == OP_RELOCATE)

endmodule
