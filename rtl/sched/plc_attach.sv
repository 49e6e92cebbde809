// Reads attached to fetched lines

`include "plc_assert.svh"

module plc_attach
  import plc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Held requests from the tag pipeline
    input  logic      hold_valid_i,
    input  hold_req_t hold_req_i,
    output logic      hold_ready_o,

    // Requests passed on to the hold queue
    output logic      pass_valid_o,
    output hold_req_t pass_req_o,
    input  logic      pass_ready_i,

    // MSHR allocation hand-off
    input logic                     alloc_i,
    input logic        [MSHR_W-1:0] alloc_idx_i,
    // Only the super-block and the fetched lines are used
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_alloc_t              alloc_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ MSHRS-1:0] busy_i,

    // Far fills and the far read buffer
    input  logic                      fill_valid_i,
    input  far_fill_t                 fill_i,
    output logic                      pin_valid_o,
    output logic      [FRB_IDX_W-1:0] pin_idx_o,
    output logic                      unpin_valid_o,
    output logic      [FRB_IDX_W-1:0] unpin_idx_o,
    input  logic                      frb_busy_i,
    input  logic      [FRB_IDX_W-1:0] frb_busy_idx_i,
    output logic                      frb_rd_en_o,
    output logic      [FRB_IDX_W-1:0] frb_rd_idx_o,
    input  logic      [   DATA_W-1:0] frb_rd_data_i,

    // Response buffer
    input  logic                        rbuf_busy_i,
    output logic                        rbuf_wr_en_o,
    output logic       [RBUF_IDX_W-1:0] rbuf_wr_idx_o,
    output logic       [    DATA_W-1:0] rbuf_wr_data_o,
    output logic                        fail_valid_o,
    output fail_resp_t                  fail_o
);

  typedef struct packed {
    logic more;
    logic [RBUF_IDX_W-1:0] rbuf;
  } link_t;

  // Super-block and fetched lines of each MSHR
  logic [MSHRS-1:0][SB_ADDR_W-1:0] own_sb_q;
  line_vec_t [MSHRS-1:0] fetch_q;
  line_vec_t [MSHRS-1:0] shadow_q;

  // Find the lines that an older live MSHR of the super-block also fetches
  // Such a line was fetched for an evicted residency, and that far read can still fail. A
  // later read of the line must take that failure, and the older read may return after this
  // one, so only the demanded request of the new MSHR is answered from its own fill.
  logic [SB_ADDR_W-1:0] alloc_sb;
  line_vec_t older_fetch;

  assign alloc_sb = {alloc_op_i.tag, alloc_op_i.set};

  always_comb begin
    older_fetch = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (busy_i[m] && own_sb_q[m] == alloc_sb) older_fetch |= fetch_q[m];
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      own_sb_q[alloc_idx_i] <= alloc_sb;
      fetch_q[alloc_idx_i]  <= alloc_op_i.fetch;
      shadow_q[alloc_idx_i] <= alloc_op_i.fetch & older_fetch;
    end
  end

  // Per-line state of every MSHR
  line_vec_t [MSHRS-1:0] arrived_q;
  line_vec_t [MSHRS-1:0] write_seen_q;
  line_vec_t [MSHRS-1:0] listed_q;

  // Decide attach or pass
  // The demanded request of a decision names the MSHR allocated in the same cycle, so its
  // line state comes from the hand-off and starts clear. The per-MSHR line state is reduced
  // through one-hot selects, because the MSHR and line fields arrive late from the tag
  // pipeline and would otherwise each drive several thousand multiplexer inputs.
  logic [MSHR_W-1:0] mshr;
  logic [LINE_W-1:0] line;
  logic [MSHRS-1:0] mshr_hot;
  line_vec_t line_hot;
  logic [MSHRS-1:0] sb_match;
  logic [MSHRS-1:0] fetch_line;
  logic [MSHRS-1:0] arrived_line;
  logic [MSHRS-1:0] write_seen_line;
  logic [MSHRS-1:0] shadow_line;
  logic [MSHRS-1:0] listed_line;
  logic fresh;
  logic own_line;
  logic fetched;
  logic arrived;
  logic write_seen;
  logic shadowed;
  logic listed;
  logic attach;
  logic take;
  logic attach_take;

  assign mshr = hold_req_i.mshr;
  assign line = hold_req_i.line;
  assign mshr_hot = MSHRS'(1) << mshr;
  assign line_hot = line_vec_t'(1) << line;

  // Reduce every MSHR's state to the request's line
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      sb_match[m] = own_sb_q[m] == hold_req_i.sb;
      fetch_line[m] = |(fetch_q[m] & line_hot);
      arrived_line[m] = |(arrived_q[m] & line_hot);
      write_seen_line[m] = |(write_seen_q[m] & line_hot);
      shadow_line[m] = |(shadow_q[m] & line_hot);
      listed_line[m] = |(listed_q[m] & line_hot);
    end
  end

  assign fresh = alloc_i && alloc_idx_i == mshr;
  assign own_line = fresh ? alloc_sb == hold_req_i.sb : |(mshr_hot & sb_match);
  assign fetched = fresh ? |(alloc_op_i.fetch & line_hot) : |(mshr_hot & fetch_line);
  assign arrived = !fresh && (|(mshr_hot & arrived_line) ||
      (fill_valid_i && fill_i.mshr == mshr && fill_i.line == line));
  assign write_seen = !fresh && |(mshr_hot & write_seen_line);
  assign shadowed = !fresh && |(mshr_hot & shadow_line);
  assign listed = !fresh && |(mshr_hot & listed_line);

  assign attach = (fresh || |(mshr_hot & busy_i)) && !hold_req_i.req.write &&
      hold_req_i.req.buffer == NBUF_RBUF && !hold_req_i.failed && own_line && fetched &&
      !arrived && !write_seen && (hold_req_i.demand || !shadowed);

  assign hold_ready_o = pass_ready_i;
  assign pass_valid_o = hold_valid_i && !attach;
  assign pass_req_o = hold_req_i;
  assign take = hold_valid_i && hold_ready_o;
  assign attach_take = take && attach;

  // Detach a list when its line arrives
  // The list moves to its far read buffer entry, which stays pinned until the last read of
  // the list is answered, so the MSHR can retire and be reused meanwhile. The entry is
  // pinned in the fill cycle and opens one cycle later, once its tail has been read.
  logic detach;
  logic detach_q;
  logic [FRB_IDX_W-1:0] detach_frb_q;
  logic detach_error_q;

  assign detach = fill_valid_i && listed_q[fill_i.mshr][fill_i.line];
  assign pin_valid_o = detach;
  assign pin_idx_o = fill_i.frb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) detach_q <= 1'b0;
    else detach_q <= detach;
  end

  always_ff @(posedge clk_i) begin
    if (detach) begin
      detach_frb_q   <= fill_i.frb;
      detach_error_q <= fill_i.error;
    end
  end

  // Update line state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      write_seen_q <= '0;
      listed_q <= '0;
    end else begin
      if (alloc_i) begin
        arrived_q[alloc_idx_i] <= '0;
        write_seen_q[alloc_idx_i] <= '0;
        listed_q[alloc_idx_i] <= '0;
      end
      if (fill_valid_i) begin
        arrived_q[fill_i.mshr][fill_i.line] <= 1'b1;
        listed_q[fill_i.mshr][fill_i.line]  <= 1'b0;
      end
      if (take && hold_req_i.req.write) write_seen_q[mshr][line] <= 1'b1;
      if (attach_take) listed_q[mshr][line] <= 1'b1;
    end
  end

  // Keep the tail of each line's list
  // An attach and a fill can both read a tail in one cycle, so two copies take the same
  // writes. An attach reads its line in the cycle it writes it and gets the old tail.
  localparam int unsigned TAIL_ADDR_W = MSHR_W + LINE_W;

  logic [TAIL_ADDR_W-1:0] attach_tail_addr;
  logic [ RBUF_IDX_W-1:0] attach_tail;
  logic [ RBUF_IDX_W-1:0] fill_tail;

  assign attach_tail_addr = {mshr, line};

  plc_ram_1r1w #(
      .WIDTH(RBUF_IDX_W),
      .DEPTH(MSHRS * SB_LINES)
  ) u_attach_tail (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (attach_take),
      .wr_addr_i(attach_tail_addr),
      .wr_data_i(RBUF_IDX_W'(hold_req_i.req.index)),
      .rd_en_i  (attach_take),
      .rd_addr_i(attach_tail_addr),
      .rd_data_o(attach_tail)
  );

  plc_ram_1r1w #(
      .WIDTH(RBUF_IDX_W),
      .DEPTH(MSHRS * SB_LINES)
  ) u_fill_tail (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (attach_take),
      .wr_addr_i(attach_tail_addr),
      .wr_data_i(RBUF_IDX_W'(hold_req_i.req.index)),
      .rd_en_i  (detach),
      .rd_addr_i({fill_i.mshr, fill_i.line}),
      .rd_data_o(fill_tail)
  );

  // Link each attached read to the one before it on the line, once its old tail is read
  logic link_wr_q;
  logic [RBUF_IDX_W-1:0] link_wr_idx_q;
  logic link_more_q;
  logic link_rd;
  logic [RBUF_IDX_W-1:0] link_rd_idx;
  link_t link;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_wr_q <= 1'b0;
    else link_wr_q <= attach_take;
  end

  always_ff @(posedge clk_i) begin
    if (attach_take) begin
      link_wr_idx_q <= RBUF_IDX_W'(hold_req_i.req.index);
      link_more_q   <= listed;
    end
  end

  plc_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(RBUF_ENTRIES)
  ) u_link (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (link_wr_q),
      .wr_addr_i(link_wr_idx_q),
      .wr_data_i(link_t'{more: link_more_q, rbuf: attach_tail}),
      .rd_en_i  (link_rd),
      .rd_addr_i(link_rd_idx),
      .rd_data_o(link)
  );

  // Keep the lists of arrived lines by far read buffer entry
  logic [FRB_ENTRIES-1:0] ready_q;
  logic [FRB_ENTRIES-1:0] error_q;
  logic [FRB_ENTRIES-1:0][RBUF_IDX_W-1:0] next_q;

  // Choose one read to answer per cycle
  // A near fill read of a listed good line also serves the next read of its list, so that
  // read costs no far read buffer cycle. Otherwise the lists take turns from a rotating
  // pointer, and a good line waits for a cycle the near scheduler leaves the port free.
  // The turn is picked from registers only, to keep the near issue off the search.
  localparam int unsigned PICK_LEAVES = 2 ** (FRB_IDX_W + 1);

  logic copy_free;
  logic lock_valid_q;
  logic [FRB_IDX_W-1:0] lock_idx_q;
  logic [FRB_ENTRIES-1:0] open;
  logic [FRB_ENTRIES-1:0] upper_q;
  logic [FRB_ENTRIES-1:0] upper_d;
  logic opening;
  logic snoop;
  logic pick_valid;
  logic pick_go;
  logic [FRB_IDX_W-1:0] pick_idx;
  logic pick_error;
  logic [RBUF_IDX_W-1:0] pick_rbuf;
  logic serve;
  logic [FRB_IDX_W-1:0] serve_idx;
  logic [RBUF_IDX_W-1:0] serve_rbuf;
  logic serve_error;

  always_comb begin
    open = ready_q;
    if (lock_valid_q) open[lock_idx_q] = 1'b0;
  end

  // Search the entries at or above the pointer ahead of all entries, as one doubled vector.
  // A tree of multiplexers carries the index, error flag and list head of the first entry,
  // because a priority loop over 160 entries maps to a gate chain as long as the vector.
  logic [PICK_LEAVES-1:0] pick_found;
  logic [PICK_LEAVES-1:0][FRB_IDX_W-1:0] pick_leaf_idx;
  logic [PICK_LEAVES-1:0] pick_leaf_error;
  logic [PICK_LEAVES-1:0][RBUF_IDX_W-1:0] pick_leaf_rbuf;

  always_comb begin
    pick_found = '0;
    pick_leaf_idx = '0;
    pick_leaf_error = '0;
    pick_leaf_rbuf = '0;
    for (int f = 0; f < FRB_ENTRIES; f++) begin
      pick_found[f] = open[f] && upper_q[f];
      pick_found[FRB_ENTRIES+f] = open[f];
      pick_leaf_idx[f] = FRB_IDX_W'(f);
      pick_leaf_idx[FRB_ENTRIES+f] = FRB_IDX_W'(f);
      pick_leaf_error[f] = error_q[f];
      pick_leaf_error[FRB_ENTRIES+f] = error_q[f];
      pick_leaf_rbuf[f] = next_q[f];
      pick_leaf_rbuf[FRB_ENTRIES+f] = next_q[f];
    end
    for (int level = 0; level <= FRB_IDX_W; level++) begin
      for (int i = 0; i < (PICK_LEAVES >> (level + 1)); i++) begin
        pick_leaf_idx[i] = pick_found[2*i] ? pick_leaf_idx[2*i] : pick_leaf_idx[2*i+1];
        pick_leaf_error[i] = pick_found[2*i] ? pick_leaf_error[2*i] : pick_leaf_error[2*i+1];
        pick_leaf_rbuf[i] = pick_found[2*i] ? pick_leaf_rbuf[2*i] : pick_leaf_rbuf[2*i+1];
        pick_found[i] = pick_found[2*i] || pick_found[2*i+1];
      end
    end
  end

  assign pick_valid = pick_found[0];
  assign pick_idx   = pick_leaf_idx[0];
  assign pick_error = pick_leaf_error[0];
  assign pick_rbuf  = pick_leaf_rbuf[0];

  // Move the pointer past the picked entry, wrapping after the last one
  always_comb begin
    for (int f = 0; f < FRB_ENTRIES; f++) begin
      upper_d[f] = pick_idx == FRB_IDX_W'(FRB_ENTRIES - 1) || FRB_IDX_W'(f) > pick_idx;
    end
  end

  // Let the near fill read also serve an entry that opens this cycle
  assign opening = detach_q && frb_busy_idx_i == detach_frb_q;
  assign snoop = frb_busy_i && copy_free &&
      (opening ? !detach_error_q : open[frb_busy_idx_i] && !error_q[frb_busy_idx_i]);
  assign pick_go = pick_valid && (pick_error || (!frb_busy_i && copy_free));
  assign serve = snoop || pick_go;
  assign serve_idx = snoop ? frb_busy_idx_i : pick_idx;
  assign serve_rbuf = !snoop ? pick_rbuf : opening ? fill_tail : next_q[frb_busy_idx_i];
  assign serve_error = !snoop && pick_error;

  // Read the link of the served read, and advance its list in the next cycle
  assign link_rd = serve;
  assign link_rd_idx = serve_rbuf;
  assign unpin_valid_o = lock_valid_q && !link.more;
  assign unpin_idx_o = lock_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      error_q <= '0;
      lock_valid_q <= 1'b0;
      lock_idx_q <= '0;
      upper_q <= '1;
    end else begin
      lock_valid_q <= serve;
      if (serve) lock_idx_q <= serve_idx;
      if (pick_go && !snoop) upper_q <= upper_d;
      if (unpin_valid_o) ready_q[lock_idx_q] <= 1'b0;
      if (detach_q) begin
        ready_q[detach_frb_q] <= 1'b1;
        error_q[detach_frb_q] <= detach_error_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lock_valid_q && link.more) next_q[lock_idx_q] <= link.rbuf;
    if (detach_q) next_q[detach_frb_q] <= fill_tail;
  end

  // Answer a read of a failed line
  assign fail_valid_o = serve && serve_error;
  assign fail_o = '{write: 1'b0, index: BUF_IDX_W'(serve_rbuf)};

  // Copy a good line, reading the far read buffer unless the near scheduler reads it now
  // The enable and address are taken from the pick alone. A snoop needs the near scheduler
  // on the port, and then no pick reads it.
  assign frb_rd_en_o = pick_valid && !pick_error && !frb_busy_i && copy_free;
  assign frb_rd_idx_o = pick_idx;

  // Write the response buffer in a cycle the near scheduler leaves free
  // A copy that meets near R data waits in a register, and no new copy starts meanwhile.
  logic copy_pending_q;
  logic copy_held_q;
  logic [RBUF_IDX_W-1:0] copy_rbuf_q;
  logic [RBUF_IDX_W-1:0] held_rbuf_q;
  logic [DATA_W-1:0] held_data_q;
  logic copy_start;
  logic copy_wr;
  logic copy_hold;

  assign copy_free = !copy_held_q && (!copy_pending_q || !rbuf_busy_i);
  assign copy_start = serve && !serve_error;
  assign copy_wr = (copy_pending_q || copy_held_q) && !rbuf_busy_i;
  assign copy_hold = copy_pending_q && (copy_held_q || rbuf_busy_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pending_q <= 1'b0;
      copy_held_q <= 1'b0;
    end else begin
      copy_pending_q <= copy_start;
      if (copy_hold) copy_held_q <= 1'b1;
      else if (copy_wr) copy_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_start) copy_rbuf_q <= serve_rbuf;
    if (copy_hold) begin
      held_rbuf_q <= copy_rbuf_q;
      held_data_q <= frb_rd_data_i;
    end
  end

  assign rbuf_wr_en_o   = copy_wr;
  assign rbuf_wr_idx_o  = copy_held_q ? held_rbuf_q : copy_rbuf_q;
  assign rbuf_wr_data_o = copy_held_q ? held_data_q : frb_rd_data_i;

  // Checks
  `PLC_ASSERT(a_fill_fetched, fill_valid_i |-> fetch_q[fill_i.mshr][fill_i.line])
  `PLC_ASSERT(a_fill_once, fill_valid_i |-> !arrived_q[fill_i.mshr][fill_i.line])
  `PLC_ASSERT(a_detach_free, detach |-> !ready_q[fill_i.frb])
  `PLC_ASSERT(a_open_free, detach_q |-> !ready_q[detach_frb_q])
  `PLC_ASSERT(a_detach_apart, !(detach && detach_q && fill_i.frb == detach_frb_q))
  `PLC_ASSERT(a_alloc_unlisted, alloc_i |-> listed_q[alloc_idx_i] == '0)
  `PLC_ASSERT(a_attach_not_detach,
              !(attach_take && detach && fill_i.mshr == mshr && fill_i.line == line))
  `PLC_ASSERT(a_copy_kept, !(copy_pending_q && copy_held_q && rbuf_busy_i))
  `PLC_ASSERT(a_link_apart, !(link_wr_q && link_rd && link_rd_idx == link_wr_idx_q))
  `PLC_ASSERT(a_frb_port_free, frb_rd_en_o |-> !frb_busy_i)
  `PLC_ASSERT(a_rbuf_port_free, rbuf_wr_en_o |-> !rbuf_busy_i)
  `PLC_ASSERT(a_serve_ready, serve |-> ready_q[serve_idx] || snoop && opening)
  `PLC_ASSERT(a_serve_error, serve && !(snoop && opening) |-> serve_error == error_q[serve_idx])
  `PLC_ASSERT(a_frb_read, frb_rd_en_o == (serve && !serve_error && !snoop))
  `PLC_ASSERT(a_attach_rbuf, attach_take |-> 32'(hold_req_i.req.index) < RBUF_ENTRIES)
  `PLC_ASSERT(a_fresh_demand, hold_valid_i && fresh |-> hold_req_i.demand)

endmodule
