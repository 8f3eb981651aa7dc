# External accesses held behind a bank conflict, cases of the pipeline model, in the format of dv/tests.mk

TESTS += l1d_conflict_same_set
TOP_l1d_conflict_same_set = fdsp_l1d_tb
FILES_l1d_conflict_same_set = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_conflict_same_set = 1
ARGS_l1d_conflict_same_set = +TEST=conflict_same_set

TESTS += l1d_conflict_port_order
TOP_l1d_conflict_port_order = fdsp_l1d_tb
FILES_l1d_conflict_port_order = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_conflict_port_order = 1
ARGS_l1d_conflict_port_order = +TEST=conflict_port_order

TESTS += l1d_conflict_same_m1
TOP_l1d_conflict_same_m1 = fdsp_l1d_tb
FILES_l1d_conflict_same_m1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_conflict_same_m1 = 1
ARGS_l1d_conflict_same_m1 = +TEST=conflict_same_m1
