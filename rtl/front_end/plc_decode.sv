// Index decoder

module plc_decode #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic               valid_i,
    input  logic [  IDX_W-1:0] index_i,
    output logic [ENTRIES-1:0] onehot_o
);

  localparam int unsigned LOW_W = IDX_W / 2;
  localparam int unsigned HIGH_W = IDX_W - LOW_W;

  // Decode each half, then combine
  // Splitting the index keeps the fanout of each index bit at the size of one half, which
  // matters where the index arrives late.
  logic [2**LOW_W-1:0] low;
  logic [2**HIGH_W-1:0] high;

  always_comb begin
    for (int i = 0; i < 2 ** LOW_W; i++) low[i] = index_i[LOW_W-1:0] == LOW_W'(i);
    for (int i = 0; i < 2 ** HIGH_W; i++) high[i] = valid_i && index_i[IDX_W-1:LOW_W] == HIGH_W'(i);
    for (int i = 0; i < ENTRIES; i++) onehot_o[i] = high[i>>LOW_W] && low[i%(2**LOW_W)];
  end

endmodule
