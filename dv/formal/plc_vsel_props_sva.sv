// Victim selector property checker

module plc_vsel_props_sva
  import plc_pkg::*;
  import plc_vsel_props_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         vsel_valid_i,
    input vsel_req_t    vsel_req_i,
    input logic         vsel_valid_o,
    input vsel_result_t vsel_result_o
);

  int unsigned overlap_checks;
  int unsigned max_min_checks;
  int unsigned lru_checks;
  int unsigned failures = 0;

  logic max_min_case;
  logic lru_case;

  assign max_min_case = full_equal(vsel_req_i) && vsel_req_i.policy == POLICY_MAX_MIN;
  assign lru_case = full_equal(vsel_req_i) && vsel_req_i.policy == POLICY_LRU_EXPAND;

  // Count checked requests
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overlap_checks <= 0;
      max_min_checks <= 0;
      lru_checks <= 0;
    end else if (vsel_valid_i) begin
      overlap_checks <= overlap_checks + 1;
      if (max_min_case) begin
        max_min_checks <= max_min_checks + 1;
      end
      if (lru_case) begin
        lru_checks <= lru_checks + 1;
      end
    end
  end

  // Requests as the tag pipeline sends them
  m_layout :
  assume property (@(posedge clk_i) disable iff (!rst_ni) vsel_valid_i |-> layout_ok(vsel_req_i))
  else begin
    failures++;
    $display("ERROR: illegal request %p", vsel_req_i);
  end

  // Check slot non-overlap
  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vsel_valid_i |-> ##VSEL_LATENCY vsel_valid_o &&
                   placed_clear(
      $past(vsel_req_i, VSEL_LATENCY), vsel_result_o
  ) && (vsel_result_o.evict & ~$past(
      vsel_req_i.valid, VSEL_LATENCY
  )) == '0 && way_ok(
      $past(vsel_req_i, VSEL_LATENCY), vsel_result_o
  ))
  else begin
    failures++;
    $display("ERROR: placement overlaps: request %p result %p", $past(vsel_req_i, VSEL_LATENCY),
             vsel_result_o);
  end

  // Check MAX_MIN keeps the most recent residents
  a_max_min_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vsel_valid_i && max_min_case |-> ##VSEL_LATENCY vsel_valid_o &&
                   ranks_kept(
      $past(
          vsel_req_i, VSEL_LATENCY
      ),
      vsel_result_o,
      max_min_kept(
          longest_run($past(vsel_req_i, VSEL_LATENCY), slot_order($past(vsel_req_i, VSEL_LATENCY))))
  ))
  else begin
    failures++;
    $display("ERROR: MAX_MIN evicts a protected resident: request %p result %p",
             $past(vsel_req_i, VSEL_LATENCY), vsel_result_o);
  end

  // Check LRU_EXPAND keeps the most recent resident
  a_lru_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   vsel_valid_i && lru_case |-> ##VSEL_LATENCY vsel_valid_o &&
                   ranks_kept(
      $past(vsel_req_i, VSEL_LATENCY), vsel_result_o, count_t'(1)
  ))
  else begin
    failures++;
    $display("ERROR: LRU_EXPAND evicts rank 0: request %p result %p",
             $past(vsel_req_i, VSEL_LATENCY), vsel_result_o);
  end

endmodule
