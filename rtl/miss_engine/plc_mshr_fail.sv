// Failed far reads and repair records

`include "plc_assert.svh"

module plc_mshr_fail
  import plc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   alloc_i,
    input  logic        [   MSHR_W-1:0]            alloc_idx_i,
    // Only the super-block and fetched lines of a new operation are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_alloc_t                            alloc_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    MSHRS-1:0]            live_i,
    input  logic        [    MSHRS-1:0][MSHRS-1:0] older_i,
    // Each unit reads only its own fields of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_alloc_t [    MSHRS-1:0]            op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // far read errors
    input  logic                                   fill_err_i,
    input  logic        [   MSHR_W-1:0]            fill_mshr_i,
    input  logic        [   LINE_W-1:0]            fill_line_i,
    // decision-time checks at stages 3 and 4
    input  cam_query_t                             s3_query_i,
    output logic                                   s3_failed_o,
    input  cam_query_t                             s4_query_i,
    output logic                                   s4_failed_o,
    input  logic                                   full_valid_i,
    input  cam_query_t                             full_i,
    // release-time check of a held request
    input  logic        [   MSHR_W-1:0]            rel_mshr_i,
    input  cam_query_t                             rel_i,
    input  logic                                   rel_demand_i,
    output logic                                   rel_failed_o,
    input  logic                                   rel_full_i,
    // retirement into a record
    input  logic        [    MSHRS-1:0]            retire_i,
    output logic        [    MSHRS-1:0]            block_o,
    // repair steps
    output logic                                   repair_valid_o,
    output repair_req_t                            repair_o,
    input  logic                                   repair_ready_i,
    input  logic                                   repair_done_i,
    input  logic        [   MSHR_W-1:0]            repair_done_idx_i,
    input  logic        [   MSHR_W-1:0]            repair_idx_i,
    output line_vec_t                              repair_drop_o,
    // failed lines that evictions must not write back
    input  logic                                   group_take_i,
    input  logic        [  GROUP_W-1:0]            group_idx_i,
    input  logic        [    SET_W-1:0]            group_set_i,
    input  logic        [     TAGS-1:0]            group_mask_i,
    input  logic        [     TAGS-1:0][TAG_W-1:0] group_tag_i,
    output line_vec_t   [     TAGS-1:0]            group_drop_o,
    output logic                                   late_drop_valid_o,
    output logic        [  GROUP_W-1:0]            late_drop_group_o,
    output logic        [SB_ADDR_W-1:0]            late_drop_sb_o,
    output logic        [   LINE_W-1:0]            late_drop_line_o
);

  // Failure state of live MSHRs. The fail vectors name the lines whose held requests are
  // answered SLVERR at release, for the own super-block and a relocated neighbour. The dfail
  // vector keeps the failed lines that no full write decided since the miss has replaced.
  line_vec_t [MSHRS-1:0] fail_q;
  line_vec_t [MSHRS-1:0] nb_fail_q;
  line_vec_t [MSHRS-1:0] dfail_q;
  line_vec_t [MSHRS-1:0] full_q;
  logic [MSHRS-1:0] failed_q;

  // Lines whose own far read failed. The demanded request of a miss is answered from this
  // alone, because a failure passed on from an older miss of the line hit an evicted
  // residency, and this miss fetches the line again.
  line_vec_t [MSHRS-1:0] own_fail_q;

  // Write-back drops. A failed line is dropped from evictions until a full write or a later
  // miss that fetches the line again gives it defined data. A refetched line still answers
  // SLVERR on hits, so these vectors are kept apart from dfail.
  line_vec_t [MSHRS-1:0] wfail_q;
  line_vec_t [MSHRS-1:0] fresh_q;

  // First victim group after the allocation that evicts the super-block, with the lines
  // that a full write or a refetch had defined when it was taken. A failure that arrives
  // later is dropped from that group only, because any later group of the super-block
  // evicts a residency that a younger decision filled.
  logic [MSHRS-1:0] evicted_q;
  logic [MSHRS-1:0][GROUP_W-1:0] evict_group_q;
  line_vec_t [MSHRS-1:0] evict_keep_q;

  // One repair record per MSHR index
  logic [MSHRS-1:0] rec_valid_q;
  logic [MSHRS-1:0] rec_sent_q;
  logic [MSHRS-1:0][SB_ADDR_W-1:0] rec_sb_q;
  line_vec_t [MSHRS-1:0] rec_dfail_q;
  line_vec_t [MSHRS-1:0] rec_wfail_q;

  // Super-blocks of the live operations
  logic [MSHRS-1:0][SB_ADDR_W-1:0] own_sb;
  logic [MSHRS-1:0][SB_ADDR_W-1:0] nb_sb;
  logic [MSHRS-1:0] nb_valid;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      own_sb[m]   = {op_i[m].tag, op_i[m].set};
      nb_sb[m]    = {op_i[m].nb_tag, op_i[m].set};
      nb_valid[m] = op_i[m].kind == OP_RELOCATE;
    end
  end

  function automatic logic decided_failed(
      input cam_query_t query, input logic [MSHRS-1:0] live,
      input logic [MSHRS-1:0][SB_ADDR_W-1:0] sb, input line_vec_t [MSHRS-1:0] dfail,
      input logic [MSHRS-1:0] rec_valid, input logic [MSHRS-1:0][SB_ADDR_W-1:0] rec_sb,
      input line_vec_t [MSHRS-1:0] rec_dfail);
    logic found;
    found = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (live[m] && sb[m] == query.sb && dfail[m][query.line]) found = 1'b1;
      if (rec_valid[m] && rec_sb[m] == query.sb && rec_dfail[m][query.line]) found = 1'b1;
    end
    return found;
  endfunction

  // Check decided requests against every failure not yet repaired
  assign s3_failed_o = decided_failed(
      s3_query_i, live_i, own_sb, dfail_q, rec_valid_q, rec_sb_q, rec_dfail_q
  );
  assign s4_failed_o = decided_failed(
      s4_query_i, live_i, own_sb, dfail_q, rec_valid_q, rec_sb_q, rec_dfail_q
  );

  // Check a released request against the MSHR that held it
  always_comb begin
    rel_failed_o = 1'b0;
    if (rel_demand_i) rel_failed_o = own_fail_q[rel_mshr_i][rel_i.line];
    else if (own_sb[rel_mshr_i] == rel_i.sb) rel_failed_o = fail_q[rel_mshr_i][rel_i.line];
    else if (nb_valid[rel_mshr_i] && nb_sb[rel_mshr_i] == rel_i.sb)
      rel_failed_o = nb_fail_q[rel_mshr_i][rel_i.line];
  end

  // Find the MSHRs whose failure of a released full write's line outlives the write
  // A full write ends only the failures of misses decided before it. An MSHR younger than
  // the one that held the write and fetching its line was allocated after the write, so its
  // own failure stays, in itself and in every younger MSHR it was passed to.
  logic [MSHRS-1:0] rel_later_fail;
  logic [MSHRS-1:0] rel_keep;

  always_comb begin
    for (int f = 0; f < MSHRS; f++) begin
      rel_later_fail[f] = live_i[f] && older_i[f][rel_mshr_i] && own_sb[f] == rel_i.sb &&
          own_fail_q[f][rel_i.line];
    end
    for (int m = 0; m < MSHRS; m++) begin
      rel_keep[m] = rel_later_fail[m] || (rel_later_fail & older_i[m]) != '0;
    end
  end

  assign block_o = failed_q & rec_valid_q;

  // Offer the lowest record that has not entered the acceptance order
  logic [ MSHRS-1:0] unsent;
  logic [MSHR_W-1:0] send_idx;

  assign unsent = rec_valid_q & ~rec_sent_q;

  always_comb begin
    send_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (unsent[m]) send_idx = MSHR_W'(m);
    end
  end

  assign repair_valid_o = |unsent;
  assign repair_o.tag = rec_sb_q[send_idx][SB_ADDR_W-1:SET_W];
  assign repair_o.set = rec_sb_q[send_idx][SET_W-1:0];
  assign repair_o.record = send_idx;
  assign repair_drop_o = rec_wfail_q[repair_idx_i];

  // Match every victim of a group against the live operations
  logic [TAGS-1:0][MSHRS-1:0] victim_own;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      for (int m = 0; m < MSHRS; m++) begin
        victim_own[t][m] = {group_tag_i[t], group_set_i} == own_sb[m];
      end
    end
  end

  // Look up the drops of every victim in a group
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      logic [SB_ADDR_W-1:0] victim_sb;
      victim_sb = {group_tag_i[t], group_set_i};
      group_drop_o[t] = '0;
      for (int m = 0; m < MSHRS; m++) begin
        if (live_i[m] && victim_own[t][m]) group_drop_o[t] |= wfail_q[m];
        if (rec_valid_q[m] && rec_sb_q[m] == victim_sb) group_drop_o[t] |= rec_wfail_q[m];
      end
    end
  end

  // Find the first eviction of each live operation
  logic [MSHRS-1:0] evict_now;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      evict_now[m] = 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        if (group_mask_i[t] && victim_own[t][m]) evict_now[m] = 1'b1;
      end
      evict_now[m] = evict_now[m] && group_take_i && live_i[m] && !evicted_q[m];
    end
  end

  // Pass on failures that arrive after the first eviction was taken
  logic late_drop;
  logic [GROUP_W-1:0] late_group;
  line_vec_t fill_keep;

  always_comb begin
    if (evicted_q[fill_mshr_i]) begin
      late_group = evict_group_q[fill_mshr_i];
      fill_keep  = evict_keep_q[fill_mshr_i];
    end else begin
      late_group = group_idx_i;
      fill_keep  = full_q[fill_mshr_i] | fresh_q[fill_mshr_i];
    end
  end

  assign late_drop = fill_err_i && (evicted_q[fill_mshr_i] || evict_now[fill_mshr_i]) &&
      !fill_keep[fill_line_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) late_drop_valid_o <= 1'b0;
    else late_drop_valid_o <= late_drop;
  end

  always_ff @(posedge clk_i) begin
    if (late_drop) begin
      late_drop_group_o <= late_group;
      late_drop_sb_o    <= own_sb[fill_mshr_i];
      late_drop_line_o  <= fill_line_i;
    end
  end

  // Update failure state
  line_vec_t fill_bit;
  line_vec_t full_bit;

  assign fill_bit = line_vec_t'(1) << fill_line_i;
  assign full_bit = line_vec_t'(1) << full_i.line;

  logic [SB_ADDR_W-1:0] alloc_sb;

  assign alloc_sb = {alloc_op_i.tag, alloc_op_i.set};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
      nb_fail_q <= '0;
      dfail_q <= '0;
      full_q <= '0;
      failed_q <= '0;
      own_fail_q <= '0;
      wfail_q <= '0;
      fresh_q <= '0;
      evicted_q <= '0;
      evict_group_q <= '0;
      evict_keep_q <= '0;
      rec_valid_q <= '0;
      rec_sent_q <= '0;
      rec_sb_q <= '0;
      rec_dfail_q <= '0;
      rec_wfail_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        line_vec_t fail_d;
        line_vec_t nb_fail_d;
        line_vec_t dfail_d;
        line_vec_t full_d;
        line_vec_t wfail_d;
        line_vec_t fresh_d;
        logic refetch;
        logic hit_own;
        logic hit_nb;
        fail_d = fail_q[m];
        nb_fail_d = nb_fail_q[m];
        dfail_d = dfail_q[m];
        full_d = full_q[m];
        wfail_d = wfail_q[m];
        fresh_d = fresh_q[m];

        // A younger miss that fetches lines of this super-block again defines them
        refetch = alloc_i && alloc_idx_i != MSHR_W'(m) && alloc_sb == own_sb[m];
        if (refetch && live_i[m]) begin
          fresh_d = fresh_d | alloc_op_i.fetch;
          wfail_d = wfail_d & ~alloc_op_i.fetch;
        end

        // End the failures that a released full write replaces for requests held after it
        // A failure arriving in the same cycle comes from a miss decided after the write, so
        // it is marked after the clear.
        hit_own = own_sb[m] == rel_i.sb;
        hit_nb  = nb_valid[m] && nb_sb[m] == rel_i.sb;
        if (rel_full_i && live_i[m] && (MSHR_W'(m) == rel_mshr_i || older_i[m][rel_mshr_i]) &&
            !rel_keep[m]) begin
          if (hit_own) fail_d[rel_i.line] = 1'b0;
          if (hit_nb) nb_fail_d[rel_i.line] = 1'b0;
        end

        // Mark the failed line here and in younger operations that move it
        if (fill_err_i && live_i[m] && (MSHR_W'(m) == fill_mshr_i || older_i[m][fill_mshr_i])) begin
          if (own_sb[m] == own_sb[fill_mshr_i]) fail_d = fail_d | fill_bit;
          if (nb_valid[m] && nb_sb[m] == own_sb[fill_mshr_i]) nb_fail_d = nb_fail_d | fill_bit;
          if (MSHR_W'(m) == fill_mshr_i) begin
            dfail_d = dfail_d | (fill_bit & ~full_d);
            wfail_d = wfail_d | (fill_bit & ~full_d & ~fresh_d);
          end
        end

        // A decided full write ends the failure for later decisions and the repair
        if (full_valid_i && live_i[m] && own_sb[m] == full_i.sb) begin
          full_d  = full_d | full_bit;
          dfail_d = dfail_d & ~full_bit;
          wfail_d = wfail_d & ~full_bit;
        end

        fail_q[m] <= fail_d;
        nb_fail_q[m] <= nb_fail_d;
        dfail_q[m] <= dfail_d;
        full_q[m] <= full_d;
        wfail_q[m] <= wfail_d;
        fresh_q[m] <= fresh_d;
        if (fill_err_i && MSHR_W'(m) == fill_mshr_i) begin
          failed_q[m]   <= 1'b1;
          own_fail_q[m] <= own_fail_q[m] | fill_bit;
        end

        // Snapshot the defined lines at the first eviction
        if (evict_now[m]) begin
          evicted_q[m] <= 1'b1;
          evict_group_q[m] <= group_idx_i;
          evict_keep_q[m] <= full_q[m] | fresh_q[m];
        end

        // Records
        begin
          line_vec_t rec_wfail_d;
          rec_wfail_d = rec_wfail_q[m];
          if (full_valid_i && rec_valid_q[m] && rec_sb_q[m] == full_i.sb) begin
            rec_dfail_q[m] <= rec_dfail_q[m] & ~full_bit;
            rec_wfail_d = rec_wfail_d & ~full_bit;
          end
          if (alloc_i && rec_valid_q[m] && rec_sb_q[m] == alloc_sb) begin
            rec_wfail_d = rec_wfail_d & ~alloc_op_i.fetch;
          end
          rec_wfail_q[m] <= rec_wfail_d;
        end
        if (retire_i[m] && failed_q[m]) begin
          rec_valid_q[m] <= 1'b1;
          rec_sent_q[m]  <= 1'b0;
          rec_sb_q[m]    <= own_sb[m];
          rec_dfail_q[m] <= dfail_d;
          rec_wfail_q[m] <= wfail_d;
        end

        if (alloc_i && alloc_idx_i == MSHR_W'(m)) begin
          fail_q[m] <= '0;
          nb_fail_q[m] <= '0;
          dfail_q[m] <= '0;
          full_q[m] <= '0;
          failed_q[m] <= 1'b0;
          own_fail_q[m] <= '0;
          wfail_q[m] <= '0;
          fresh_q[m] <= '0;
          evicted_q[m] <= 1'b0;
        end
      end
      if (repair_valid_o && repair_ready_i) rec_sent_q[send_idx] <= 1'b1;
      if (repair_done_i) rec_valid_q[repair_done_idx_i] <= 1'b0;
    end
  end

  // Check records and errors
  logic drops_failed;
  logic own_fetched;

  always_comb begin
    drops_failed = 1'b1;
    own_fetched  = 1'b1;
    for (int m = 0; m < MSHRS; m++) begin
      if ((wfail_q[m] & ~dfail_q[m]) != '0) drops_failed = 1'b0;
      if ((rec_wfail_q[m] & ~rec_dfail_q[m]) != '0) drops_failed = 1'b0;
      if (live_i[m] && (own_fail_q[m] & ~op_i[m].fetch) != '0) own_fetched = 1'b0;
    end
  end

  `PLC_ASSERT(a_fill_err_live, fill_err_i |-> live_i[fill_mshr_i])
  `PLC_ASSERT(a_record_free, (retire_i & failed_q & rec_valid_q) == '0)
  `PLC_ASSERT(a_drop_failed, drops_failed)
  `PLC_ASSERT(a_own_fail_fetched, own_fetched)
  // A full write leaves the hold queue only after the older reads of its line have returned
  logic older_fill_err;

  assign older_fill_err = fill_err_i && fill_line_i == rel_i.line &&
      own_sb[fill_mshr_i] == rel_i.sb &&
      (fill_mshr_i == rel_mshr_i || older_i[rel_mshr_i][fill_mshr_i]);

  `PLC_ASSERT(a_rel_after_older_fill, !(rel_full_i && older_fill_err))
  `PLC_ASSERT(a_done_sent,
              repair_done_i |-> rec_valid_q[repair_done_idx_i] && rec_sent_q[repair_done_idx_i])

endmodule
