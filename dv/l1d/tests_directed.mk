# Directed controller tests, in the format of dv/tests.mk

# Design review cases
TESTS += l1d_review_22
TOP_l1d_review_22 = fdsp_l1d_tb
FILES_l1d_review_22 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_22 = 1
ARGS_l1d_review_22 = +TEST=review_22

TESTS += l1d_review_23
TOP_l1d_review_23 = fdsp_l1d_tb
FILES_l1d_review_23 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_23 = 1
ARGS_l1d_review_23 = +TEST=review_23

TESTS += l1d_review_24
TOP_l1d_review_24 = fdsp_l1d_tb
FILES_l1d_review_24 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_24 = 1
ARGS_l1d_review_24 = +TEST=review_24

TESTS += l1d_review_25
TOP_l1d_review_25 = fdsp_l1d_tb
FILES_l1d_review_25 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_25 = 1
ARGS_l1d_review_25 = +TEST=review_25

TESTS += l1d_review_26
TOP_l1d_review_26 = fdsp_l1d_tb
FILES_l1d_review_26 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_26 = 1
ARGS_l1d_review_26 = +TEST=review_26

TESTS += l1d_review_27
TOP_l1d_review_27 = fdsp_l1d_tb
FILES_l1d_review_27 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_27 = 1
ARGS_l1d_review_27 = +TEST=review_27

TESTS += l1d_review_28
TOP_l1d_review_28 = fdsp_l1d_tb
FILES_l1d_review_28 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_28 = 1
ARGS_l1d_review_28 = +TEST=review_28

TESTS += l1d_review_29
TOP_l1d_review_29 = fdsp_l1d_tb
FILES_l1d_review_29 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review_29 = 1
ARGS_l1d_review_29 = +TEST=review_29

# Corner cases
TESTS += l1d_corner_same_bank
TOP_l1d_corner_same_bank = fdsp_l1d_tb
FILES_l1d_corner_same_bank = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_same_bank = 1
ARGS_l1d_corner_same_bank = +TEST=corner_same_bank

TESTS += l1d_corner_load_after_store
TOP_l1d_corner_load_after_store = fdsp_l1d_tb
FILES_l1d_corner_load_after_store = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_load_after_store = 1
ARGS_l1d_corner_load_after_store = +TEST=corner_load_after_store

TESTS += l1d_corner_miss_set_write
TOP_l1d_corner_miss_set_write = fdsp_l1d_tb
FILES_l1d_corner_miss_set_write = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_miss_set_write = 1
ARGS_l1d_corner_miss_set_write = +TEST=corner_miss_set_write

TESTS += l1d_corner_both_miss
TOP_l1d_corner_both_miss = fdsp_l1d_tb
FILES_l1d_corner_both_miss = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_both_miss = 1
ARGS_l1d_corner_both_miss = +TEST=corner_both_miss

TESTS += l1d_corner_replay
TOP_l1d_corner_replay = fdsp_l1d_tb
FILES_l1d_corner_replay = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_replay = 1
ARGS_l1d_corner_replay = +TEST=corner_replay

TESTS += l1d_corner_wbuf_full
TOP_l1d_corner_wbuf_full = fdsp_l1d_tb
FILES_l1d_corner_wbuf_full = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_wbuf_full = 1
ARGS_l1d_corner_wbuf_full = +TEST=corner_wbuf_full

TESTS += l1d_corner_store_then_load_miss
TOP_l1d_corner_store_then_load_miss = fdsp_l1d_tb
FILES_l1d_corner_store_then_load_miss = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_store_then_load_miss = 1
ARGS_l1d_corner_store_then_load_miss = +TEST=corner_store_then_load_miss

TESTS += l1d_corner_dirty_victim
TOP_l1d_corner_dirty_victim = fdsp_l1d_tb
FILES_l1d_corner_dirty_victim = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_dirty_victim = 1
ARGS_l1d_corner_dirty_victim = +TEST=corner_dirty_victim

TESTS += l1d_corner_errors
TOP_l1d_corner_errors = fdsp_l1d_tb
FILES_l1d_corner_errors = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_errors = 1
ARGS_l1d_corner_errors = +TEST=corner_errors

TESTS += l1d_corner_mpu_bounds
TOP_l1d_corner_mpu_bounds = fdsp_l1d_tb
FILES_l1d_corner_mpu_bounds = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_mpu_bounds = 1
ARGS_l1d_corner_mpu_bounds = +TEST=corner_mpu_bounds

