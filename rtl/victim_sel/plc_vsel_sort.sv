// Slot order of the residents

module plc_vsel_sort
  import plc_pkg::*;
#(
    localparam int unsigned NUM_W = $clog2(TAGS + 1),
    localparam int unsigned EXT   = 2 * TAGS
) (
    input  logic [ TAGS-1:0]             valid_i,
    input  logic [ TAGS-1:0][SLOT_W-1:0] start_i,
    input  logic [ TAGS-1:0][  SLOT_W:0] size_i,
    input  logic [ TAGS-1:0][RANK_W-1:0] rank_i,
    output logic [NUM_W-1:0]             count_o,
    output logic [ TAGS-1:0][ NUM_W-1:0] pos_o,
    // entry k is the resident at sorted position k modulo count
    output logic [  EXT-1:0][ WAY_W-1:0] way_o,
    output logic [  EXT-1:0][SLOT_W-1:0] start_o,
    output logic [  EXT-1:0][SLOT_W-1:0] end_o,
    output logic [  EXT-1:0][  SLOT_W:0] size_o,
    output logic [  EXT-1:0][RANK_W-1:0] rank_o
);

  // Count residents starting below each one
  always_comb begin
    count_o = '0;
    for (int i = 0; i < TAGS; i++) begin
      count_o  = count_o + NUM_W'(valid_i[i]);
      pos_o[i] = '0;
      for (int j = 0; j < TAGS; j++) begin
        if (valid_i[j] && start_i[j] < start_i[i]) pos_o[i] = pos_o[i] + 1'b1;
      end
    end
  end

  // Scatter into the doubled order
  always_comb begin
    way_o   = '0;
    start_o = '0;
    end_o   = '0;
    size_o  = '0;
    rank_o  = '0;
    for (int k = 0; k < EXT; k++) begin
      for (int i = 0; i < TAGS; i++) begin
        if (valid_i[i] && ((NUM_W + 1)'(pos_o[i]) == (NUM_W + 1)'(k) ||
                           (NUM_W + 1)'(pos_o[i]) + (NUM_W + 1)'(count_o) ==
                           (NUM_W + 1)'(k))) begin
          way_o[k]   = WAY_W'(i);
          start_o[k] = start_i[i];
          end_o[k]   = start_i[i] + size_i[i][SLOT_W-1:0];
          size_o[k]  = size_i[i];
          rank_o[k]  = rank_i[i];
        end
      end
    end
  end

endmodule
