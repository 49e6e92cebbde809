// Per-ID response chains

`include "plc_assert.svh"

module plc_resp_order
  import plc_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             alloc_valid_i,
    input logic [IDX_W-1:0] alloc_idx_i,
    input logic [ ID_W-1:0] alloc_id_i,
    input logic             alloc_ready_i,

    input logic [ENTRIES-1:0] set_ready_i,

    input logic             issue_valid_i,
    input logic [IDX_W-1:0] issue_idx_i,

    output logic [ENTRIES-1:0]           head_o,
    output logic                         pick_valid_o,
    output logic [  IDX_W-1:0]           pick_idx_o,
    output logic [ENTRIES-1:0][ID_W-1:0] entry_id_o
);

  localparam int unsigned IDS = 2 ** ID_W;

  // Entry state
  logic [ENTRIES-1:0]            pending_q;
  logic [ENTRIES-1:0]            ready_q;
  logic [ENTRIES-1:0]            head_q;
  logic [ENTRIES-1:0]            has_next_q;
  logic [ENTRIES-1:0][IDX_W-1:0] next_q;
  logic [ENTRIES-1:0][ ID_W-1:0] id_q;

  // Per-ID tail
  logic [    IDS-1:0]            busy_q;
  logic [    IDS-1:0][IDX_W-1:0] tail_q;

  // Find the issued entry's place in its chain
  logic [   ID_W-1:0]            issue_id;
  logic                          issue_has_next;
  logic [  IDX_W-1:0]            issue_next;
  logic                          issue_closes_id;

  assign issue_id = id_q[issue_idx_i];
  assign issue_has_next = has_next_q[issue_idx_i];
  assign issue_next = next_q[issue_idx_i];
  assign issue_closes_id = issue_valid_i && !issue_has_next;

  // Link a new entry behind the tail of its ID
  logic             alloc_busy;
  logic [IDX_W-1:0] alloc_tail;
  logic             alloc_behind_issue;
  logic             alloc_link;

  assign alloc_busy = busy_q[alloc_id_i];
  assign alloc_tail = tail_q[alloc_id_i];
  assign alloc_behind_issue = issue_closes_id && issue_id == alloc_id_i;
  assign alloc_link = alloc_valid_i && alloc_busy && !alloc_behind_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      ready_q <= '0;
      head_q <= '0;
      has_next_q <= '0;
      next_q <= '0;
      id_q <= '0;
      busy_q <= '0;
      tail_q <= '0;
    end else begin
      ready_q <= ready_q | set_ready_i;

      // Retire the issued entry and pass the head on
      if (issue_valid_i) begin
        pending_q[issue_idx_i] <= 1'b0;
        ready_q[issue_idx_i] <= 1'b0;
        head_q[issue_idx_i] <= 1'b0;
        has_next_q[issue_idx_i] <= 1'b0;
        if (issue_has_next) head_q[issue_next] <= 1'b1;
        else busy_q[issue_id] <= 1'b0;
      end

      // Allocate, later than the retirement so that a reused ID stays busy
      if (alloc_valid_i) begin
        pending_q[alloc_idx_i] <= 1'b1;
        ready_q[alloc_idx_i] <= alloc_ready_i;
        head_q[alloc_idx_i] <= !alloc_link;
        has_next_q[alloc_idx_i] <= 1'b0;
        id_q[alloc_idx_i] <= alloc_id_i;
        busy_q[alloc_id_i] <= 1'b1;
        tail_q[alloc_id_i] <= alloc_idx_i;
      end
      if (alloc_link) begin
        has_next_q[alloc_tail] <= 1'b1;
        next_q[alloc_tail] <= alloc_idx_i;
      end
    end
  end

  // Check the search width
  if (2 ** IDX_W != ENTRIES) begin : g_entries_check
    $error("plc_resp_order needs a power-of-two ENTRIES");
  end

  // Round-robin pick among ready heads
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] upper_mask;
  logic [  IDX_W-1:0] pointer_q;
  logic               all_found;
  logic [  IDX_W-1:0] all_idx;
  logic               upper_found;
  logic [  IDX_W-1:0] upper_idx;

  assign eligible = pending_q & ready_q & head_q;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) upper_mask[i] = IDX_W'(i) >= pointer_q;
  end

  plc_find_first #(
      .ENTRIES(ENTRIES)
  ) u_first_all (
      .vec_i  (eligible),
      .found_o(all_found),
      .index_o(all_idx)
  );

  plc_find_first #(
      .ENTRIES(ENTRIES)
  ) u_first_upper (
      .vec_i  (eligible & upper_mask),
      .found_o(upper_found),
      .index_o(upper_idx)
  );

  assign pick_valid_o = all_found;
  assign pick_idx_o   = upper_found ? upper_idx : all_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pointer_q <= '0;
    else if (issue_valid_i) pointer_q <= issue_idx_i + IDX_W'(1);
  end

  assign head_o = pending_q & head_q;
  assign entry_id_o = id_q;

  // Checks
  `PLC_ASSERT(a_alloc_free, alloc_valid_i |-> !pending_q[alloc_idx_i])
  `PLC_ASSERT(a_issue_head, issue_valid_i |-> head_o[issue_idx_i])
  `PLC_ASSERT(a_issue_ready, issue_valid_i |-> ready_q[issue_idx_i] || set_ready_i[issue_idx_i])
  `PLC_ASSERT(a_ready_pending, (set_ready_i & ~pending_q) == '0)
  `PLC_ASSERT(a_tail_matches,
              issue_closes_id |-> busy_q[issue_id] && tail_q[issue_id] == issue_idx_i)
  `PLC_ASSERT(a_pick_eligible, pick_valid_o |-> eligible[pick_idx_o])
  `PLC_ASSERT(a_not_both, !(alloc_valid_i && issue_valid_i && alloc_idx_i == issue_idx_i))

endmodule
