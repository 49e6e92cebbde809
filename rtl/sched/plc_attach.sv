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
    input  logic                      frb_busy_i,
    output logic                      frb_rd_en_o,
    output logic      [FRB_IDX_W-1:0] frb_rd_idx_o,
    output logic                      frb_rd_last_o,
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

  typedef struct packed {
    logic [RBUF_IDX_W-1:0] tail;
    logic [FRB_IDX_W-1:0] frb;
    logic error;
  } list_t;

  // Super-block and fetched lines of each MSHR
  logic [MSHRS-1:0][SB_ADDR_W-1:0] own_sb_q;
  line_vec_t [MSHRS-1:0] fetch_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      own_sb_q[alloc_idx_i] <= {alloc_op_i.tag, alloc_op_i.set};
      fetch_q[alloc_idx_i]  <= alloc_op_i.fetch;
    end
  end

  // Per-line state of every MSHR
  line_vec_t [MSHRS-1:0] arrived_q;
  line_vec_t [MSHRS-1:0] write_seen_q;
  line_vec_t [MSHRS-1:0] listed_q;
  logic [MSHRS-1:0][SB_LINES-1:0][RBUF_IDX_W-1:0] tail_q;

  // Decide attach or pass
  // The demanded request of a decision names the MSHR allocated in the same cycle, so its
  // line state comes from the hand-off and starts clear.
  logic [MSHR_W-1:0] mshr;
  logic [LINE_W-1:0] line;
  logic fresh;
  logic own_line;
  logic fetched;
  logic arrived;
  logic write_seen;
  logic attach;
  logic take;
  logic attach_take;

  assign mshr = hold_req_i.mshr;
  assign line = hold_req_i.line;
  assign fresh = alloc_i && alloc_idx_i == mshr;
  assign own_line = fresh ? {alloc_op_i.tag, alloc_op_i.set} == hold_req_i.sb
                          : own_sb_q[mshr] == hold_req_i.sb;
  assign fetched = fresh ? alloc_op_i.fetch[line] : fetch_q[mshr][line];
  assign arrived = !fresh &&
      (arrived_q[mshr][line] || (fill_valid_i && fill_i.mshr == mshr && fill_i.line == line));
  assign write_seen = !fresh && write_seen_q[mshr][line];

  assign attach = (fresh || busy_i[mshr]) && !hold_req_i.req.write &&
      hold_req_i.req.buffer == NBUF_RBUF && !hold_req_i.failed && own_line && fetched &&
      !arrived && !write_seen;

  assign hold_ready_o = pass_ready_i;
  assign pass_valid_o = hold_valid_i && !attach;
  assign pass_req_o = hold_req_i;
  assign take = hold_valid_i && hold_ready_o;
  assign attach_take = take && attach;

  // Detach a list when its line arrives
  logic  detach;
  list_t detach_list;

  assign detach = fill_valid_i && listed_q[fill_i.mshr][fill_i.line];
  assign detach_list = '{
          tail: tail_q[fill_i.mshr][fill_i.line],
          frb: fill_i.frb,
          error: fill_i.error
      };
  assign pin_valid_o = detach && !fill_i.error;
  assign pin_idx_o = fill_i.frb;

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

  always_ff @(posedge clk_i) begin
    if (attach_take) tail_q[mshr][line] <= RBUF_IDX_W'(hold_req_i.req.index);
  end

  // Link each attached read to the one before it on the line
  logic link_rd;
  logic [RBUF_IDX_W-1:0] link_rd_idx;
  link_t link;

  plc_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(RBUF_ENTRIES)
  ) u_link (
      .clk_i    (clk_i),
      .wr_en_i  (attach_take),
      .wr_addr_i(RBUF_IDX_W'(hold_req_i.req.index)),
      .wr_data_i(link_t'{more: !fresh && listed_q[mshr][line], rbuf: tail_q[mshr][line]}),
      .rd_en_i  (link_rd),
      .rd_addr_i(link_rd_idx),
      .rd_data_o(link)
  );

  // Queue detached lists
  // Every queued list holds at least one response buffer entry, so the queue never
  // overflows at RBUF_ENTRIES.
  logic [RBUF_IDX_W-1:0] queue_wr_q;
  logic [RBUF_IDX_W-1:0] queue_rd_q;
  logic [RBUF_IDX_W:0] queue_count_q;
  logic front_valid_q;
  logic front_take;
  logic queue_rd;
  list_t front;

  assign queue_rd = queue_count_q != '0 && (!front_valid_q || front_take);

  plc_ram_1r1w #(
      .WIDTH($bits(list_t)),
      .DEPTH(RBUF_ENTRIES)
  ) u_lists (
      .clk_i    (clk_i),
      .wr_en_i  (detach),
      .wr_addr_i(queue_wr_q),
      .wr_data_i(detach_list),
      .rd_en_i  (queue_rd),
      .rd_addr_i(queue_rd_q),
      .rd_data_o(front)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
      front_valid_q <= 1'b0;
    end else begin
      if (detach) queue_wr_q <= queue_wr_q + RBUF_IDX_W'(1);
      if (queue_rd) queue_rd_q <= queue_rd_q + RBUF_IDX_W'(1);
      queue_count_q <= queue_count_q + (RBUF_IDX_W + 1)'(detach) - (RBUF_IDX_W + 1)'(queue_rd);
      if (queue_rd) front_valid_q <= 1'b1;
      else if (front_take) front_valid_q <= 1'b0;
    end
  end

  // Walk the current list, one read per cycle
  // The link of the current read is read from the RAM as the read is loaded, and the RAM
  // output holds it while the walk waits for a port.
  logic cur_valid_q;
  logic [RBUF_IDX_W-1:0] cur_rbuf_q;
  logic [FRB_IDX_W-1:0] cur_frb_q;
  logic cur_error_q;
  logic copy_pending_q;
  logic copy_held_q;
  logic copy_free;
  logic step;
  logic last;
  logic load;
  logic [RBUF_IDX_W-1:0] load_rbuf;

  // Read the FRB only when the data can reach the response buffer or the holding register
  assign copy_free = !frb_busy_i && !copy_held_q && (!copy_pending_q || !rbuf_busy_i);
  assign step = cur_valid_q && (cur_error_q || copy_free);
  assign last = !link.more;
  assign front_take = front_valid_q && (!cur_valid_q || (step && last));
  assign load = (step && !last) || front_take;
  assign load_rbuf = front_take ? front.tail : link.rbuf;
  assign link_rd = load;
  assign link_rd_idx = load_rbuf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
    end else if (step) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) cur_rbuf_q <= load_rbuf;
    if (front_take) begin
      cur_frb_q   <= front.frb;
      cur_error_q <= front.error;
    end
  end

  // Answer a read of a failed line
  assign fail_valid_o = step && cur_error_q;
  assign fail_o = '{write: 1'b0, index: BUF_IDX_W'(cur_rbuf_q)};

  // Copy a line from the FRB
  assign frb_rd_en_o = step && !cur_error_q;
  assign frb_rd_idx_o = cur_frb_q;
  assign frb_rd_last_o = last;

  // Write the response buffer in a cycle the near scheduler leaves free
  logic [RBUF_IDX_W-1:0] copy_rbuf_q;
  logic [RBUF_IDX_W-1:0] held_rbuf_q;
  logic [DATA_W-1:0] held_data_q;
  logic copy_wr;
  logic copy_hold;

  assign copy_wr   = (copy_pending_q || copy_held_q) && !rbuf_busy_i;
  assign copy_hold = copy_pending_q && (copy_held_q || rbuf_busy_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pending_q <= 1'b0;
      copy_held_q <= 1'b0;
    end else begin
      copy_pending_q <= frb_rd_en_o;
      if (copy_hold) copy_held_q <= 1'b1;
      else if (copy_wr) copy_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frb_rd_en_o) copy_rbuf_q <= cur_rbuf_q;
    if (copy_hold) begin
      held_rbuf_q <= copy_rbuf_q;
      held_data_q <= frb_rd_data_i;
    end
  end

  assign rbuf_wr_en_o   = copy_wr;
  assign rbuf_wr_idx_o  = copy_held_q ? held_rbuf_q : copy_rbuf_q;
  assign rbuf_wr_data_o = copy_held_q ? held_data_q : frb_rd_data_i;

  // Checks
  `PLC_ASSERT(a_queue_bound, 32'(queue_count_q) <= RBUF_ENTRIES)
  `PLC_ASSERT(a_queue_no_overflow, !(detach && 32'(queue_count_q) == RBUF_ENTRIES && !queue_rd))
  `PLC_ASSERT(a_fill_fetched, fill_valid_i |-> fetch_q[fill_i.mshr][fill_i.line])
  `PLC_ASSERT(a_fill_once, fill_valid_i |-> !arrived_q[fill_i.mshr][fill_i.line])
  `PLC_ASSERT(a_alloc_unlisted, alloc_i |-> listed_q[alloc_idx_i] == '0)
  `PLC_ASSERT(a_attach_not_detach,
              !(attach_take && detach && fill_i.mshr == mshr && fill_i.line == line))
  `PLC_ASSERT(a_copy_kept, !(copy_pending_q && copy_held_q && rbuf_busy_i))
  `PLC_ASSERT(a_link_apart,
              !(attach_take && link_rd && link_rd_idx == RBUF_IDX_W'(hold_req_i.req.index)))
  `PLC_ASSERT(a_frb_port_free, frb_rd_en_o |-> !frb_busy_i)
  `PLC_ASSERT(a_rbuf_port_free, rbuf_wr_en_o |-> !rbuf_busy_i)
  `PLC_ASSERT(a_attach_rbuf, attach_take |-> 32'(hold_req_i.req.index) < RBUF_ENTRIES)

endmodule
