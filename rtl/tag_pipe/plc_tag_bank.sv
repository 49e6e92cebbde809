// Tag bank with write buffer

`include "plc_assert.svh"

module plc_tag_bank
  import plc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned INDEX_W = $clog2(BANK_SETS)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // reset walk
    input  logic                                init_en_i,
    input  logic     [INDEX_W-1:0]              init_index_i,
    // S1 read, data in the next cycle
    input  logic                                rd_en_i,
    input  logic     [INDEX_W-1:0]              rd_index_i,
    output tag_set_t                            rd_data_o,
    // finalized set from S3
    input  logic                                wr_en_i,
    input  logic     [INDEX_W-1:0]              wr_index_i,
    input  tag_set_t                            wr_data_i,
    // forwarding to S2
    input  logic     [INDEX_W-1:0]              fwd_index_i,
    output logic                                fwd_hit_o,
    output tag_set_t                            fwd_data_o,
    // writes that can reach the bank in this cycle
    input  logic     [        1:0]              writer_valid_i,
    input  logic     [        1:0][INDEX_W-1:0] writer_index_i,
    output logic                                busy_o
);

  localparam int unsigned SLOT_IDX_W = $clog2(DEPTH);

  logic     [          DEPTH-1:0]              valid_q;
  logic     [          DEPTH-1:0][INDEX_W-1:0] index_q;
  tag_set_t [          DEPTH-1:0]              data_q;

  logic     [          DEPTH-1:0]              wr_match;
  logic     [          DEPTH-1:0]              fwd_match;
  logic                                        wr_merge;
  logic     [     SLOT_IDX_W-1:0]              free_slot;
  logic                                        free_found;
  logic     [     SLOT_IDX_W-1:0]              drain_slot;
  logic                                        drain_en;
  logic                                        direct;
  logic     [$clog2(DEPTH+1)-1:0]              count;

  logic                                        ram_en;
  logic                                        ram_we;
  logic     [        INDEX_W-1:0]              ram_addr;
  tag_set_t                                    ram_wdata;

  // Count the writers that would take a new slot. A write to a set that is already
  // buffered merges into its slot, so a run of hits to one set is never refused.
  logic     [                1:0]              new_writers;

  always_comb begin
    new_writers = '0;
    for (int w = 0; w < 2; w++) begin
      logic buffered;
      buffered = 1'b0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (valid_q[slot] && index_q[slot] == writer_index_i[w]) buffered = 1'b1;
      end
      if (writer_valid_i[w] && !buffered) new_writers = new_writers + 1'b1;
    end
  end

  // Match buffered sets
  always_comb begin
    wr_match   = '0;
    fwd_match  = '0;
    fwd_data_o = '0;
    count      = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      wr_match[slot]  = valid_q[slot] && (index_q[slot] == wr_index_i);
      fwd_match[slot] = valid_q[slot] && (index_q[slot] == fwd_index_i);
      if (fwd_match[slot]) fwd_data_o = data_q[slot];
      count = count + valid_q[slot];
    end
  end

  // Write straight into the array when the port is free, so only a write that meets a read
  // of its bank is buffered. A read is refused when such a write could find the buffer full,
  // and always while the buffer is full, so that it drains.
  assign wr_merge  = |wr_match;
  assign fwd_hit_o = |fwd_match;
  assign direct    = wr_en_i && !wr_merge && !rd_en_i && !init_en_i;
  assign busy_o    = 32'(count) + 32'(new_writers) + 1 > DEPTH;

  // Pick free and drain slots
  always_comb begin
    free_slot  = '0;
    free_found = 1'b0;
    drain_slot = '0;
    drain_en   = 1'b0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        free_slot  = SLOT_IDX_W'(slot);
        free_found = 1'b1;
      end
      if (valid_q[slot]) begin
        drain_slot = SLOT_IDX_W'(slot);
        drain_en   = !rd_en_i && !init_en_i && !direct;
      end
    end
  end

  // Insert, merge and drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (drain_en) valid_q[drain_slot] <= 1'b0;
      if (wr_en_i && !direct) begin
        for (int slot = 0; slot < DEPTH; slot++) begin
          if (wr_match[slot]) valid_q[slot] <= 1'b1;
        end
        if (!wr_merge) valid_q[free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en_i && !direct) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (wr_match[slot]) data_q[slot] <= wr_data_i;
      end
      if (!wr_merge) begin
        index_q[free_slot] <= wr_index_i;
        data_q[free_slot]  <= wr_data_i;
      end
    end
  end

  // Share the port
  always_comb begin
    ram_en    = init_en_i || rd_en_i || drain_en || direct;
    ram_we    = init_en_i || (!rd_en_i && (drain_en || direct));
    ram_addr  = rd_index_i;
    ram_wdata = data_q[drain_slot];
    if (init_en_i) begin
      ram_addr  = init_index_i;
      ram_wdata = '0;
    end else if (direct) begin
      ram_addr  = wr_index_i;
      ram_wdata = wr_data_i;
    end else if (!rd_en_i) begin
      ram_addr = index_q[drain_slot];
    end
  end

  plc_ram_1p #(
      .WIDTH(TAG_SET_W),
      .DEPTH(BANK_SETS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rd_data_o)
  );

  `PLC_ASSERT(a_no_overflow, wr_en_i && !direct |-> wr_merge || free_found)
  `PLC_ASSERT(a_unique_index, $onehot0(wr_match) && $onehot0(fwd_match))
  `PLC_ASSERT(a_no_read_in_init, init_en_i |-> !rd_en_i && !wr_en_i)

endmodule
