# System tests: the cluster on the L1 data memory controller, in the format of dv/tests.mk

# Random legal programs with their data in the SRAM part, set up by their own stores
TESTS += sys_random_sram_s1
TOP_sys_random_sram_s1 = fdsp_sys_tb
FILES_sys_random_sram_s1 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_sram_s1 = 1
ARGS_sys_random_sram_s1 = +TEST=sys_random +PLACE=sram
TESTS += sys_random_sram_16k_s2
TOP_sys_random_sram_16k_s2 = fdsp_sys_tb
FILES_sys_random_sram_16k_s2 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_sram_16k_s2 = 2
ARGS_sys_random_sram_16k_s2 = +TEST=sys_random +PLACE=sram +SIZE=3 +SHARED_PERCENT=40

# Random legal programs in cacheable shared memory, at every cache size
TESTS += sys_random_cached_4k_s1
TOP_sys_random_cached_4k_s1 = fdsp_sys_tb
FILES_sys_random_cached_4k_s1 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_cached_4k_s1 = 1
ARGS_sys_random_cached_4k_s1 = +TEST=sys_random +PLACE=cached +SIZE=1
TESTS += sys_random_cached_8k_s2
TOP_sys_random_cached_8k_s2 = fdsp_sys_tb
FILES_sys_random_cached_8k_s2 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_cached_8k_s2 = 2
ARGS_sys_random_cached_8k_s2 = +TEST=sys_random +PLACE=cached +SIZE=2 +SHARED_PERCENT=40
TESTS += sys_random_cached_16k_s3
TOP_sys_random_cached_16k_s3 = fdsp_sys_tb
FILES_sys_random_cached_16k_s3 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_cached_16k_s3 = 3
ARGS_sys_random_cached_16k_s3 = +TEST=sys_random +PLACE=cached +SIZE=3
TESTS += sys_random_cached_32k_s4
TOP_sys_random_cached_32k_s4 = fdsp_sys_tb
FILES_sys_random_cached_32k_s4 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_cached_32k_s4 = 4
ARGS_sys_random_cached_32k_s4 = +TEST=sys_random +PLACE=cached +SIZE=4

# Random legal programs in uncacheable shared memory, with the cache off and on
TESTS += sys_random_uncached_s1
TOP_sys_random_uncached_s1 = fdsp_sys_tb
FILES_sys_random_uncached_s1 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_uncached_s1 = 1
ARGS_sys_random_uncached_s1 = +TEST=sys_random +PLACE=uncached
TESTS += sys_random_uncached_cache_on_s2
TOP_sys_random_uncached_cache_on_s2 = fdsp_sys_tb
FILES_sys_random_uncached_cache_on_s2 = dv/sys/fdsp_sys_tb.f
SEED_sys_random_uncached_cache_on_s2 = 2
ARGS_sys_random_uncached_cache_on_s2 = +TEST=sys_random +PLACE=uncached +SIZE=2

# Random programs under random interrupts, with the interrupt tests' handlers
TESTS += sys_irq_random_sram_s1
TOP_sys_irq_random_sram_s1 = fdsp_sys_tb
FILES_sys_irq_random_sram_s1 = dv/sys/fdsp_sys_tb.f
SEED_sys_irq_random_sram_s1 = 1
ARGS_sys_irq_random_sram_s1 = +TEST=irq_random +PLACE=sram
TESTS += sys_irq_random_cached_s2
TOP_sys_irq_random_cached_s2 = fdsp_sys_tb
FILES_sys_irq_random_cached_s2 = dv/sys/fdsp_sys_tb.f
SEED_sys_irq_random_cached_s2 = 2
ARGS_sys_irq_random_cached_s2 = +TEST=irq_random +PLACE=cached +SIZE=1
TESTS += sys_irq_random_uncached_s3
TOP_sys_irq_random_uncached_s3 = fdsp_sys_tb
FILES_sys_irq_random_uncached_s3 = dv/sys/fdsp_sys_tb.f
SEED_sys_irq_random_uncached_s3 = 3
ARGS_sys_irq_random_uncached_s3 = +TEST=irq_random +PLACE=uncached

# Protection faults through l1d_fault, read and cleared by the handler
TESTS += sys_fault
TOP_sys_fault = fdsp_sys_tb
FILES_sys_fault = dv/sys/fdsp_sys_tb.f
SEED_sys_fault = 1
ARGS_sys_fault = +TEST=sys_fault

