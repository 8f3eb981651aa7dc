# Controller cases for the cover points, in the format of dv/tests.mk

TESTS += l1d_cover_clear_write_error
TOP_l1d_cover_clear_write_error = fdsp_l1d_tb
FILES_l1d_cover_clear_write_error = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_cover_clear_write_error = 1
ARGS_l1d_cover_clear_write_error = +TEST=cover_clear_write_error

TESTS += l1d_cover_blocking_other
TOP_l1d_cover_blocking_other = fdsp_l1d_tb
FILES_l1d_cover_blocking_other = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_cover_blocking_other = 1
ARGS_l1d_cover_blocking_other = +TEST=cover_blocking_other