TESTS += l1d_corner_fault_overflow
TOP_l1d_corner_fault_overflow = fdsp_l1d_tb
FILES_l1d_corner_fault_overflow = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_fault_overflow = 1
ARGS_l1d_corner_fault_overflow = +TEST=corner_fault_overflow

TESTS += l1d_corner_maint
TOP_l1d_corner_maint = fdsp_l1d_tb
FILES_l1d_corner_maint = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_maint = 1
ARGS_l1d_corner_maint = +TEST=corner_maint

TESTS += l1d_corner_size_change
TOP_l1d_corner_size_change = fdsp_l1d_tb
FILES_l1d_corner_size_change = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_size_change = 1
ARGS_l1d_corner_size_change = +TEST=corner_size_change

TESTS += l1d_corner_attr_clear
TOP_l1d_corner_attr_clear = fdsp_l1d_tb
FILES_l1d_corner_attr_clear = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_attr_clear = 1
ARGS_l1d_corner_attr_clear = +TEST=corner_attr_clear

TESTS += l1d_corner_held_miss_post
TOP_l1d_corner_held_miss_post = fdsp_l1d_tb
FILES_l1d_corner_held_miss_post = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_corner_held_miss_post = 1
ARGS_l1d_corner_held_miss_post = +TEST=corner_held_miss_post

# Throughput and miss penalty targets
TESTS += l1d_targets_stream
TOP_l1d_targets_stream = fdsp_l1d_tb
FILES_l1d_targets_stream = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_targets_stream = 1
ARGS_l1d_targets_stream = +TEST=targets_stream

TESTS += l1d_targets_conflict
TOP_l1d_targets_conflict = fdsp_l1d_tb
FILES_l1d_targets_conflict = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_targets_conflict = 1
ARGS_l1d_targets_conflict = +TEST=targets_conflict

TESTS += l1d_targets_miss
TOP_l1d_targets_miss = fdsp_l1d_tb
FILES_l1d_targets_miss = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_targets_miss = 1
ARGS_l1d_targets_miss = +TEST=targets_miss

# Reset cases
TESTS += l1d_reset_first_cycle
TOP_l1d_reset_first_cycle = fdsp_l1d_tb
FILES_l1d_reset_first_cycle = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_reset_first_cycle = 1
ARGS_l1d_reset_first_cycle = +TEST=reset_first_cycle

TESTS += l1d_reset_mid_miss
TOP_l1d_reset_mid_miss = fdsp_l1d_tb
FILES_l1d_reset_mid_miss = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_reset_mid_miss = 1
ARGS_l1d_reset_mid_miss = +TEST=reset_mid_miss

TESTS += l1d_reset_mid_writeback
TOP_l1d_reset_mid_writeback = fdsp_l1d_tb
FILES_l1d_reset_mid_writeback = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_reset_mid_writeback = 1
ARGS_l1d_reset_mid_writeback = +TEST=reset_mid_writeback

TESTS += l1d_reset_mid_maint
TOP_l1d_reset_mid_maint = fdsp_l1d_tb
FILES_l1d_reset_mid_maint = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_reset_mid_maint = 1
ARGS_l1d_reset_mid_maint = +TEST=reset_mid_maint

TESTS += l1d_reset_traffic
TOP_l1d_reset_traffic = fdsp_l1d_tb
FILES_l1d_reset_traffic = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_reset_traffic = 1
ARGS_l1d_reset_traffic = +TEST=reset_traffic

# Cases from the protocol models
TESTS += l1d_protocol_replay
TOP_l1d_protocol_replay = fdsp_l1d_tb
FILES_l1d_protocol_replay = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_protocol_replay = 1
ARGS_l1d_protocol_replay = +TEST=protocol_replay

TESTS += l1d_protocol_two_held
TOP_l1d_protocol_two_held = fdsp_l1d_tb
FILES_l1d_protocol_two_held = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_protocol_two_held = 1
ARGS_l1d_protocol_two_held = +TEST=protocol_two_held

TESTS += l1d_protocol_queue
TOP_l1d_protocol_queue = fdsp_l1d_tb
FILES_l1d_protocol_queue = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_protocol_queue = 1
ARGS_l1d_protocol_queue = +TEST=protocol_queue