# Writeback commands and size changes between random packets, with dirty lines and posted stores in flight
TESTS += sys_maint_cached_s1
TOP_sys_maint_cached_s1 = fdsp_sys_tb
FILES_sys_maint_cached_s1 = dv/sys/fdsp_sys_tb.f
SEED_sys_maint_cached_s1 = 1
ARGS_sys_maint_cached_s1 = +TEST=sys_random +PLACE=cached +SIZE=1 +MAINT_PERCENT=4
TESTS += sys_maint_cached_s2
TOP_sys_maint_cached_s2 = fdsp_sys_tb
FILES_sys_maint_cached_s2 = dv/sys/fdsp_sys_tb.f
SEED_sys_maint_cached_s2 = 2
ARGS_sys_maint_cached_s2 = +TEST=sys_random +PLACE=cached +SIZE=2 +MAINT_PERCENT=4 +SIZE_CHANGES
TESTS += sys_maint_sram_s3
TOP_sys_maint_sram_s3 = fdsp_sys_tb
FILES_sys_maint_sram_s3 = dv/sys/fdsp_sys_tb.f
SEED_sys_maint_sram_s3 = 3
ARGS_sys_maint_sram_s3 = +TEST=sys_random +PLACE=sram +SIZE=1 +MAINT_PERCENT=4 +SIZE_CHANGES

# Resets of both blocks in mid-miss, and loads at the reset vector
TESTS += sys_reset_miss_s1
TOP_sys_reset_miss_s1 = fdsp_sys_tb
FILES_sys_reset_miss_s1 = dv/sys/fdsp_sys_tb.f
SEED_sys_reset_miss_s1 = 1
ARGS_sys_reset_miss_s1 = +TEST=sys_random +PLACE=cached +SIZE=1 +PACKETS=600 +RESET_IN_MISS=3
TESTS += sys_reset_miss_s2
TOP_sys_reset_miss_s2 = fdsp_sys_tb
FILES_sys_reset_miss_s2 = dv/sys/fdsp_sys_tb.f
SEED_sys_reset_miss_s2 = 2
ARGS_sys_reset_miss_s2 = +TEST=sys_random +PLACE=cached +SIZE=2 +PACKETS=600 +RESET_IN_MISS=3
TESTS += sys_reset_stall_s3
TOP_sys_reset_stall_s3 = fdsp_sys_tb
FILES_sys_reset_stall_s3 = dv/sys/fdsp_sys_tb.f
SEED_sys_reset_stall_s3 = 3
ARGS_sys_reset_stall_s3 = +TEST=sys_random +PLACE=cached +SIZE=2 +PACKETS=800 +MAINT_PERCENT=6 +RESET_IN_STALL +RESET_IN_MISS=4
TESTS += sys_reset_sram_s400
TOP_sys_reset_sram_s400 = fdsp_sys_tb
FILES_sys_reset_sram_s400 = dv/sys/fdsp_sys_tb.f
SEED_sys_reset_sram_s400 = 400
ARGS_sys_reset_sram_s400 = +TEST=sys_random +PLACE=sram +PACKETS=1200 +MAINT_PERCENT=3 +RESET_IN_STALL +RESET_IN_MISS=3
TESTS += sys_reset_sram_s408
TOP_sys_reset_sram_s408 = fdsp_sys_tb
FILES_sys_reset_sram_s408 = dv/sys/fdsp_sys_tb.f
SEED_sys_reset_sram_s408 = 408
ARGS_sys_reset_sram_s408 = +TEST=sys_random +PLACE=sram +PACKETS=1200 +MAINT_PERCENT=3 +RESET_IN_STALL +RESET_IN_MISS=3
TESTS += sys_reset_sram_s410
TOP_sys_reset_sram_s410 = fdsp_sys_tb
FILES_sys_reset_sram_s410 = dv/sys/fdsp_sys_tb.f
SEED_sys_reset_sram_s410 = 410
ARGS_sys_reset_sram_s410 = +TEST=sys_random +PLACE=sram +PACKETS=1200 +MAINT_PERCENT=3 +RESET_IN_STALL +RESET_IN_MISS=3
TESTS += sys_first_load_s1
TOP_sys_first_load_s1 = fdsp_sys_tb
FILES_sys_first_load_s1 = dv/sys/fdsp_sys_tb.f
SEED_sys_first_load_s1 = 1
ARGS_sys_first_load_s1 = +TEST=sys_first_load
TESTS += sys_first_load_zero_wait_s2
TOP_sys_first_load_zero_wait_s2 = fdsp_sys_tb
FILES_sys_first_load_zero_wait_s2 = dv/sys/fdsp_sys_tb.f
SEED_sys_first_load_zero_wait_s2 = 2
ARGS_sys_first_load_zero_wait_s2 = +TEST=sys_first_load +FETCH_WAIT=zero
