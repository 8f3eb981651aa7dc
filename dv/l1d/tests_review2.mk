# Second ordering review cases, in the format of dv/tests.mk

TESTS += l1d_review2_port_order
TOP_l1d_review2_port_order = fdsp_l1d_tb
FILES_l1d_review2_port_order = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review2_port_order = 1
ARGS_l1d_review2_port_order = +TEST=review2_port_order

TESTS += l1d_review2_cancelled_store
TOP_l1d_review2_cancelled_store = fdsp_l1d_tb
FILES_l1d_review2_cancelled_store = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review2_cancelled_store = 1
ARGS_l1d_review2_cancelled_store = +TEST=review2_cancelled_store

TESTS += l1d_review2_fault_read
TOP_l1d_review2_fault_read = fdsp_l1d_tb
FILES_l1d_review2_fault_read = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review2_fault_read = 1
ARGS_l1d_review2_fault_read = +TEST=review2_fault_read

TESTS += l1d_review2_held_register
TOP_l1d_review2_held_register = fdsp_l1d_tb
FILES_l1d_review2_held_register = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review2_held_register = 1
ARGS_l1d_review2_held_register = +TEST=review2_held_register

TESTS += l1d_review2_wbuf_yield
TOP_l1d_review2_wbuf_yield = fdsp_l1d_tb
FILES_l1d_review2_wbuf_yield = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review2_wbuf_yield = 1
ARGS_l1d_review2_wbuf_yield = +TEST=review2_wbuf_yield

TESTS += l1d_review2_conflict_external
TOP_l1d_review2_conflict_external = fdsp_l1d_tb
FILES_l1d_review2_conflict_external = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review2_conflict_external = 1
ARGS_l1d_review2_conflict_external = +TEST=review2_conflict_external

TESTS += l1d_review2_reset_inflight
TOP_l1d_review2_reset_inflight = fdsp_l1d_tb
FILES_l1d_review2_reset_inflight = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_review2_reset_inflight = 1
ARGS_l1d_review2_reset_inflight = +TEST=review2_reset_inflight

# Random runs with the RAM macros in place of the behavioural RAMs

TESTS += l1d_sram_random_macros_s1
TOP_l1d_sram_random_macros_s1 = fdsp_l1d_tb
FILES_l1d_sram_random_macros_s1 = dv/l1d/fdsp_l1d_tb_macros.f
SEED_l1d_sram_random_macros_s1 = 1
ARGS_l1d_sram_random_macros_s1 = +TEST=sram_random

TESTS += l1d_cache_4k_macros_s1
TOP_l1d_cache_4k_macros_s1 = fdsp_l1d_tb
FILES_l1d_cache_4k_macros_s1 = dv/l1d/fdsp_l1d_tb_macros.f
SEED_l1d_cache_4k_macros_s1 = 1
ARGS_l1d_cache_4k_macros_s1 = +TEST=cache_random +SIZE=1
