// Directed controller tests

`include "fdsp_l1d_test_probe.svh"
`include "fdsp_l1d_test_review.svh"
`include "fdsp_l1d_test_corner.svh"
`include "fdsp_l1d_test_targets.svh"
`include "fdsp_l1d_test_reset.svh"
`include "fdsp_l1d_test_protocol.svh"
`include "fdsp_l1d_test_review2.svh"
`include "fdsp_l1d_test_review3.svh"
`include "fdsp_l1d_test_conflict.svh"

// Run a directed test by name, and say whether the name is one of them
task automatic run_directed_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "review_22": test_review_22();
    "review_23": test_review_23();
    "review_24": test_review_24();
    "review_25": test_review_25();
    "review_26": test_review_26();
    "review_27": test_review_27();
    "review_28": test_review_28();
    "review_29": test_review_29();
    "corner_same_bank": test_corner_same_bank();
    "corner_load_after_store": test_corner_load_after_store();
    "corner_miss_set_write": test_corner_miss_set_write();
    "corner_both_miss": test_corner_both_miss();
    "corner_replay": test_corner_replay();
    "corner_wbuf_full": test_corner_wbuf_full();
    "corner_store_then_load_miss": test_corner_store_then_load_miss();
    "corner_dirty_victim": test_corner_dirty_victim();
    "corner_errors": test_corner_errors();
    "corner_mpu_bounds": test_corner_mpu_bounds();
    "corner_fault_overflow": test_corner_fault_overflow();
    "corner_maint": test_corner_maint();
    "corner_size_change": test_corner_size_change();
    "corner_attr_clear": test_corner_attr_clear();
    "corner_held_miss_post": test_corner_held_miss_post();
    "targets_stream": test_targets_stream();
    "targets_conflict": test_targets_conflict();
    "targets_miss": test_targets_miss();
    "reset_first_cycle": test_reset_first_cycle();
    "reset_mid_miss": test_reset_mid_miss();
    "reset_mid_writeback": test_reset_mid_writeback();
    "reset_mid_maint": test_reset_mid_maint();
    "reset_traffic": test_reset_traffic();
    "protocol_replay": test_protocol_replay();
    "protocol_two_held": test_protocol_two_held();
    "protocol_queue": test_protocol_queue();
    default: begin
      run_review2_test(name, known);
      if (!known) run_review3_test(name, known);
    end
  endcase
endtask
