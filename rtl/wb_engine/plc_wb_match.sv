// Victim record lookup

`include "plc_assert.svh"

module plc_wb_match
  import plc_pkg::*;
#(
    localparam int unsigned ENTRY_KEY_W = GROUP_W + WAY_W + LINE_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Query
    input logic                 query_valid_i,
    input logic [    TAG_W-1:0] query_tag_i,
    input logic [    SET_W-1:0] query_set_i,
    input logic [   LINE_W-1:0] query_line_i,
    input logic [   GROUPS-1:0] query_mask_i,

    // Victim records
    input logic      [GROUPS-1:0]                       live_i,
    input logic      [GROUPS-1:0][GROUPS-1:0]           older_i,
    input logic      [GROUPS-1:0][ SET_W-1:0]           set_i,
    input logic      [GROUPS-1:0][  TAGS-1:0][TAG_W-1:0] tag_i,
    input line_vec_t [GROUPS-1:0][  TAGS-1:0]           pending_i,

    // Write-back buffer entries
    input logic [WBB_ENTRIES-1:0][ENTRY_KEY_W-1:0] entry_key_i,
    input logic [WBB_ENTRIES-1:0]                  entry_open_i,

    // Result, two cycles after the query
    output logic                   valid_o,
    output logic                   found_o,
    output logic [    GROUP_W-1:0] group_o,
    output logic [      WAY_W-1:0] victim_o,
    output logic [     LINE_W-1:0] line_o,
    output logic                   hit_o,
    output logic [WBB_ENTRIES-1:0] hit_vec_o,
    output logic [  WBB_IDX_W-1:0] hit_idx_o
);

  // Match every record against the line
  line_vec_t line_bit;
  logic [GROUPS-1:0][TAGS-1:0] record_hit;
  logic [GROUPS-1:0] group_hit;
  logic [GROUPS-1:0][WAY_W-1:0] group_victim;
  logic victims_unique;

  assign line_bit = line_vec_t'(1) << query_line_i;

  always_comb begin
    victims_unique = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      group_victim[g] = '0;
      for (int t = 0; t < TAGS; t++) begin
        record_hit[g][t] = tag_i[g][t] == query_tag_i && (pending_i[g][t] & line_bit) != '0;
        if (record_hit[g][t]) group_victim[g] |= WAY_W'(t);
      end
      group_hit[g] = query_mask_i[g] && live_i[g] && set_i[g] == query_set_i && record_hit[g] != '0;
      if ((record_hit[g] & (record_hit[g] - 1'b1)) != '0) victims_unique = 1'b0;
    end
  end

  logic s1_valid_q;
  logic [GROUPS-1:0] s1_hit_q;
  logic [GROUPS-1:0][WAY_W-1:0] s1_victim_q;
  logic [LINE_W-1:0] s1_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= query_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (query_valid_i) begin
      s1_hit_q    <= group_hit;
      s1_victim_q <= group_victim;
      s1_line_q   <= query_line_i;
    end
  end

  // Keep the youngest matching group
  // A group that died since the match had written the line back, and so had every older one.
  logic [GROUPS-1:0] still_live;
  logic [GROUPS-1:0] youngest;
  logic [GROUP_W-1:0] youngest_group;

  assign still_live = s1_hit_q & live_i;

  always_comb begin
    youngest_group = '0;
    for (int g = 0; g < GROUPS; g++) begin
      youngest[g] = still_live[g];
      for (int h = 0; h < GROUPS; h++) begin
        if (still_live[h] && older_i[h][g]) youngest[g] = 1'b0;
      end
      if (youngest[g]) youngest_group |= GROUP_W'(g);
    end
  end

  logic s2_valid_q;
  logic s2_found_q;
  logic [GROUP_W-1:0] s2_group_q;
  logic [WAY_W-1:0] s2_victim_q;
  logic [LINE_W-1:0] s2_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_found_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_found_q <= s1_valid_q && still_live != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_group_q  <= youngest_group;
      s2_victim_q <= s1_victim_q[youngest_group];
      s2_line_q   <= s1_line_q;
    end
  end

  // Find the record's line in the write-back buffer
  logic [ENTRY_KEY_W-1:0] key;

  assign found_o = s2_valid_q && s2_found_q && live_i[s2_group_q];
  assign key = {s2_group_q, s2_victim_q, s2_line_q};

  always_comb begin
    hit_idx_o = '0;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      hit_vec_o[i] = found_o && entry_open_i[i] && entry_key_i[i] == key;
      if (hit_vec_o[i]) hit_idx_o |= WBB_IDX_W'(i);
    end
  end

  assign valid_o = s2_valid_q;
  assign hit_o = hit_vec_o != '0;
  assign group_o = s2_group_q;
  assign victim_o = s2_victim_q;
  assign line_o = s2_line_q;

  // Check uniqueness
  `PLC_ASSERT(a_one_victim, query_valid_i |-> victims_unique)
  `PLC_ASSERT(a_one_youngest, s1_valid_q |-> $onehot0(youngest))
  `PLC_ASSERT(a_one_entry, $onehot0(hit_vec_o))

endmodule
