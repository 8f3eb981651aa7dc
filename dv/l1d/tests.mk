# Controller tests, in the format of dv/tests.mk

TESTS += l1d_smoke
TOP_l1d_smoke = fdsp_l1d_tb
FILES_l1d_smoke = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_smoke = 1
ARGS_l1d_smoke = +TEST=smoke

TESTS += l1d_sram_random_s1
TOP_l1d_sram_random_s1 = fdsp_l1d_tb
FILES_l1d_sram_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_sram_random_s1 = 1
ARGS_l1d_sram_random_s1 = +TEST=sram_random

TESTS += l1d_sram_random_s2
TOP_l1d_sram_random_s2 = fdsp_l1d_tb
FILES_l1d_sram_random_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_sram_random_s2 = 2
ARGS_l1d_sram_random_s2 = +TEST=sram_random

TESTS += l1d_cache_4k_s1
TOP_l1d_cache_4k_s1 = fdsp_l1d_tb
FILES_l1d_cache_4k_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_cache_4k_s1 = 1
ARGS_l1d_cache_4k_s1 = +TEST=cache_random +SIZE=1

TESTS += l1d_cache_8k_s2
TOP_l1d_cache_8k_s2 = fdsp_l1d_tb
FILES_l1d_cache_8k_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_cache_8k_s2 = 2
ARGS_l1d_cache_8k_s2 = +TEST=cache_random +SIZE=2

TESTS += l1d_cache_16k_s3
TOP_l1d_cache_16k_s3 = fdsp_l1d_tb
FILES_l1d_cache_16k_s3 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_cache_16k_s3 = 3
ARGS_l1d_cache_16k_s3 = +TEST=cache_random +SIZE=3

TESTS += l1d_cache_32k_s4
TOP_l1d_cache_32k_s4 = fdsp_l1d_tb
FILES_l1d_cache_32k_s4 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_cache_32k_s4 = 4
ARGS_l1d_cache_32k_s4 = +TEST=cache_random +SIZE=4

TESTS += l1d_cache_32k_s5
TOP_l1d_cache_32k_s5 = fdsp_l1d_tb
FILES_l1d_cache_32k_s5 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_cache_32k_s5 = 5
ARGS_l1d_cache_32k_s5 = +TEST=cache_random +SIZE=7

TESTS += l1d_attr_random_s1
TOP_l1d_attr_random_s1 = fdsp_l1d_tb
FILES_l1d_attr_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_attr_random_s1 = 1
ARGS_l1d_attr_random_s1 = +TEST=attr_random

TESTS += l1d_mpu_random_s1
TOP_l1d_mpu_random_s1 = fdsp_l1d_tb
FILES_l1d_mpu_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_mpu_random_s1 = 1
ARGS_l1d_mpu_random_s1 = +TEST=mpu_random

TESTS += l1d_mpu_random_s2
TOP_l1d_mpu_random_s2 = fdsp_l1d_tb
FILES_l1d_mpu_random_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_mpu_random_s2 = 2
ARGS_l1d_mpu_random_s2 = +TEST=mpu_random

TESTS += l1d_slow_memory_s1
TOP_l1d_slow_memory_s1 = fdsp_l1d_tb
FILES_l1d_slow_memory_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_slow_memory_s1 = 1
ARGS_l1d_slow_memory_s1 = +TEST=slow_memory

TESTS += l1d_errors_random_s1
TOP_l1d_errors_random_s1 = fdsp_l1d_tb
FILES_l1d_errors_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_errors_random_s1 = 1
ARGS_l1d_errors_random_s1 = +TEST=errors_random

TESTS += l1d_errors_random_s2
TOP_l1d_errors_random_s2 = fdsp_l1d_tb
FILES_l1d_errors_random_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_errors_random_s2 = 2
ARGS_l1d_errors_random_s2 = +TEST=errors_random

TESTS += l1d_maint_random_s1
TOP_l1d_maint_random_s1 = fdsp_l1d_tb
FILES_l1d_maint_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_maint_random_s1 = 1
ARGS_l1d_maint_random_s1 = +TEST=maint_random

TESTS += l1d_maint_random_s2
TOP_l1d_maint_random_s2 = fdsp_l1d_tb
FILES_l1d_maint_random_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_maint_random_s2 = 2
ARGS_l1d_maint_random_s2 = +TEST=maint_random

TESTS += l1d_reset_random_s1
TOP_l1d_reset_random_s1 = fdsp_l1d_tb
FILES_l1d_reset_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_reset_random_s1 = 1
ARGS_l1d_reset_random_s1 = +TEST=reset_random

TESTS += l1d_register_random_s1
TOP_l1d_register_random_s1 = fdsp_l1d_tb
FILES_l1d_register_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_register_random_s1 = 1
ARGS_l1d_register_random_s1 = +TEST=register_random

TESTS += l1d_register_random_s2
TOP_l1d_register_random_s2 = fdsp_l1d_tb
FILES_l1d_register_random_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_register_random_s2 = 2
ARGS_l1d_register_random_s2 = +TEST=register_random

TESTS += l1d_mpu_open_random_s1
TOP_l1d_mpu_open_random_s1 = fdsp_l1d_tb
FILES_l1d_mpu_open_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_mpu_open_random_s1 = 1
ARGS_l1d_mpu_open_random_s1 = +TEST=mpu_open_random

TESTS += l1d_error_rates_random_s1
TOP_l1d_error_rates_random_s1 = fdsp_l1d_tb
FILES_l1d_error_rates_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_error_rates_random_s1 = 1
ARGS_l1d_error_rates_random_s1 = +TEST=error_rates_random

TESTS += l1d_size_random_s1
TOP_l1d_size_random_s1 = fdsp_l1d_tb
FILES_l1d_size_random_s1 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_size_random_s1 = 1
ARGS_l1d_size_random_s1 = +TEST=size_random

TESTS += l1d_size_random_s2
TOP_l1d_size_random_s2 = fdsp_l1d_tb
FILES_l1d_size_random_s2 = dv/l1d/fdsp_l1d_tb.f
SEED_l1d_size_random_s2 = 2
ARGS_l1d_size_random_s2 = +TEST=size_random
