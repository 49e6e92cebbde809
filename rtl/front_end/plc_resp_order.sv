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

    // The issued entry as an index and as a one-hot vector
    input logic               issue_valid_i,
    input logic [  IDX_W-1:0] issue_idx_i,
    input logic [ENTRIES-1:0] issue_vec_i,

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
  // The one-hot vector selects the fields with an AND-OR, so a late issue never drives the
  // select lines of a wide multiplexer.
  logic [   ID_W-1:0]            issue_id;
  logic                          issue_has_next;
  logic [  IDX_W-1:0]            issue_next;
  logic                          issue_closes_id;
  logic [ENTRIES-1:0]            issue_pass;
  logic [    IDS-1:0]            issue_close;

  always_comb begin
    issue_id = '0;
    issue_has_next = 1'b0;
    issue_next = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      issue_id |= id_q[i] & {ID_W{issue_vec_i[i]}};
      issue_has_next |= has_next_q[i] && issue_vec_i[i];
      issue_next |= next_q[i] & {IDX_W{issue_vec_i[i]}};
    end
  end

  assign issue_closes_id = (issue_vec_i & ~has_next_q) != '0;

  plc_decode #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_pass_decode (
      .valid_i (issue_has_next),
      .index_i (issue_next),
      .onehot_o(issue_pass)
  );

  plc_decode #(
      .ENTRIES(IDS),
      .IDX_W  (ID_W)
  ) u_close_decode (
      .valid_i (issue_closes_id),
      .index_i (issue_id),
      .onehot_o(issue_close)
  );

  // Link a new entry behind the tail of its ID
  // The link is written even when the tail issues in the same cycle, because the issue
  // clears the stale link. Only the new entry's head bit depends on the issue.
  logic               alloc_busy;
  logic [  IDX_W-1:0] alloc_tail;
  logic               alloc_behind_issue;
  logic               alloc_link;
  logic [ENTRIES-1:0] alloc_vec;
  logic [ENTRIES-1:0] link_vec;

  assign alloc_busy = busy_q[alloc_id_i];
  assign alloc_tail = tail_q[alloc_id_i];
  assign alloc_behind_issue = alloc_busy && issue_vec_i[alloc_tail];
  assign alloc_link = alloc_valid_i && alloc_busy;

  plc_decode #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_alloc_decode (
      .valid_i (alloc_valid_i),
      .index_i (alloc_idx_i),
      .onehot_o(alloc_vec)
  );

  plc_decode #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_link_decode (
      .valid_i (alloc_link),
      .index_i (alloc_tail),
      .onehot_o(link_vec)
  );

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
      for (int i = 0; i < ENTRIES; i++) begin
        // Allocate
        if (alloc_vec[i]) begin
          pending_q[i] <= 1'b1;
          ready_q[i] <= alloc_ready_i;
          head_q[i] <= !alloc_busy || alloc_behind_issue;
          id_q[i] <= alloc_id_i;
        end else begin
          pending_q[i] <= pending_q[i] && !issue_vec_i[i];
          ready_q[i] <= (ready_q[i] || set_ready_i[i]) && !issue_vec_i[i];
          head_q[i] <= (head_q[i] && !issue_vec_i[i]) || issue_pass[i];
        end

        // Link and retire
        if (link_vec[i]) next_q[i] <= alloc_idx_i;
        if (alloc_vec[i] || issue_vec_i[i]) has_next_q[i] <= 1'b0;
        else if (link_vec[i]) has_next_q[i] <= 1'b1;
      end

      // Close the issued ID, then open the new one so that a reused ID stays busy
      busy_q <= busy_q & ~issue_close;
      if (alloc_valid_i) begin
        busy_q[alloc_id_i] <= 1'b1;
        tail_q[alloc_id_i] <= alloc_idx_i;
      end
    end
  end

  // Check the search width
  if (2 ** IDX_W != ENTRIES || IDX_W < 2) begin : g_entries_check
    $error("plc_resp_order needs a power-of-two ENTRIES of at least 4");
  end

  // Round-robin pick among ready heads
  // The pointer is kept as the mask of the entries at or above it, so the pick starts from
  // a register and no compare.
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] upper_q;
  logic [ENTRIES-1:0] upper_d;
  logic               all_found;
  logic [  IDX_W-1:0] all_idx;
  logic               upper_found;
  logic [  IDX_W-1:0] upper_idx;

  assign eligible = pending_q & ready_q & head_q;

  // Move the pointer past the issued entry, wrapping after the last one
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      upper_d[i] = issue_idx_i == IDX_W'(ENTRIES - 1) || IDX_W'(i) > issue_idx_i;
    end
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
      .vec_i  (eligible & upper_q),
      .found_o(upper_found),
      .index_o(upper_idx)
  );

  assign pick_valid_o = all_found;
  assign pick_idx_o   = upper_found ? upper_idx : all_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) upper_q <= '1;
    else if (issue_valid_i) upper_q <= upper_d;
  end

  assign head_o = pending_q & head_q;
  assign entry_id_o = id_q;

  // Checks
  `PLC_ASSERT(a_alloc_free, alloc_valid_i |-> !pending_q[alloc_idx_i])
  `PLC_ASSERT(a_issue_vec, issue_vec_i == (issue_valid_i ? ENTRIES'(1) << issue_idx_i : '0))
  `PLC_ASSERT(a_issue_head, issue_valid_i |-> head_o[issue_idx_i])
  `PLC_ASSERT(a_issue_ready, issue_valid_i |-> ready_q[issue_idx_i] || set_ready_i[issue_idx_i])
  `PLC_ASSERT(a_ready_pending, (set_ready_i & ~pending_q) == '0)
  `PLC_ASSERT(a_tail_matches,
              issue_closes_id |-> busy_q[issue_id] && tail_q[issue_id] == issue_idx_i)
  `PLC_ASSERT(a_tail_last, alloc_link |-> !has_next_q[alloc_tail] && pending_q[alloc_tail])
  `PLC_ASSERT(a_behind_same_id,
              alloc_valid_i |-> alloc_behind_issue == (issue_closes_id && issue_id == alloc_id_i))
  `PLC_ASSERT(a_pick_eligible, pick_valid_o |-> eligible[pick_idx_o])
  `PLC_ASSERT(a_not_both, !(alloc_valid_i && issue_valid_i && alloc_idx_i == issue_idx_i))

endmodule
