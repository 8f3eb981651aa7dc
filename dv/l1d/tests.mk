# Controller tests, in the format of dv/tests.mk
