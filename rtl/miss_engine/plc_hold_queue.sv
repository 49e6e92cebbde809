// Hold queue

`include "plc_assert.svh"

module plc_hold_queue
  import plc_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    hold_valid_i,
    input  hold_req_t               hold_req_i,
    output logic                    hold_ready_o,
    input  logic       [ MSHRS-1:0] op_ready_i,
    input  logic                    place_valid_i,
    input  logic       [MSHR_W-1:0] place_mshr_i,
    input  logic       [SLOT_W-1:0] place_start_i,
    output logic                    insert_o,
    output logic       [MSHR_W-1:0] insert_mshr_o,
    output logic                    look_valid_o,
    output logic       [MSHR_W-1:0] look_mshr_o,
    output cam_query_t              look_o,
    input  logic                    look_nb_i,
    input  logic                    in_place_i,
    input  logic                    moved_valid_i,
    input  logic       [MSHR_W-1:0] moved_mshr_i,
    input  logic                    moved_nb_i,
    input  logic       [LINE_W-1:0] moved_line_i,
    output logic                    release_o,
    output logic       [MSHR_W-1:0] release_mshr_o,
    output cam_query_t              check_o,
    output logic                    check_demand_o,
    input  logic                    check_failed_i,
    output logic                    full_release_o,
    output logic                    near_valid_o,
    output near_req_t               near_req_o,
    input  logic                    near_ready_i,
    output logic                    fail_valid_o,
    output fail_resp_t              fail_o
);

  logic [HOLD_ENTRIES-1:0] valid_q;
  logic [HOLD_ENTRIES-1:0][HOLD_ENTRIES-1:0] older_q;
  near_req_t [HOLD_ENTRIES-1:0] req_q;
  logic [HOLD_ENTRIES-1:0][MSHR_W-1:0] mshr_q;
  cam_query_t [HOLD_ENTRIES-1:0] line_q;
  logic [HOLD_ENTRIES-1:0] failed_q;
  logic [HOLD_ENTRIES-1:0] full_q;
  logic [HOLD_ENTRIES-1:0] demand_q;
  logic [HOLD_ENTRIES-1:0] rel_q;
  logic [HOLD_ENTRIES-1:0] nb_q;
  logic [HOLD_ENTRIES-1:0] placed_q;

  // Take a request into the input register
  // The register inserts in the cycle after it takes a request, so it takes one only while
  // the pool has a free entry beyond the one it fills in this cycle. A request waiting here
  // would keep its MSHR from finishing while the pool can be full of requests whose MSHRs
  // wait behind that MSHR in the set chain.
  logic in_valid_q;
  hold_req_t in_req_q;
  logic free_one;
  logic free_two;

  always_comb begin
    free_one = 1'b0;
    free_two = 1'b0;
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      free_two |= free_one && !valid_q[i];
      free_one |= !valid_q[i];
    end
  end

  assign hold_ready_o = in_valid_q ? free_two : free_one;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= hold_valid_i && hold_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_ready_o) in_req_q <= hold_req_i;
  end

  // Insert into the lowest free entry
  logic [HOLD_IDX_W-1:0] free_idx;

  always_comb begin
    free_idx = '0;
    for (int i = HOLD_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_idx = HOLD_IDX_W'(i);
    end
  end

  assign insert_o = in_valid_q;
  assign insert_mshr_o = in_req_q.mshr;

  always_ff @(posedge clk_i) begin
    if (insert_o) begin
      req_q[free_idx]    <= in_req_q.req;
      mshr_q[free_idx]   <= in_req_q.mshr;
      line_q[free_idx]   <= '{sb: in_req_q.sb, line: in_req_q.line};
      failed_q[free_idx] <= in_req_q.failed;
      full_q[free_idx]   <= in_req_q.full;
      rel_q[free_idx]    <= in_req_q.rel;
      demand_q[free_idx] <= in_req_q.demand;
    end
  end

  // Keep the start slot of every placed MSHR. An attached request holds only its offset
  // from the start, and its MSHR is always placed before the request is released.
  logic [MSHRS-1:0][SLOT_W-1:0] start_q;
  logic [MSHRS-1:0] start_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_known_q <= '0;
    end else if (place_valid_i) begin
      start_known_q[place_mshr_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (place_valid_i) start_q[place_mshr_i] <= place_start_i;
  end

  // Look up the line of a new entry one cycle after its insert. The miss engine answers
  // from line vectors that already hold this cycle's report, so the entry ignores that
  // report until its neighbour flag is known. The vectors keep every report since the
  // allocation of the MSHR, which covers the reports made while the request was in the input
  // register.
  logic look_valid_q;
  logic [HOLD_IDX_W-1:0] look_idx_q;
  logic [MSHR_W-1:0] look_mshr_q;
  cam_query_t look_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= insert_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_o) begin
      look_idx_q  <= free_idx;
      look_mshr_q <= in_req_q.mshr;
      look_q      <= '{sb: in_req_q.sb, line: in_req_q.line};
    end
    if (look_valid_q) nb_q[look_idx_q] <= look_nb_i;
  end

  assign look_valid_o = look_valid_q;
  assign look_mshr_o  = look_mshr_q;
  assign look_o       = look_q;

  // Mark entries whose line their operation has put in place
  logic [HOLD_ENTRIES-1:0] moved_match;

  always_comb begin
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      moved_match[i] = moved_valid_i && valid_q[i] && mshr_q[i] == moved_mshr_i &&
          nb_q[i] == moved_nb_i && line_q[i].line == moved_line_i &&
          !(look_valid_q && look_idx_q == HOLD_IDX_W'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= '0;
    end else begin
      placed_q <= placed_q | moved_match;
      if (look_valid_q) placed_q[look_idx_q] <= in_place_i;
      if (insert_o) placed_q[free_idx] <= 1'b0;
    end
  end

  // Release the oldest entry whose line is in place or whose MSHR has handed everything
  logic [HOLD_ENTRIES-1:0] eligible;
  logic [HOLD_ENTRIES-1:0] pick;
  logic [HOLD_IDX_W-1:0] pick_idx;
  logic out_valid_q;
  logic [MSHR_W-1:0] out_mshr_q;
  cam_query_t out_line_q;
  logic out_failed_q;
  logic out_full_q;
  logic out_demand_q;
  logic out_error;
  logic out_fire;
  logic load;

  always_comb begin
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      eligible[i] = valid_q[i] && (placed_q[i] || op_ready_i[mshr_q[i]]);
    end
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      pick[i] = eligible[i] && ((eligible & older_q[i]) == '0);
    end
    pick_idx = '0;
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      if (pick[i]) pick_idx |= HOLD_IDX_W'(i);
    end
  end

  // A request to a failed line is answered SLVERR and never reaches the near port. A full
  // write is never failed, since it replaces the line.
  assign out_error = !out_full_q && (out_failed_q || check_failed_i);
  assign out_fire = out_valid_q && (out_error || near_ready_i);
  assign load = (|eligible) && (!out_valid_q || out_fire);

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
    end else if (!out_valid_q || out_fire) begin
      out_valid_q <= |eligible;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      near_req_o <= req_q[pick_idx];
      if (rel_q[pick_idx]) near_req_o.slot <= req_q[pick_idx].slot + start_q[mshr_q[pick_idx]];
      out_mshr_q   <= mshr_q[pick_idx];
      out_line_q   <= line_q[pick_idx];
      out_failed_q <= failed_q[pick_idx];
      out_full_q   <= full_q[pick_idx];
      out_demand_q <= demand_q[pick_idx];
    end
  end

  assign near_valid_o = out_valid_q && !out_error;
  assign fail_valid_o = out_valid_q && out_error;
  assign fail_o.write = near_req_o.write;
  assign fail_o.index = near_req_o.index;
  assign release_o = out_fire;
  assign release_mshr_o = out_mshr_q;
  assign check_o = out_line_q;
  assign check_demand_o = out_demand_q;
  assign full_release_o = out_fire && out_full_q;

  // Check handshakes and picks
  // A waiting request may be withdrawn when its MSHR retires, but never changed
  `PLC_ASSERT(a_hold_stable, hold_valid_i && !hold_ready_o ##1 hold_valid_i |-> $stable(hold_req_i))
  `PLC_ASSERT(a_near_stable, near_valid_o && !near_ready_i |=> near_valid_o && $stable(near_req_o))
  `PLC_ASSERT(a_full_is_write, out_valid_q && out_full_q |-> near_req_o.write)
  `PLC_ASSERT(a_demand_unfailed,
              hold_valid_i && hold_ready_o && hold_req_i.demand |-> !hold_req_i.failed)
  `PLC_ASSERT(a_one_pick, $onehot0(pick))
  `PLC_ASSERT(a_rel_placed, load && rel_q[pick_idx] |-> start_known_q[mshr_q[pick_idx]])
  `PLC_ASSERT(a_pick_if_eligible, |eligible |-> |pick)
  `PLC_ASSERT(a_ready_room, hold_ready_o == ($countones(~valid_q) > 32'(in_valid_q)))
  `PLC_ASSERT(a_insert_free, insert_o |-> !valid_q[free_idx])
  `PLC_ASSERT(a_look_valid,
              look_valid_q |-> valid_q[look_idx_q] && !(insert_o && free_idx == look_idx_q))

endmodule
