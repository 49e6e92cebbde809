// Lowest set bit

module plc_find_first #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic [ENTRIES-1:0] vec_i,
    output logic               found_o,
    output logic [  IDX_W-1:0] index_o
);

  localparam int unsigned LEAVES = 2 ** IDX_W;

  // Reduce pairs level by level
  // A binary tree of index multiplexers keeps the depth at IDX_W levels, where a priority
  // loop over the vector maps to a gate chain as long as the vector.
  logic [LEAVES-1:0] found;
  logic [LEAVES-1:0][IDX_W-1:0] index;

  always_comb begin
    found = '0;
    found[ENTRIES-1:0] = vec_i;
    for (int i = 0; i < LEAVES; i++) index[i] = IDX_W'(i);
    for (int level = 0; level < IDX_W; level++) begin
      for (int i = 0; i < (LEAVES >> (level + 1)); i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
  end

  assign found_o = found[0];
  assign index_o = index[0];

endmodule
