# Third review cases, in the format of dv/tests.mk

TESTS += l1d_review3_pair_sram
TOP_l1d_review3_pair_sram = fdsp_l1d_tb
FILES_l1d_review3_pair_sram = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_pair_sram = 1
ARGS_l1d_review3_pair_sram = +TEST=review3_pair_sram

TESTS += l1d_review3_pair_hit
TOP_l1d_review3_pair_hit = fdsp_l1d_tb
FILES_l1d_review3_pair_hit = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_pair_hit = 1
ARGS_l1d_review3_pair_hit = +TEST=review3_pair_hit

TESTS += l1d_review3_pair_posted
TOP_l1d_review3_pair_posted = fdsp_l1d_tb
FILES_l1d_review3_pair_posted = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_pair_posted = 1
ARGS_l1d_review3_pair_posted = +TEST=review3_pair_posted

TESTS += l1d_review3_pair_random_s1
TOP_l1d_review3_pair_random_s1 = fdsp_l1d_tb
FILES_l1d_review3_pair_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_pair_random_s1 = 1
ARGS_l1d_review3_pair_random_s1 = +TEST=review3_pair_random

TESTS += l1d_review3_pair_random_s2
TOP_l1d_review3_pair_random_s2 = fdsp_l1d_tb
FILES_l1d_review3_pair_random_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_pair_random_s2 = 2
ARGS_l1d_review3_pair_random_s2 = +TEST=review3_pair_random

TESTS += l1d_review3_fault_edge
TOP_l1d_review3_fault_edge = fdsp_l1d_tb
FILES_l1d_review3_fault_edge = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_fault_edge = 1
ARGS_l1d_review3_fault_edge = +TEST=review3_fault_edge

TESTS += l1d_review3_fault_pair
TOP_l1d_review3_fault_pair = fdsp_l1d_tb
FILES_l1d_review3_fault_pair = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_fault_pair = 1
ARGS_l1d_review3_fault_pair = +TEST=review3_fault_pair

TESTS += l1d_review3_hit_conflict_s1
TOP_l1d_review3_hit_conflict_s1 = fdsp_l1d_tb
FILES_l1d_review3_hit_conflict_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_hit_conflict_s1 = 1
ARGS_l1d_review3_hit_conflict_s1 = +TEST=review3_hit_conflict

TESTS += l1d_review3_hit_conflict_s2
TOP_l1d_review3_hit_conflict_s2 = fdsp_l1d_tb
FILES_l1d_review3_hit_conflict_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_hit_conflict_s2 = 2
ARGS_l1d_review3_hit_conflict_s2 = +TEST=review3_hit_conflict

TESTS += l1d_review3_hit_conflict_s3
TOP_l1d_review3_hit_conflict_s3 = fdsp_l1d_tb
FILES_l1d_review3_hit_conflict_s3 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_hit_conflict_s3 = 3
ARGS_l1d_review3_hit_conflict_s3 = +TEST=review3_hit_conflict

TESTS += l1d_review3_sram_conflict_s1
TOP_l1d_review3_sram_conflict_s1 = fdsp_l1d_tb
FILES_l1d_review3_sram_conflict_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_sram_conflict_s1 = 1
ARGS_l1d_review3_sram_conflict_s1 = +TEST=review3_sram_conflict

TESTS += l1d_review3_record_read
TOP_l1d_review3_record_read = fdsp_l1d_tb
FILES_l1d_review3_record_read = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_record_read = 1
ARGS_l1d_review3_record_read = +TEST=review3_record_read

TESTS += l1d_review3_reset_store
TOP_l1d_review3_reset_store = fdsp_l1d_tb
FILES_l1d_review3_reset_store = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_reset_store = 1
ARGS_l1d_review3_reset_store = +TEST=review3_reset_store

TESTS += l1d_review3_reset_rows
TOP_l1d_review3_reset_rows = fdsp_l1d_tb
FILES_l1d_review3_reset_rows = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review3_reset_rows = 1
ARGS_l1d_review3_reset_rows = +TEST=review3_reset_rows
