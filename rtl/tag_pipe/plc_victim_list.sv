// Victim listing

module plc_victim_list
  import plc_pkg::*;
#(
    localparam int unsigned SUM_W = 11
) (
    // The valid bits, levels and ranks of the set are never read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_set_t                               set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  TAGS-1:0]              evict_i,
    input  logic         [  TAGS-1:0][   TAGS-1:0] before_i,
    input  logic         [  TAGS-1:0][COUNT_W-1:0] size_i,
    input  line_vec_t    [  TAGS-1:0]              repair_mask_i,
    output logic         [  TAGS-1:0]              listed_o,
    output logic         [  TAGS-1:0][  TAG_W-1:0] listed_tag_o,
    output logic         [  TAGS-1:0][ SLOT_W-1:0] listed_start_o,
    output pred_update_t [  TAGS-1:0]              listed_update_o,
    output logic         [ SUM_W-1:0]              used_sum_o,
    output logic         [ SUM_W-1:0]              unused_sum_o,
    output logic         [SLOT_W+1:0]              freed_sum_o,
    output victim_t      [  TAGS-1:0]              victim_o
);

  logic [TAGS-1:0][WAY_W-1:0] order_pos;

  // Count the victims starting below each way
  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      order_pos[i] = '0;
      for (int j = 0; j < TAGS; j++) begin
        if (evict_i[j] && before_i[i][j]) order_pos[i] = order_pos[i] + 1'b1;
      end
    end
  end

  // List victims by start and sum their lines
  always_comb begin
    listed_o = '0;
    listed_tag_o = '0;
    listed_start_o = '0;
    listed_update_o = '0;
    used_sum_o = '0;
    unused_sum_o = '0;
    freed_sum_o = '0;
    for (int i = 0; i < TAGS; i++) begin
      if (evict_i[i]) begin
        listed_o[order_pos[i]] = 1'b1;
        listed_tag_o[order_pos[i]] = set_i.way[i].tag;
        listed_start_o[order_pos[i]] = set_i.way[i].start;
        listed_update_o[order_pos[i]].key = set_i.way[i].key;
        listed_update_o[order_pos[i]].used = used_of(set_i.way[i].state);
        used_sum_o = used_sum_o + SUM_W'(count_of(used_of(set_i.way[i].state)));
        unused_sum_o = unused_sum_o + SUM_W'(size_i[i]) -
            SUM_W'(count_of(used_of(set_i.way[i].state)));
        freed_sum_o = freed_sum_o + (SLOT_W + 2)'(size_i[i]);
      end
    end
  end

  // Describe every way for the victim group
  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      victim_o[i].tag = set_i.way[i].tag;
      victim_o[i].start = set_i.way[i].start;
      victim_o[i].present = present_of(set_i.way[i].state);
      victim_o[i].dirty = dirty_of(set_i.way[i].state) & ~repair_mask_i[i];
    end
  end

endmodule
