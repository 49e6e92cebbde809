// Top-level tests

package tb_test_pkg;

  import plc_pkg::*;
  import tb_pkg::*;

  `include "tb_test_base.svh"
  `include "tb_traffic.svh"
  `include "tb_tests_basic.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_targets.svh"
  `include "tb_tests_errors.svh"
  `include "tb_tests_corner.svh"
  `include "tb_tests_periph.svh"
  `include "tb_tests_decide.svh"
  `include "tb_tests_overlap.svh"
  `include "tb_tests_stage4.svh"
  `include "tb_tests_stage4_order.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_model.svh"
  `include "tb_tests_inflight.svh"
  `include "tb_tests_pipe.svh"
  `include "tb_tests_attach.svh"
  `include "tb_tests_refetch.svh"
  `include "tb_tests_refetch_order.svh"
  `include "tb_tests_retime.svh"

  // Select a test by name
  function automatic tb_test create_test(string name, tb_env env);
    tb_test test;
    case (name)
      "cover_limits": begin
        tb_cover_limits_test t = new(name, env);
        test = t;
      end
      "smoke": begin
        tb_smoke_test t = new(name, env);
        test = t;
      end
      "hit_stream": begin
        tb_hit_stream_test t = new(name, env);
        test = t;
      end
      "miss_stream", "miss_stream_fp", "miss_stream_dirty": begin
        tb_miss_stream_test t = new(name, env);
        test = t;
      end
      "random": begin
        tb_random_test t = new(name, env);
        test = t;
      end
      "backpressure": begin
        tb_backpressure_test t = new(name, env);
        test = t;
      end
      "reset": begin
        tb_reset_test t = new(name, env);
        test = t;
      end
      "illegal": begin
        tb_illegal_test t = new(name, env);
        test = t;
      end
      "flush": begin
        tb_flush_test t = new(name, env);
        test = t;
      end
      "r1_two_ops_one_line": begin
        tb_r1_test t = new(name, env);
        test = t;
      end
      "r2_merge_flush": begin
        tb_r2_test t = new(name, env);
        test = t;
      end
      "r3_own_victim": begin
        tb_r3_test t = new(name, env);
        test = t;
      end
      "r4_two_records": begin
        tb_r4_test t = new(name, env);
        test = t;
      end
      "r5_flush_busy": begin
        tb_r5_test t = new(name, env);
        test = t;
      end
      "r11_raw": begin
        tb_r11_test t = new(name, env);
        test = t;
      end
      "c1_overtake": begin
        tb_c1_test t = new(name, env);
        test = t;
      end
      "c2_rready_low": begin
        tb_c2_test t = new(name, env);
        test = t;
      end
      "c3_frb_deadlock": begin
        tb_c3_test t = new(name, env);
        test = t;
      end
      "holes": begin
        tb_holes_test t = new(name, env);
        test = t;
      end
      "err_near_read": begin
        tb_err_near_read_test t = new(name, env);
        test = t;
      end
      "err_near_write": begin
        tb_err_near_write_test t = new(name, env);
        test = t;
      end
      "err_far_write": begin
        tb_err_far_write_test t = new(name, env);
        test = t;
      end
      "err_far_read": begin
        tb_err_far_read_test t = new(name, env);
        test = t;
      end
      "r6_evict_failed": begin
        tb_r6_evict_failed_test t = new(name, env);
        test = t;
      end
      "r6_refetch": begin
        tb_r6_refetch_test t = new(name, env);
        test = t;
      end
      "r6_evict_full_write": begin
        tb_r6_evict_full_write_test t = new(name, env);
        test = t;
      end
      "r6_refetch_dirty": begin
        tb_r6_refetch_dirty_test t = new(name, env);
        test = t;
      end
      "err_reset": begin
        tb_err_reset_test t = new(name, env);
        test = t;
      end
      "wrap_evict": begin
        tb_wrap_evict_test t = new(name, env);
        test = t;
      end
      "reloc_inflight": begin
        tb_reloc_inflight_test t = new(name, env);
        test = t;
      end
      "wbb_read", "forward_wbb": begin
        tb_wbb_read_test t = new(name, env);
        test = t;
      end
      "r1_held_both": begin
        tb_r1_held_test t = new(name, env);
        test = t;
      end
      "pending_merge": begin
        tb_pending_merge_test t = new(name, env);
        test = t;
      end
      "s6_full_write_failed_fill": begin
        tb_s6_test t = new(name, env);
        test = t;
      end
      "s5_error_mshrs_full": begin
        tb_s5_test t = new(name, env);
        test = t;
      end
      "bm_policies": begin
        tb_bm_policies_test t = new(name, env);
        test = t;
      end
      "m1_full_write_far_order": begin
        tb_m1_far_order_test t = new(name, env);
        test = t;
      end
      "pipe_lookup_same_cycle": begin
        tb_pipe_same_cycle_test t = new(name, env);
        test = t;
      end
      "pipe_retire_after_lookup": begin
        tb_pipe_retire_test t = new(name, env);
        test = t;
      end
      "pipe_s1_bypass": begin
        tb_pipe_bypass_test t = new(name, env);
        test = t;
      end
      "marker_traffic": begin
        tb_marker_traffic_test t = new(name, env);
        test = t;
      end
      "early_evict": begin
        tb_early_evict_test t = new(name, env);
        test = t;
      end
      "flush_traffic": begin
        tb_flush_traffic_test t = new(name, env);
        test = t;
      end
      "reset_kinds": begin
        tb_reset_kinds_test t = new(name, env);
        test = t;
      end
      "batching": begin
        tb_batching_test t = new(name, env);
        test = t;
      end
      "batching_rows": begin
        tb_batching_rows_test t = new(name, env);
        test = t;
      end
      "d1_update_slot": begin
        tb_d1_update_slot_test t = new(name, env);
        test = t;
      end
      "d4_stale_row": begin
        tb_d4_stale_row_test t = new(name, env);
        test = t;
      end
      "d5_policy_marker": begin
        tb_d5_policy_marker_test t = new(name, env);
        test = t;
      end
      "d3_full_write_failed": begin
        tb_d3_full_write_failed_test t = new(name, env);
        test = t;
      end
      "pipe_lookup_footprint", "pipe_lookup_resident": begin
        tb_pipe_neighbor_test t = new(name, env);
        test = t;
      end
      "placement_overlap": begin
        tb_placement_overlap_test t = new(name, env);
        test = t;
      end
      "bm_overlap": begin
        tb_bm_overlap_test t = new(name, env);
        test = t;
      end
      "maint_overlap": begin
        tb_maint_overlap_test t = new(name, env);
        test = t;
      end
      "decision_overlap": begin
        tb_decision_overlap_test t = new(name, env);
        test = t;
      end
      "m5_reuse": begin
        tb_m5_reuse_test t = new(name, env);
        test = t;
      end
      "dec_stage4": begin
        tb_dec_stage4_test t = new(name, env);
        test = t;
      end
      "dec_stage4_write": begin
        tb_dec_stage4_write_test t = new(name, env);
        test = t;
      end
      "bm_rate": begin
        tb_bm_rate_test t = new(name, env);
        test = t;
      end
      "attach_limit": begin
        tb_attach_limit_test t = new(name, env);
        test = t;
      end
      "pipe_attach_behind_block_miss": begin
        tb_pipe_attach_behind_test t = new(name, env);
        test = t;
      end
      "pipe_update_queue_attacher": begin
        tb_pipe_update_queue_test t = new(name, env);
        test = t;
      end
      "r6_refetch_partial_write": begin
        tb_r6_refetch_partial_test t = new(name, env);
        test = t;
      end
      "r6_refetch_hit_late", "r6_refetch_hit_early": begin
        tb_refetch_hit_test t = new(name, env);
        test = t;
      end
      "r6_refetch_partial_miss_late", "r6_refetch_partial_miss_early",
          "r6_refetch_partial_block_miss_late", "r6_refetch_partial_block_miss_early": begin
        tb_refetch_partial_miss_test t = new(name, env);
        test = t;
      end
      "r6_full_write_refetch": begin
        tb_full_write_refetch_test t = new(name, env);
        test = t;
      end
      "r6_refetch_overtake": begin
        tb_refetch_overtake_test t = new(name, env);
        test = t;
      end
      "two_placements": begin
        tb_two_placements_test t = new(name, env);
        test = t;
      end
      "placement_block_miss": begin
        tb_placement_block_miss_test t = new(name, env);
        test = t;
      end
      "handoff_full": begin
        tb_handoff_full_test t = new(name, env);
        test = t;
      end
      "threshold_older_placement": begin
        tb_threshold_older_test t = new(name, env);
        test = t;
      end
      "reset_inflight": begin
        tb_reset_inflight_test t = new(name, env);
        test = t;
      end
      "overlap_random": begin
        tb_overlap_random_test t = new(name, env);
        test = t;
      end
      "bm_stream": begin
        tb_bm_stream_test t = new(name, env);
        test = t;
      end
      "pipe_attach_limit_shared": begin
        tb_pipe_attach_limit_shared_test t = new(name, env);
        test = t;
      end
      "pipe_attacher_after_retire": begin
        tb_pipe_attacher_after_retire_test t = new(name, env);
        test = t;
      end
      "pipe_attacher_merged_at_handoff": begin
        tb_pipe_attacher_merged_test t = new(name, env);
        test = t;
      end
      "pipe_lookup_history_set": begin
        tb_pipe_lookup_history_test t = new(name, env);
        test = t;
      end
      "pipe_lookup_reserved_victim": begin
        tb_pipe_lookup_victim_test t = new(name, env);
        test = t;
      end
      "pipe_mshr_order": begin
        tb_pipe_mshr_order_test t = new(name, env);
        test = t;
      end
      "pipe_placement_after_s4": begin
        tb_pipe_placement_s4_test t = new(name, env);
        test = t;
      end
      "pipe_set_held_to_handoff": begin
        tb_pipe_set_held_test t = new(name, env);
        test = t;
      end
      "pipe_decision_update_reserved": begin
        tb_pipe_update_order_test t = new(name, env);
        test = t;
      end
      "near_stall_then_evict": begin
        tb_near_stall_evict_test t = new(name, env);
        test = t;
      end
      "held_at_finish": begin
        tb_held_at_finish_test t = new(name, env);
        test = t;
      end
      "fail_behind_hits": begin
        tb_fail_behind_hits_test t = new(name, env);
        test = t;
      end
      default: test = null;
    endcase
    return test;
  endfunction

endpackage
