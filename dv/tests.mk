# Test list
#
# A test is one simulation run, added to TESTS by name, with these variables:
#   TOP_<name>      top module of the testbench (required)
#   FILES_<name>    file lists from the repository root, each read with -F (required)
#   SEED_<name>     seed, passed to the simulator and as +seed=<n> (default 1)
#   ARGS_<name>     further plusargs (optional)
#   TIMEOUT_<name>  wall-clock limit in seconds (default 600)
# A random test is listed once for each fixed seed, under its own name.
# Tests that share TOP and FILES share one Verilator build.
# A test passes when the run exits 0, prints a line that begins with PASS and prints no error.
# Each run starts in its own folder, build/test/<name>.
#
# Example:
#   TESTS += rf_random_s7
#   TOP_rf_random_s7 = tb_rf
#   FILES_rf_random_s7 = dv/unit/rf/tb_rf.f
#   SEED_rf_random_s7 = 7
#   ARGS_rf_random_s7 = +packets=2000

TESTS :=

# Load/store unit
TESTS += ldst_s1 ldst_s2
TOP_ldst_s1 = fdsp_ldst_tb
FILES_ldst_s1 = dv/unit/ldst/ldst.f
SEED_ldst_s1 = 1
TOP_ldst_s2 = fdsp_ldst_tb
FILES_ldst_s2 = dv/unit/ldst/ldst.f
SEED_ldst_s2 = 2
TESTS += ldst_side_b_s3
TOP_ldst_side_b_s3 = fdsp_ldst_tb_side_b
FILES_ldst_side_b_s3 = dv/unit/ldst/ldst.f
SEED_ldst_side_b_s3 = 3

# .L and .S units
TESTS += ls_s1 ls_s2
TOP_ls_s1 = fdsp_ls_tb
FILES_ls_s1 = dv/unit/ls/ls.f
SEED_ls_s1 = 1
TOP_ls_s2 = fdsp_ls_tb
FILES_ls_s2 = dv/unit/ls/ls.f
SEED_ls_s2 = 2

# Cluster tests, each a program of dv/tests selected by +TEST
TESTS += top_loop_kernel
TOP_top_loop_kernel = fdsp_tb_top
FILES_top_loop_kernel = dv/tb/fdsp_tb.f
SEED_top_loop_kernel = 1
ARGS_top_loop_kernel = +TEST=loop_kernel
TESTS += top_loop_kernel_zero_wait
TOP_top_loop_kernel_zero_wait = fdsp_tb_top
FILES_top_loop_kernel_zero_wait = dv/tb/fdsp_tb.f
SEED_top_loop_kernel_zero_wait = 1
ARGS_top_loop_kernel_zero_wait = +TEST=loop_kernel +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_absadd_table2
TOP_top_absadd_table2 = fdsp_tb_top
FILES_top_absadd_table2 = dv/tb/fdsp_tb.f
SEED_top_absadd_table2 = 1
ARGS_top_absadd_table2 = +TEST=absadd_table2
TESTS += top_lane_sat
TOP_top_lane_sat = fdsp_tb_top
FILES_top_lane_sat = dv/tb/fdsp_tb.f
SEED_top_lane_sat = 1
ARGS_top_lane_sat = +TEST=lane_sat
TESTS += top_lane_wrap
TOP_top_lane_wrap = fdsp_tb_top
FILES_top_lane_wrap = dv/tb/fdsp_tb.f
SEED_top_lane_wrap = 2
ARGS_top_lane_wrap = +TEST=lane_wrap
TESTS += top_dport_order_s1
TOP_top_dport_order_s1 = fdsp_tb_top
FILES_top_dport_order_s1 = dv/tb/fdsp_tb.f
SEED_top_dport_order_s1 = 1
ARGS_top_dport_order_s1 = +TEST=dport_order
TESTS += top_dport_order_s2
TOP_top_dport_order_s2 = fdsp_tb_top
FILES_top_dport_order_s2 = dv/tb/fdsp_tb.f
SEED_top_dport_order_s2 = 2
ARGS_top_dport_order_s2 = +TEST=dport_order
TESTS += top_bypass
TOP_top_bypass = fdsp_tb_top
FILES_top_bypass = dv/tb/fdsp_tb.f
SEED_top_bypass = 1
ARGS_top_bypass = +TEST=bypass
TESTS += top_branch_full_slots_s1
TOP_top_branch_full_slots_s1 = fdsp_tb_top
FILES_top_branch_full_slots_s1 = dv/tb/fdsp_tb.f
SEED_top_branch_full_slots_s1 = 1
ARGS_top_branch_full_slots_s1 = +TEST=branch_full_slots
TESTS += top_branch_full_slots_s2
TOP_top_branch_full_slots_s2 = fdsp_tb_top
FILES_top_branch_full_slots_s2 = dv/tb/fdsp_tb.f
SEED_top_branch_full_slots_s2 = 2
ARGS_top_branch_full_slots_s2 = +TEST=branch_full_slots
TESTS += top_consecutive_branches
TOP_top_consecutive_branches = fdsp_tb_top
FILES_top_consecutive_branches = dv/tb/fdsp_tb.f
SEED_top_consecutive_branches = 1
ARGS_top_consecutive_branches = +TEST=consecutive_branches
TESTS += top_branch_full_buffer
TOP_top_branch_full_buffer = fdsp_tb_top
FILES_top_branch_full_buffer = dv/tb/fdsp_tb.f
SEED_top_branch_full_buffer = 1
ARGS_top_branch_full_buffer = +TEST=branch_full_buffer
TESTS += top_predicate_pairs
TOP_top_predicate_pairs = fdsp_tb_top
FILES_top_predicate_pairs = dv/tb/fdsp_tb.f
SEED_top_predicate_pairs = 1
ARGS_top_predicate_pairs = +TEST=predicate_pairs
TESTS += top_loop_one
TOP_top_loop_one = fdsp_tb_top
FILES_top_loop_one = dv/tb/fdsp_tb.f
SEED_top_loop_one = 1
ARGS_top_loop_one = +TEST=loop_one
TESTS += top_loop_one_zero_wait
TOP_top_loop_one_zero_wait = fdsp_tb_top
FILES_top_loop_one_zero_wait = dv/tb/fdsp_tb.f
SEED_top_loop_one_zero_wait = 1
ARGS_top_loop_one_zero_wait = +TEST=loop_one +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_loop_three
TOP_top_loop_three = fdsp_tb_top
FILES_top_loop_three = dv/tb/fdsp_tb.f
SEED_top_loop_three = 1
ARGS_top_loop_three = +TEST=loop_three
TESTS += top_loop_three_zero_wait
TOP_top_loop_three_zero_wait = fdsp_tb_top
FILES_top_loop_three_zero_wait = dv/tb/fdsp_tb.f
SEED_top_loop_three_zero_wait = 1
ARGS_top_loop_three_zero_wait = +TEST=loop_three +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_span_compact
TOP_top_span_compact = fdsp_tb_top
FILES_top_span_compact = dv/tb/fdsp_tb.f
SEED_top_span_compact = 1
ARGS_top_span_compact = +TEST=span_compact
TESTS += top_random_legal_s1
TOP_top_random_legal_s1 = fdsp_tb_top
FILES_top_random_legal_s1 = dv/tb/fdsp_tb.f
SEED_top_random_legal_s1 = 1
ARGS_top_random_legal_s1 = +TEST=random_legal
TESTS += top_random_legal_s2
TOP_top_random_legal_s2 = fdsp_tb_top
FILES_top_random_legal_s2 = dv/tb/fdsp_tb.f
SEED_top_random_legal_s2 = 2
ARGS_top_random_legal_s2 = +TEST=random_legal
TESTS += top_random_legal_s3
TOP_top_random_legal_s3 = fdsp_tb_top
FILES_top_random_legal_s3 = dv/tb/fdsp_tb.f
SEED_top_random_legal_s3 = 3
ARGS_top_random_legal_s3 = +TEST=random_legal
TESTS += top_random_illegal_s1
TOP_top_random_illegal_s1 = fdsp_tb_top
FILES_top_random_illegal_s1 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_s1 = 1
ARGS_top_random_illegal_s1 = +TEST=random_illegal
TESTS += top_random_illegal_s2
TOP_top_random_illegal_s2 = fdsp_tb_top
FILES_top_random_illegal_s2 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_s2 = 2
ARGS_top_random_illegal_s2 = +TEST=random_illegal
TESTS += top_reset_traffic_s1
TOP_top_reset_traffic_s1 = fdsp_tb_top
FILES_top_reset_traffic_s1 = dv/tb/fdsp_tb.f
SEED_top_reset_traffic_s1 = 1
ARGS_top_reset_traffic_s1 = +TEST=reset_traffic
TESTS += top_reset_traffic_s2
TOP_top_reset_traffic_s2 = fdsp_tb_top
FILES_top_reset_traffic_s2 = dv/tb/fdsp_tb.f
SEED_top_reset_traffic_s2 = 2
ARGS_top_reset_traffic_s2 = +TEST=reset_traffic

# Dispatch and pipeline control
TESTS += ctrl_s1 ctrl_s2 ctrl_zero_wait ctrl_heavy_stall
TOP_ctrl_s1 = fdsp_ctrl_tb
FILES_ctrl_s1 = dv/unit/ctrl/ctrl.f
SEED_ctrl_s1 = 1
TOP_ctrl_s2 = fdsp_ctrl_tb
FILES_ctrl_s2 = dv/unit/ctrl/ctrl.f
SEED_ctrl_s2 = 2
TOP_ctrl_zero_wait = fdsp_ctrl_tb
FILES_ctrl_zero_wait = dv/unit/ctrl/ctrl.f
SEED_ctrl_zero_wait = 1
ARGS_ctrl_zero_wait = +stall_percent=0 +fetch_random=0
TOP_ctrl_heavy_stall = fdsp_ctrl_tb
FILES_ctrl_heavy_stall = dv/unit/ctrl/ctrl.f
SEED_ctrl_heavy_stall = 3
ARGS_ctrl_heavy_stall = +stall_percent=45

# Register files and operand routing
TESTS += rf_s1 rf_s2 rf_collision
TOP_rf_s1 = fdsp_rf_tb
FILES_rf_s1 = dv/unit/rf/rf.f
SEED_rf_s1 = 1
TOP_rf_s2 = fdsp_rf_tb
FILES_rf_s2 = dv/unit/rf/rf.f
SEED_rf_s2 = 2
TOP_rf_collision = fdsp_rf_tb
FILES_rf_collision = dv/unit/rf/rf_collision.f
SEED_rf_collision = 1
ARGS_rf_collision = +collision

# Reference model and monitor
TESTS += model_self monitor_s1 monitor_s2 monitor_planted
TOP_model_self = fdsp_model_tb
FILES_model_self = dv/unit/model/model.f
ARGS_model_self = +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors +m_vectors=$(CURDIR)/dv/tests/cases/m_vectors
TOP_monitor_s1 = fdsp_monitor_tb
FILES_monitor_s1 = dv/unit/model/monitor.f
SEED_monitor_s1 = 1
TOP_monitor_s2 = fdsp_monitor_tb
FILES_monitor_s2 = dv/unit/model/monitor.f
SEED_monitor_s2 = 2
ARGS_monitor_s2 = +stall=60 +cycles=2000
TOP_monitor_planted = fdsp_monitor_tb
FILES_monitor_planted = dv/unit/model/monitor.f
SEED_monitor_planted = 3
ARGS_monitor_planted = +plant=40

# The same programs on the reference model alone, which holds them to their own
# expectations, with no stall cycle in the loops of fe_full_loops
TESTS += alone_flag_timing alone_m_wrap alone_fe_targets alone_fe_full_loops alone_fe_zero_layout
TESTS += alone_fe_stall_switch alone_fe_reset_edge alone_fe_zero_region
TOP_alone_flag_timing = fdsp_model_alone
FILES_alone_flag_timing = dv/tests/model_alone.f
ARGS_alone_flag_timing = +TEST=flag_timing
TOP_alone_m_wrap = fdsp_model_alone
FILES_alone_m_wrap = dv/tests/model_alone.f
ARGS_alone_m_wrap = +TEST=m_wrap
TOP_alone_fe_targets = fdsp_model_alone
FILES_alone_fe_targets = dv/tests/model_alone.f
ARGS_alone_fe_targets = +TEST=fe_targets
TOP_alone_fe_full_loops = fdsp_model_alone
FILES_alone_fe_full_loops = dv/tests/model_alone.f
ARGS_alone_fe_full_loops = +TEST=fe_full_loops
TOP_alone_fe_zero_layout = fdsp_model_alone
FILES_alone_fe_zero_layout = dv/tests/model_alone.f
ARGS_alone_fe_zero_layout = +TEST=fe_zero_layout
TOP_alone_fe_stall_switch = fdsp_model_alone
FILES_alone_fe_stall_switch = dv/tests/model_alone.f
ARGS_alone_fe_stall_switch = +TEST=fe_stall_switch
TOP_alone_fe_reset_edge = fdsp_model_alone
FILES_alone_fe_reset_edge = dv/tests/model_alone.f
ARGS_alone_fe_reset_edge = +TEST=fe_reset_edge
TOP_alone_fe_zero_region = fdsp_model_alone
FILES_alone_fe_zero_region = dv/tests/model_alone.f
ARGS_alone_fe_zero_region = +TEST=fe_zero_region

# Front end
TESTS += fe_s1 fe_s2
TOP_fe_s1 = fdsp_fe_tb
FILES_fe_s1 = dv/unit/fe/fe.f
SEED_fe_s1 = 1
TOP_fe_s2 = fdsp_fe_tb
FILES_fe_s2 = dv/unit/fe/fe.f
SEED_fe_s2 = 2
TESTS += fe_switch_full_rate
TOP_fe_switch_full_rate = fdsp_fe_tb
FILES_fe_switch_full_rate = dv/unit/fe/fe.f
SEED_fe_switch_full_rate = 1
ARGS_fe_switch_full_rate = +strict_switch +cycles=2000
# Branches into fetch packets whose every word is a header with layout 0, at the two ends of the
# request-ready range, with each response 1 to 3 cycles after its request transfers
TESTS += fe_endless_s1 fe_endless_s2
TOP_fe_endless_s1 = fdsp_fe_tb
FILES_fe_endless_s1 = dv/unit/fe/fe.f
SEED_fe_endless_s1 = 1
ARGS_fe_endless_s1 = +endless +READY_PERCENT=40 +FETCH_MAX_WAIT=2 +FETCH_WAIT_FROM_REQUEST
TOP_fe_endless_s2 = fdsp_fe_tb
FILES_fe_endless_s2 = dv/unit/fe/fe.f
SEED_fe_endless_s2 = 2
ARGS_fe_endless_s2 = +endless +READY_PERCENT=70 +FETCH_MAX_WAIT=2 +FETCH_WAIT_FROM_REQUEST

# Front end through the cluster
TESTS += top_fe_targets_s1 top_fe_targets_s2 top_fe_targets_zero_wait
TOP_top_fe_targets_s1 = fdsp_tb_top
FILES_top_fe_targets_s1 = dv/tb/fdsp_tb.f
SEED_top_fe_targets_s1 = 1
ARGS_top_fe_targets_s1 = +TEST=fe_targets
TOP_top_fe_targets_s2 = fdsp_tb_top
FILES_top_fe_targets_s2 = dv/tb/fdsp_tb.f
SEED_top_fe_targets_s2 = 2
ARGS_top_fe_targets_s2 = +TEST=fe_targets
TOP_top_fe_targets_zero_wait = fdsp_tb_top
FILES_top_fe_targets_zero_wait = dv/tb/fdsp_tb.f
SEED_top_fe_targets_zero_wait = 3
ARGS_top_fe_targets_zero_wait = +TEST=fe_targets +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_fe_full_loops
TOP_top_fe_full_loops = fdsp_tb_top
FILES_top_fe_full_loops = dv/tb/fdsp_tb.f
ARGS_top_fe_full_loops = +TEST=fe_full_loops
TESTS += top_fe_zero_layout
TOP_top_fe_zero_layout = fdsp_tb_top
FILES_top_fe_zero_layout = dv/tb/fdsp_tb.f
ARGS_top_fe_zero_layout = +TEST=fe_zero_layout
TESTS += top_fe_irq_refill_s1 top_fe_irq_refill_zero_wait
TOP_top_fe_irq_refill_s1 = fdsp_tb_top
FILES_top_fe_irq_refill_s1 = dv/tb/fdsp_tb.f
SEED_top_fe_irq_refill_s1 = 1
ARGS_top_fe_irq_refill_s1 = +TEST=fe_irq_refill
TOP_top_fe_irq_refill_zero_wait = fdsp_tb_top
FILES_top_fe_irq_refill_zero_wait = dv/tb/fdsp_tb.f
SEED_top_fe_irq_refill_zero_wait = 2
ARGS_top_fe_irq_refill_zero_wait = +TEST=fe_irq_refill +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_fe_irq_return_five_s1 top_fe_irq_return_five_zero_wait
TOP_top_fe_irq_return_five_s1 = fdsp_tb_top
FILES_top_fe_irq_return_five_s1 = dv/tb/fdsp_tb.f
SEED_top_fe_irq_return_five_s1 = 1
ARGS_top_fe_irq_return_five_s1 = +TEST=fe_irq_return_five
TOP_top_fe_irq_return_five_zero_wait = fdsp_tb_top
FILES_top_fe_irq_return_five_zero_wait = dv/tb/fdsp_tb.f
SEED_top_fe_irq_return_five_zero_wait = 2
ARGS_top_fe_irq_return_five_zero_wait = +TEST=fe_irq_return_five +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_fe_stall_switch_s1 top_fe_stall_switch_zero_wait
TOP_top_fe_stall_switch_s1 = fdsp_tb_top
FILES_top_fe_stall_switch_s1 = dv/tb/fdsp_tb.f
SEED_top_fe_stall_switch_s1 = 1
ARGS_top_fe_stall_switch_s1 = +TEST=fe_stall_switch
TOP_top_fe_stall_switch_zero_wait = fdsp_tb_top
FILES_top_fe_stall_switch_zero_wait = dv/tb/fdsp_tb.f
SEED_top_fe_stall_switch_zero_wait = 2
ARGS_top_fe_stall_switch_zero_wait = +TEST=fe_stall_switch +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_fe_reset_edge
TOP_top_fe_reset_edge = fdsp_tb_top
FILES_top_fe_reset_edge = dv/tb/fdsp_tb.f
ARGS_top_fe_reset_edge = +TEST=fe_reset_edge +reset_edge_transfers
# Zero-layout regions with program memory ready in 40, 55 and 70 percent of cycles,
# each response 1 to 3 cycles after its request transfers
TESTS += top_fe_zero_region_ready40 top_fe_zero_region_ready55 top_fe_zero_region_ready70
TOP_top_fe_zero_region_ready40 = fdsp_tb_top
FILES_top_fe_zero_region_ready40 = dv/tb/fdsp_tb.f
SEED_top_fe_zero_region_ready40 = 1
ARGS_top_fe_zero_region_ready40 = +TEST=fe_zero_region +READY_PERCENT=40 +FETCH_MAX_WAIT=2 +FETCH_WAIT_FROM_REQUEST
TOP_top_fe_zero_region_ready55 = fdsp_tb_top
FILES_top_fe_zero_region_ready55 = dv/tb/fdsp_tb.f
SEED_top_fe_zero_region_ready55 = 2
ARGS_top_fe_zero_region_ready55 = +TEST=fe_zero_region +READY_PERCENT=55 +FETCH_MAX_WAIT=2 +FETCH_WAIT_FROM_REQUEST
TOP_top_fe_zero_region_ready70 = fdsp_tb_top
FILES_top_fe_zero_region_ready70 = dv/tb/fdsp_tb.f
SEED_top_fe_zero_region_ready70 = 3
ARGS_top_fe_zero_region_ready70 = +TEST=fe_zero_region +READY_PERCENT=70 +FETCH_MAX_WAIT=2 +FETCH_WAIT_FROM_REQUEST

# .M units
TESTS += mul_s1 mul_s2
TOP_mul_s1 = fdsp_mul_tb
FILES_mul_s1 = dv/unit/mul/mul.f
SEED_mul_s1 = 1
ARGS_mul_s1 = +vectors=$(CURDIR)/dv/tests/cases/m_vectors +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors
TOP_mul_s2 = fdsp_mul_tb
FILES_mul_s2 = dv/unit/mul/mul.f
SEED_mul_s2 = 2
ARGS_mul_s2 = +vectors=$(CURDIR)/dv/tests/cases/m_vectors +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors
TESTS += m_tile_s1
TOP_m_tile_s1 = fdsp_m_tile_tb
FILES_m_tile_s1 = dv/unit/mul/m_tile.f
SEED_m_tile_s1 = 1

# Binary32 pipes
TESTS += fp_unit_s1 fp_unit_s2
TOP_fp_unit_s1 = fdsp_fp_tb
FILES_fp_unit_s1 = dv/unit/fp/fp.f
SEED_fp_unit_s1 = 1
ARGS_fp_unit_s1 = +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors
TOP_fp_unit_s2 = fdsp_fp_tb
FILES_fp_unit_s2 = dv/unit/fp/fp.f
SEED_fp_unit_s2 = 2
ARGS_fp_unit_s2 = +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors

# Binary32 and circular addressing through the cluster
TESTS += top_fp_vectors_s1 top_fp_vectors_s2
TOP_top_fp_vectors_s1 = fdsp_tb_top
FILES_top_fp_vectors_s1 = dv/tb/fdsp_tb.f
SEED_top_fp_vectors_s1 = 1
ARGS_top_fp_vectors_s1 = +TEST=fp_vectors +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors
TOP_top_fp_vectors_s2 = fdsp_tb_top
FILES_top_fp_vectors_s2 = dv/tb/fdsp_tb.f
SEED_top_fp_vectors_s2 = 2
ARGS_top_fp_vectors_s2 = +TEST=fp_vectors +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors
TESTS += top_fmpy_vectors_s1 top_fmpy_vectors_s2
TOP_top_fmpy_vectors_s1 = fdsp_tb_top
FILES_top_fmpy_vectors_s1 = dv/tb/fdsp_tb.f
SEED_top_fmpy_vectors_s1 = 1
ARGS_top_fmpy_vectors_s1 = +TEST=fmpy_vectors +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors
TOP_top_fmpy_vectors_s2 = fdsp_tb_top
FILES_top_fmpy_vectors_s2 = dv/tb/fdsp_tb.f
SEED_top_fmpy_vectors_s2 = 2
ARGS_top_fmpy_vectors_s2 = +TEST=fmpy_vectors +FP_VECTORS_DIR=$(CURDIR)/dv/tests/cases/fp_vectors
TESTS += top_fp_cancel
TOP_top_fp_cancel = fdsp_tb_top
FILES_top_fp_cancel = dv/tb/fdsp_tb.f
ARGS_top_fp_cancel = +TEST=fp_cancel
TESTS += top_fp_bypass
TOP_top_fp_bypass = fdsp_tb_top
FILES_top_fp_bypass = dv/tb/fdsp_tb.f
ARGS_top_fp_bypass = +TEST=fp_bypass
TESTS += top_circular_straddle_s1 top_circular_straddle_s2
TOP_top_circular_straddle_s1 = fdsp_tb_top
FILES_top_circular_straddle_s1 = dv/tb/fdsp_tb.f
SEED_top_circular_straddle_s1 = 1
ARGS_top_circular_straddle_s1 = +TEST=circular_straddle
TOP_top_circular_straddle_s2 = fdsp_tb_top
FILES_top_circular_straddle_s2 = dv/tb/fdsp_tb.f
SEED_top_circular_straddle_s2 = 2
ARGS_top_circular_straddle_s2 = +TEST=circular_straddle
TESTS += top_amr_late
TOP_top_amr_late = fdsp_tb_top
FILES_top_amr_late = dv/tb/fdsp_tb.f
ARGS_top_amr_late = +TEST=amr_late
TESTS += top_random_fp_circular_s1 top_random_fp_circular_s2 top_random_fp_circular_s3
TOP_top_random_fp_circular_s1 = fdsp_tb_top
FILES_top_random_fp_circular_s1 = dv/tb/fdsp_tb.f
SEED_top_random_fp_circular_s1 = 1
ARGS_top_random_fp_circular_s1 = +TEST=random_fp_circular
TOP_top_random_fp_circular_s2 = fdsp_tb_top
FILES_top_random_fp_circular_s2 = dv/tb/fdsp_tb.f
SEED_top_random_fp_circular_s2 = 2
ARGS_top_random_fp_circular_s2 = +TEST=random_fp_circular
TOP_top_random_fp_circular_s3 = fdsp_tb_top
FILES_top_random_fp_circular_s3 = dv/tb/fdsp_tb.f
SEED_top_random_fp_circular_s3 = 3
ARGS_top_random_fp_circular_s3 = +TEST=random_fp_circular

# .M instructions in the cluster
TESTS += top_mult16_table2
TOP_top_mult16_table2 = fdsp_tb_top
FILES_top_mult16_table2 = dv/tb/fdsp_tb.f
ARGS_top_mult16_table2 = +TEST=mult16_table2
TESTS += top_cmpyr4_min
TOP_top_cmpyr4_min = fdsp_tb_top
FILES_top_cmpyr4_min = dv/tb/fdsp_tb.f
ARGS_top_cmpyr4_min = +TEST=cmpyr4_min
TESTS += top_m_acc_chain_s1 top_m_acc_chain_s2
TOP_top_m_acc_chain_s1 = fdsp_tb_top
FILES_top_m_acc_chain_s1 = dv/tb/fdsp_tb.f
SEED_top_m_acc_chain_s1 = 1
ARGS_top_m_acc_chain_s1 = +TEST=m_acc_chain
TOP_top_m_acc_chain_s2 = fdsp_tb_top
FILES_top_m_acc_chain_s2 = dv/tb/fdsp_tb.f
SEED_top_m_acc_chain_s2 = 2
ARGS_top_m_acc_chain_s2 = +TEST=m_acc_chain
TESTS += top_m_load_stall top_m_load_stall_zero_wait
TOP_top_m_load_stall = fdsp_tb_top
FILES_top_m_load_stall = dv/tb/fdsp_tb.f
ARGS_top_m_load_stall = +TEST=m_load_stall
TOP_top_m_load_stall_zero_wait = fdsp_tb_top
FILES_top_m_load_stall_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_m_load_stall_zero_wait = +TEST=m_load_stall +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_m_bypass
TOP_top_m_bypass = fdsp_tb_top
FILES_top_m_bypass = dv/tb/fdsp_tb.f
ARGS_top_m_bypass = +TEST=m_bypass
TESTS += top_m_acc_collision
TOP_top_m_acc_collision = fdsp_tb_top
FILES_top_m_acc_collision = dv/tb/fdsp_tb.f
ARGS_top_m_acc_collision = +TEST=m_acc_collision
TESTS += top_random_legal_m_s1 top_random_legal_m_s2 top_random_legal_m_s3
TOP_top_random_legal_m_s1 = fdsp_tb_top
FILES_top_random_legal_m_s1 = dv/tb/fdsp_tb.f
SEED_top_random_legal_m_s1 = 1
ARGS_top_random_legal_m_s1 = +TEST=random_legal_m
TOP_top_random_legal_m_s2 = fdsp_tb_top
FILES_top_random_legal_m_s2 = dv/tb/fdsp_tb.f
SEED_top_random_legal_m_s2 = 2
ARGS_top_random_legal_m_s2 = +TEST=random_legal_m
TOP_top_random_legal_m_s3 = fdsp_tb_top
FILES_top_random_legal_m_s3 = dv/tb/fdsp_tb.f
SEED_top_random_legal_m_s3 = 3
ARGS_top_random_legal_m_s3 = +TEST=random_legal_m

# Sticky flag timing and .M products that wrap the tiles' vectors
TESTS += top_flag_timing top_flag_timing_zero_wait
TOP_top_flag_timing = fdsp_tb_top
FILES_top_flag_timing = dv/tb/fdsp_tb.f
ARGS_top_flag_timing = +TEST=flag_timing
TOP_top_flag_timing_zero_wait = fdsp_tb_top
FILES_top_flag_timing_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_flag_timing_zero_wait = +TEST=flag_timing +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_m_wrap
TOP_top_m_wrap = fdsp_tb_top
FILES_top_m_wrap = dv/tb/fdsp_tb.f
ARGS_top_m_wrap = +TEST=m_wrap

# Interrupts
TESTS += top_irq_branch_one
TOP_top_irq_branch_one = fdsp_tb_top
FILES_top_irq_branch_one = dv/tb/fdsp_tb.f
ARGS_top_irq_branch_one = +TEST=irq_branch_one
TESTS += top_irq_branch_two
TOP_top_irq_branch_two = fdsp_tb_top
FILES_top_irq_branch_two = dv/tb/fdsp_tb.f
ARGS_top_irq_branch_two = +TEST=irq_branch_two
TESTS += top_irq_branch_five
TOP_top_irq_branch_five = fdsp_tb_top
FILES_top_irq_branch_five = dv/tb/fdsp_tb.f
ARGS_top_irq_branch_five = +TEST=irq_branch_five
TESTS += top_irq_csr_edge
TOP_top_irq_csr_edge = fdsp_tb_top
FILES_top_irq_csr_edge = dv/tb/fdsp_tb.f
ARGS_top_irq_csr_edge = +TEST=irq_csr_edge
TESTS += top_irq_icr_edge
TOP_top_irq_icr_edge = fdsp_tb_top
FILES_top_irq_icr_edge = dv/tb/fdsp_tb.f
ARGS_top_irq_icr_edge = +TEST=irq_icr_edge
TESTS += top_irq_return_mvc
TOP_top_irq_return_mvc = fdsp_tb_top
FILES_top_irq_return_mvc = dv/tb/fdsp_tb.f
ARGS_top_irq_return_mvc = +TEST=irq_return_mvc
TESTS += top_irq_return_state_mvc
TOP_top_irq_return_state_mvc = fdsp_tb_top
FILES_top_irq_return_state_mvc = dv/tb/fdsp_tb.f
ARGS_top_irq_return_state_mvc = +TEST=irq_return_state_mvc
TESTS += top_irq_illegal_nmi
TOP_top_irq_illegal_nmi = fdsp_tb_top
FILES_top_irq_illegal_nmi = dv/tb/fdsp_tb.f
ARGS_top_irq_illegal_nmi = +TEST=irq_illegal_nmi
TESTS += top_irq_illegal_int4
TOP_top_irq_illegal_int4 = fdsp_tb_top
FILES_top_irq_illegal_int4 = dv/tb/fdsp_tb.f
ARGS_top_irq_illegal_int4 = +TEST=irq_illegal_int4
TESTS += top_irq_return_illegal
TOP_top_irq_return_illegal = fdsp_tb_top
FILES_top_irq_return_illegal = dv/tb/fdsp_tb.f
ARGS_top_irq_return_illegal = +TEST=irq_return_illegal
TESTS += top_irq_return_conflict
TOP_top_irq_return_conflict = fdsp_tb_top
FILES_top_irq_return_conflict = dv/tb/fdsp_tb.f
ARGS_top_irq_return_conflict = +TEST=irq_return_conflict
TESTS += top_irq_reset_levels
TOP_top_irq_reset_levels = fdsp_tb_top
FILES_top_irq_reset_levels = dv/tb/fdsp_tb.f
ARGS_top_irq_reset_levels = +TEST=irq_reset_levels
TESTS += top_irq_nmi_priority
TOP_top_irq_nmi_priority = fdsp_tb_top
FILES_top_irq_nmi_priority = dv/tb/fdsp_tb.f
ARGS_top_irq_nmi_priority = +TEST=irq_nmi_priority
TESTS += top_irq_second_edge
TOP_top_irq_second_edge = fdsp_tb_top
FILES_top_irq_second_edge = dv/tb/fdsp_tb.f
ARGS_top_irq_second_edge = +TEST=irq_second_edge
TESTS += top_irq_ctl_run
TOP_top_irq_ctl_run = fdsp_tb_top
FILES_top_irq_ctl_run = dv/tb/fdsp_tb.f
ARGS_top_irq_ctl_run = +TEST=irq_ctl_run
TESTS += top_irq_nesting
TOP_top_irq_nesting = fdsp_tb_top
FILES_top_irq_nesting = dv/tb/fdsp_tb.f
ARGS_top_irq_nesting = +TEST=irq_nesting
TESTS += top_irq_exc_handler
TOP_top_irq_exc_handler = fdsp_tb_top
FILES_top_irq_exc_handler = dv/tb/fdsp_tb.f
ARGS_top_irq_exc_handler = +TEST=irq_exc_handler
TESTS += top_irq_latency
TOP_top_irq_latency = fdsp_tb_top
FILES_top_irq_latency = dv/tb/fdsp_tb.f
ARGS_top_irq_latency = +TEST=irq_latency
TESTS += top_irq_random_s1
TOP_top_irq_random_s1 = fdsp_tb_top
FILES_top_irq_random_s1 = dv/tb/fdsp_tb.f
SEED_top_irq_random_s1 = 1
ARGS_top_irq_random_s1 = +TEST=irq_random
TESTS += top_irq_random_s2
TOP_top_irq_random_s2 = fdsp_tb_top
FILES_top_irq_random_s2 = dv/tb/fdsp_tb.f
SEED_top_irq_random_s2 = 2
ARGS_top_irq_random_s2 = +TEST=irq_random
TESTS += top_irq_random_s3
TOP_top_irq_random_s3 = fdsp_tb_top
FILES_top_irq_random_s3 = dv/tb/fdsp_tb.f
SEED_top_irq_random_s3 = 3
ARGS_top_irq_random_s3 = +TEST=irq_random
TESTS += top_firs4_cross
TOP_top_firs4_cross = fdsp_tb_top
FILES_top_firs4_cross = dv/tb/fdsp_tb.f
ARGS_top_firs4_cross = +TEST=firs4_cross

# Directed cases for coverage holes
TESTS += top_cover_irq_mul top_cover_corner
TOP_top_cover_irq_mul = fdsp_tb_top
FILES_top_cover_irq_mul = dv/tb/fdsp_tb.f
ARGS_top_cover_irq_mul = +TEST=cover_irq_mul
TOP_top_cover_corner = fdsp_tb_top
FILES_top_cover_corner = dv/tb/fdsp_tb.f
ARGS_top_cover_corner = +TEST=cover_corner

# Interrupts, exceptions and reset in mid-run, header layouts
TESTS += top_random_layouts_s1
TOP_top_random_layouts_s1 = fdsp_tb_top
FILES_top_random_layouts_s1 = dv/tb/fdsp_tb.f
SEED_top_random_layouts_s1 = 1
ARGS_top_random_layouts_s1 = +TEST=random_layouts
TESTS += top_random_layouts_s2
TOP_top_random_layouts_s2 = fdsp_tb_top
FILES_top_random_layouts_s2 = dv/tb/fdsp_tb.f
SEED_top_random_layouts_s2 = 2
ARGS_top_random_layouts_s2 = +TEST=random_layouts
TESTS += top_random_layouts_s3
TOP_top_random_layouts_s3 = fdsp_tb_top
FILES_top_random_layouts_s3 = dv/tb/fdsp_tb.f
SEED_top_random_layouts_s3 = 3
ARGS_top_random_layouts_s3 = +TEST=random_layouts
TESTS += top_random_illegal_header_s1
TOP_top_random_illegal_header_s1 = fdsp_tb_top
FILES_top_random_illegal_header_s1 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_header_s1 = 1
ARGS_top_random_illegal_header_s1 = +TEST=random_illegal_header
TESTS += top_random_illegal_header_s2
TOP_top_random_illegal_header_s2 = fdsp_tb_top
FILES_top_random_illegal_header_s2 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_header_s2 = 2
ARGS_top_random_illegal_header_s2 = +TEST=random_illegal_header
TESTS += top_random_illegal_header_s3
TOP_top_random_illegal_header_s3 = fdsp_tb_top
FILES_top_random_illegal_header_s3 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_header_s3 = 3
ARGS_top_random_illegal_header_s3 = +TEST=random_illegal_header
TESTS += top_irq_random_mixed_s1
TOP_top_irq_random_mixed_s1 = fdsp_tb_top
FILES_top_irq_random_mixed_s1 = dv/tb/fdsp_tb.f
SEED_top_irq_random_mixed_s1 = 1
ARGS_top_irq_random_mixed_s1 = +TEST=irq_random_mixed
TESTS += top_irq_random_mixed_s2
TOP_top_irq_random_mixed_s2 = fdsp_tb_top
FILES_top_irq_random_mixed_s2 = dv/tb/fdsp_tb.f
SEED_top_irq_random_mixed_s2 = 2
ARGS_top_irq_random_mixed_s2 = +TEST=irq_random_mixed
TESTS += top_irq_random_mixed_s3
TOP_top_irq_random_mixed_s3 = fdsp_tb_top
FILES_top_irq_random_mixed_s3 = dv/tb/fdsp_tb.f
SEED_top_irq_random_mixed_s3 = 3
ARGS_top_irq_random_mixed_s3 = +TEST=irq_random_mixed
TESTS += top_reset_stores_s1
TOP_top_reset_stores_s1 = fdsp_tb_top
FILES_top_reset_stores_s1 = dv/tb/fdsp_tb.f
SEED_top_reset_stores_s1 = 1
ARGS_top_reset_stores_s1 = +TEST=reset_stores
TESTS += top_reset_stores_s2
TOP_top_reset_stores_s2 = fdsp_tb_top
FILES_top_reset_stores_s2 = dv/tb/fdsp_tb.f
SEED_top_reset_stores_s2 = 2
ARGS_top_reset_stores_s2 = +TEST=reset_stores
TESTS += top_reset_stores_s3
TOP_top_reset_stores_s3 = fdsp_tb_top
FILES_top_reset_stores_s3 = dv/tb/fdsp_tb.f
SEED_top_reset_stores_s3 = 3
ARGS_top_reset_stores_s3 = +TEST=reset_stores
TESTS += top_bnrp_conflict
TOP_top_bnrp_conflict = fdsp_tb_top
FILES_top_bnrp_conflict = dv/tb/fdsp_tb.f
ARGS_top_bnrp_conflict = +TEST=bnrp_conflict
TESTS += top_exc_bnrp_conflict
TOP_top_exc_bnrp_conflict = fdsp_tb_top
FILES_top_exc_bnrp_conflict = dv/tb/fdsp_tb.f
ARGS_top_exc_bnrp_conflict = +TEST=exc_bnrp_conflict
TESTS += top_exc_bnrp_collision
TOP_top_exc_bnrp_collision = fdsp_tb_top
FILES_top_exc_bnrp_collision = dv/tb/fdsp_tb.f
ARGS_top_exc_bnrp_collision = +TEST=exc_bnrp_collision
TESTS += top_nmi_exception
TOP_top_nmi_exception = fdsp_tb_top
FILES_top_nmi_exception = dv/tb/fdsp_tb.f
ARGS_top_nmi_exception = +TEST=nmi_exception
TESTS += top_exception_nmi
TOP_top_exception_nmi = fdsp_tb_top
FILES_top_exception_nmi = dv/tb/fdsp_tb.f
ARGS_top_exception_nmi = +TEST=exception_nmi
TESTS += top_irq_return_target
TOP_top_irq_return_target = fdsp_tb_top
FILES_top_irq_return_target = dv/tb/fdsp_tb.f
ARGS_top_irq_return_target = +TEST=irq_return_target
TESTS += top_efr_internal
TOP_top_efr_internal = fdsp_tb_top
FILES_top_efr_internal = dv/tb/fdsp_tb.f
ARGS_top_efr_internal = +TEST=efr_internal
TESTS += top_irq_return_in_flight
TOP_top_irq_return_in_flight = fdsp_tb_top
FILES_top_irq_return_in_flight = dv/tb/fdsp_tb.f
ARGS_top_irq_return_in_flight = +TEST=irq_return_in_flight

# Release acceptance: state after reset, exception priority, interrupts against pipeline states
TESTS += top_reset_state_s1 top_reset_state_s2 top_reset_state_zero_wait
TOP_top_reset_state_s1 = fdsp_tb_top
FILES_top_reset_state_s1 = dv/tb/fdsp_tb.f
SEED_top_reset_state_s1 = 1
ARGS_top_reset_state_s1 = +TEST=reset_state
TOP_top_reset_state_s2 = fdsp_tb_top
FILES_top_reset_state_s2 = dv/tb/fdsp_tb.f
SEED_top_reset_state_s2 = 2
ARGS_top_reset_state_s2 = +TEST=reset_state
TOP_top_reset_state_zero_wait = fdsp_tb_top
FILES_top_reset_state_zero_wait = dv/tb/fdsp_tb.f
SEED_top_reset_state_zero_wait = 3
ARGS_top_reset_state_zero_wait = +TEST=reset_state +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_exc_priority top_exc_priority_zero_wait
TOP_top_exc_priority = fdsp_tb_top
FILES_top_exc_priority = dv/tb/fdsp_tb.f
ARGS_top_exc_priority = +TEST=exc_priority
TOP_top_exc_priority_zero_wait = fdsp_tb_top
FILES_top_exc_priority_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_exc_priority_zero_wait = +TEST=exc_priority +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_irq_states_s1 top_irq_states_s2 top_irq_states_zero_wait
TOP_top_irq_states_s1 = fdsp_tb_top
FILES_top_irq_states_s1 = dv/tb/fdsp_tb.f
SEED_top_irq_states_s1 = 1
ARGS_top_irq_states_s1 = +TEST=irq_states
TOP_top_irq_states_s2 = fdsp_tb_top
FILES_top_irq_states_s2 = dv/tb/fdsp_tb.f
SEED_top_irq_states_s2 = 2
ARGS_top_irq_states_s2 = +TEST=irq_states
TOP_top_irq_states_zero_wait = fdsp_tb_top
FILES_top_irq_states_zero_wait = dv/tb/fdsp_tb.f
SEED_top_irq_states_zero_wait = 3
ARGS_top_irq_states_zero_wait = +TEST=irq_states +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_undefined_kinds top_undefined_kinds_zero_wait
TOP_top_undefined_kinds = fdsp_tb_top
FILES_top_undefined_kinds = dv/tb/fdsp_tb.f
ARGS_top_undefined_kinds = +TEST=undefined_kinds
TOP_top_undefined_kinds_zero_wait = fdsp_tb_top
FILES_top_undefined_kinds_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_undefined_kinds_zero_wait = +TEST=undefined_kinds +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_control_fields
TOP_top_control_fields = fdsp_tb_top
FILES_top_control_fields = dv/tb/fdsp_tb.f
ARGS_top_control_fields = +TEST=control_fields
TESTS += top_irq_priority_all top_irq_priority_all_zero_wait
TOP_top_irq_priority_all = fdsp_tb_top
FILES_top_irq_priority_all = dv/tb/fdsp_tb.f
ARGS_top_irq_priority_all = +TEST=irq_priority_all
TOP_top_irq_priority_all_zero_wait = fdsp_tb_top
FILES_top_irq_priority_all_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_irq_priority_all_zero_wait = +TEST=irq_priority_all +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_undefined_mvc_to
TOP_top_undefined_mvc_to = fdsp_tb_top
FILES_top_undefined_mvc_to = dv/tb/fdsp_tb.f
ARGS_top_undefined_mvc_to = +TEST=undefined_mvc_to
TESTS += top_predicate_annul
TOP_top_predicate_annul = fdsp_tb_top
FILES_top_predicate_annul = dv/tb/fdsp_tb.f
ARGS_top_predicate_annul = +TEST=predicate_annul
TESTS += top_branch_nop top_branch_nop_zero_wait
TOP_top_branch_nop = fdsp_tb_top
FILES_top_branch_nop = dv/tb/fdsp_tb.f
ARGS_top_branch_nop = +TEST=branch_nop
TOP_top_branch_nop_zero_wait = fdsp_tb_top
FILES_top_branch_nop_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_branch_nop_zero_wait = +TEST=branch_nop +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_control_collision
TOP_top_control_collision = fdsp_tb_top
FILES_top_control_collision = dv/tb/fdsp_tb.f
ARGS_top_control_collision = +TEST=control_collision
TESTS += top_vtb_moved
TOP_top_vtb_moved = fdsp_tb_top
FILES_top_vtb_moved = dv/tb/fdsp_tb.f
ARGS_top_vtb_moved = +TEST=vtb_moved

# Heavy backpressure at every port: grants, data stalls, fetch ready and fetch waits
HEAVY_A = +GRANT_A_PERCENT=15 +GRANT_B_PERCENT=60 +STALL_PERCENT=15 +READY_PERCENT=15 +FETCH_MIN_WAIT=3
HEAVY_B = +GRANT_A_PERCENT=80 +GRANT_B_PERCENT=10 +STALL_PERCENT=10 +READY_PERCENT=25 +FETCH_MIN_WAIT=2
TESTS += top_random_legal_heavy_a top_random_legal_heavy_b
TOP_top_random_legal_heavy_a = fdsp_tb_top
FILES_top_random_legal_heavy_a = dv/tb/fdsp_tb.f
SEED_top_random_legal_heavy_a = 4
ARGS_top_random_legal_heavy_a = +TEST=random_legal $(HEAVY_A)
TOP_top_random_legal_heavy_b = fdsp_tb_top
FILES_top_random_legal_heavy_b = dv/tb/fdsp_tb.f
SEED_top_random_legal_heavy_b = 5
ARGS_top_random_legal_heavy_b = +TEST=random_legal $(HEAVY_B)
TESTS += top_random_fp_circular_heavy_a
TOP_top_random_fp_circular_heavy_a = fdsp_tb_top
FILES_top_random_fp_circular_heavy_a = dv/tb/fdsp_tb.f
SEED_top_random_fp_circular_heavy_a = 4
ARGS_top_random_fp_circular_heavy_a = +TEST=random_fp_circular $(HEAVY_A)
TESTS += top_irq_random_mixed_heavy_a top_irq_random_mixed_heavy_b
TOP_top_irq_random_mixed_heavy_a = fdsp_tb_top
FILES_top_irq_random_mixed_heavy_a = dv/tb/fdsp_tb.f
SEED_top_irq_random_mixed_heavy_a = 4
ARGS_top_irq_random_mixed_heavy_a = +TEST=irq_random_mixed $(HEAVY_A)
TOP_top_irq_random_mixed_heavy_b = fdsp_tb_top
FILES_top_irq_random_mixed_heavy_b = dv/tb/fdsp_tb.f
SEED_top_irq_random_mixed_heavy_b = 5
ARGS_top_irq_random_mixed_heavy_b = +TEST=irq_random_mixed $(HEAVY_B)
TESTS += top_reset_stores_heavy_a top_reset_state_heavy_b top_irq_states_heavy_a
TOP_top_reset_stores_heavy_a = fdsp_tb_top
FILES_top_reset_stores_heavy_a = dv/tb/fdsp_tb.f
SEED_top_reset_stores_heavy_a = 4
ARGS_top_reset_stores_heavy_a = +TEST=reset_stores $(HEAVY_A)
TOP_top_reset_state_heavy_b = fdsp_tb_top
FILES_top_reset_state_heavy_b = dv/tb/fdsp_tb.f
SEED_top_reset_state_heavy_b = 5
ARGS_top_reset_state_heavy_b = +TEST=reset_state $(HEAVY_B) +READY_LOW_IN_RESET
TOP_top_irq_states_heavy_a = fdsp_tb_top
FILES_top_irq_states_heavy_a = dv/tb/fdsp_tb.f
SEED_top_irq_states_heavy_a = 4
ARGS_top_irq_states_heavy_a = +TEST=irq_states $(HEAVY_A)
TESTS += top_reset_irq_s1 top_reset_irq_s2
TOP_top_reset_irq_s1 = fdsp_tb_top
FILES_top_reset_irq_s1 = dv/tb/fdsp_tb.f
SEED_top_reset_irq_s1 = 1
ARGS_top_reset_irq_s1 = +TEST=reset_irq
TOP_top_reset_irq_s2 = fdsp_tb_top
FILES_top_reset_irq_s2 = dv/tb/fdsp_tb.f
SEED_top_reset_irq_s2 = 2
ARGS_top_reset_irq_s2 = +TEST=reset_irq
TESTS += top_encodings
TOP_top_encodings = fdsp_tb_top
FILES_top_encodings = dv/tb/fdsp_tb.f
ARGS_top_encodings = +TEST=encodings

# Long-run mixes, kept at fixed seeds
STRESS_SLOW_DATA := +GRANT_A_PERCENT=30 +GRANT_B_PERCENT=30 +STALL_PERCENT=15 +DATA_MAX_WAIT=12 \
  +GRANT_HOLD_PERCENT=3 +GRANT_HOLD_MAX=60
STRESS_MAX_WAIT := +GRANT_A_PERCENT=10 +GRANT_B_PERCENT=10 +STALL_PERCENT=30 +DATA_MAX_WAIT=30 \
  +GRANT_HOLD_PERCENT=5 +GRANT_HOLD_MAX=200 +READY_PERCENT=10 +FETCH_MAX_WAIT=40
TESTS += top_random_shared_s1
TOP_top_random_shared_s1 = fdsp_tb_top
FILES_top_random_shared_s1 = dv/tb/fdsp_tb.f
SEED_top_random_shared_s1 = 1
ARGS_top_random_shared_s1 = +TEST=random_shared
TESTS += top_random_shared_slow_s2
TOP_top_random_shared_slow_s2 = fdsp_tb_top
FILES_top_random_shared_slow_s2 = dv/tb/fdsp_tb.f
SEED_top_random_shared_slow_s2 = 2
ARGS_top_random_shared_slow_s2 = +TEST=random_shared $(STRESS_SLOW_DATA)
TESTS += top_reset_placed_s1
TOP_top_reset_placed_s1 = fdsp_tb_top
FILES_top_reset_placed_s1 = dv/tb/fdsp_tb.f
SEED_top_reset_placed_s1 = 1
ARGS_top_reset_placed_s1 = +TEST=reset_placed
TESTS += top_reset_placed_s2
TOP_top_reset_placed_s2 = fdsp_tb_top
FILES_top_reset_placed_s2 = dv/tb/fdsp_tb.f
SEED_top_reset_placed_s2 = 2
ARGS_top_reset_placed_s2 = +TEST=reset_placed
TESTS += top_irq_m_chain_s1
TOP_top_irq_m_chain_s1 = fdsp_tb_top
FILES_top_irq_m_chain_s1 = dv/tb/fdsp_tb.f
SEED_top_irq_m_chain_s1 = 1
ARGS_top_irq_m_chain_s1 = +TEST=irq_m_chain
TESTS += top_irq_illegal_random_s1
TOP_top_irq_illegal_random_s1 = fdsp_tb_top
FILES_top_irq_illegal_random_s1 = dv/tb/fdsp_tb.f
SEED_top_irq_illegal_random_s1 = 1
ARGS_top_irq_illegal_random_s1 = +TEST=irq_illegal_random
TESTS += top_random_fp_circular_slow_s1
TOP_top_random_fp_circular_slow_s1 = fdsp_tb_top
FILES_top_random_fp_circular_slow_s1 = dv/tb/fdsp_tb.f
SEED_top_random_fp_circular_slow_s1 = 1
ARGS_top_random_fp_circular_slow_s1 = +TEST=random_fp_circular $(STRESS_SLOW_DATA)
TESTS += top_random_legal_m_max_wait_s1
TOP_top_random_legal_m_max_wait_s1 = fdsp_tb_top
FILES_top_random_legal_m_max_wait_s1 = dv/tb/fdsp_tb.f
SEED_top_random_legal_m_max_wait_s1 = 1
ARGS_top_random_legal_m_max_wait_s1 = +TEST=random_legal_m $(STRESS_MAX_WAIT)
TESTS += top_random_legal_branches_s1
TOP_top_random_legal_branches_s1 = fdsp_tb_top
FILES_top_random_legal_branches_s1 = dv/tb/fdsp_tb.f
SEED_top_random_legal_branches_s1 = 1
ARGS_top_random_legal_branches_s1 = +TEST=random_legal +BRANCH_PERCENT=40
TESTS += top_irq_random_mixed_zero_wait_s2017
TOP_top_irq_random_mixed_zero_wait_s2017 = fdsp_tb_top
FILES_top_irq_random_mixed_zero_wait_s2017 = dv/tb/fdsp_tb.f
SEED_top_irq_random_mixed_zero_wait_s2017 = 2017
ARGS_top_irq_random_mixed_zero_wait_s2017 = +TEST=irq_random_mixed +FETCH_WAIT=zero +DATA_WAIT=zero

# Undefined MVC writes, from a long-run seed and directed
TESTS += top_random_illegal_s1000
TOP_top_random_illegal_s1000 = fdsp_tb_top
FILES_top_random_illegal_s1000 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_s1000 = 1000
ARGS_top_random_illegal_s1000 = +TEST=random_illegal
TESTS += top_mvc_undefined
TOP_top_mvc_undefined = fdsp_tb_top
FILES_top_mvc_undefined = dv/tb/fdsp_tb.f
ARGS_top_mvc_undefined = +TEST=mvc_undefined

# Release review: resets inside handlers, edges during exception entry, A and B accesses
# that meet in one packet, load data in E5
TESTS += top_reset_handlers_s1 top_reset_handlers_s2 top_reset_handlers_zero_wait
TESTS += top_reset_handlers_slow_grant
TOP_top_reset_handlers_s1 = fdsp_tb_top
FILES_top_reset_handlers_s1 = dv/tb/fdsp_tb.f
SEED_top_reset_handlers_s1 = 1
ARGS_top_reset_handlers_s1 = +TEST=reset_handlers
TOP_top_reset_handlers_s2 = fdsp_tb_top
FILES_top_reset_handlers_s2 = dv/tb/fdsp_tb.f
SEED_top_reset_handlers_s2 = 2
ARGS_top_reset_handlers_s2 = +TEST=reset_handlers
TOP_top_reset_handlers_zero_wait = fdsp_tb_top
FILES_top_reset_handlers_zero_wait = dv/tb/fdsp_tb.f
SEED_top_reset_handlers_zero_wait = 3
ARGS_top_reset_handlers_zero_wait = +TEST=reset_handlers +reset_edge_transfers +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_reset_handlers_slow_grant = fdsp_tb_top
FILES_top_reset_handlers_slow_grant = dv/tb/fdsp_tb.f
SEED_top_reset_handlers_slow_grant = 4
ARGS_top_reset_handlers_slow_grant = +TEST=reset_handlers +GRANT_A_PERCENT=25 +GRANT_B_PERCENT=25
TESTS += top_exc_entry_edges_zero_wait top_exc_entry_edges_s1
TOP_top_exc_entry_edges_zero_wait = fdsp_tb_top
FILES_top_exc_entry_edges_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_exc_entry_edges_zero_wait = +TEST=exc_entry_edges +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_exc_entry_edges_s1 = fdsp_tb_top
FILES_top_exc_entry_edges_s1 = dv/tb/fdsp_tb.f
SEED_top_exc_entry_edges_s1 = 1
ARGS_top_exc_entry_edges_s1 = +TEST=exc_entry_edges
TESTS += top_nmi_first_exception top_nmi_first_exception_zero_wait
TOP_top_nmi_first_exception = fdsp_tb_top
FILES_top_nmi_first_exception = dv/tb/fdsp_tb.f
ARGS_top_nmi_first_exception = +TEST=nmi_first_exception
TOP_top_nmi_first_exception_zero_wait = fdsp_tb_top
FILES_top_nmi_first_exception_zero_wait = dv/tb/fdsp_tb.f
ARGS_top_nmi_first_exception_zero_wait = +TEST=nmi_first_exception +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_port_overlap_zero_wait_s1 top_port_overlap_zero_wait_s2 top_port_overlap_s3
TOP_top_port_overlap_zero_wait_s1 = fdsp_tb_top
FILES_top_port_overlap_zero_wait_s1 = dv/tb/fdsp_tb.f
SEED_top_port_overlap_zero_wait_s1 = 1
ARGS_top_port_overlap_zero_wait_s1 = +TEST=port_overlap +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_port_overlap_zero_wait_s2 = fdsp_tb_top
FILES_top_port_overlap_zero_wait_s2 = dv/tb/fdsp_tb.f
SEED_top_port_overlap_zero_wait_s2 = 2
ARGS_top_port_overlap_zero_wait_s2 = +TEST=port_overlap +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_port_overlap_s3 = fdsp_tb_top
FILES_top_port_overlap_s3 = dv/tb/fdsp_tb.f
SEED_top_port_overlap_s3 = 3
ARGS_top_port_overlap_s3 = +TEST=port_overlap
TESTS += top_load_e3 top_load_e4 top_load_e5 top_load_e6
TOP_top_load_e3 = fdsp_tb_top
FILES_top_load_e3 = dv/tb/fdsp_tb.f
ARGS_top_load_e3 = +TEST=load_e5 +DATA_FIXED_WAIT=1
TOP_top_load_e4 = fdsp_tb_top
FILES_top_load_e4 = dv/tb/fdsp_tb.f
ARGS_top_load_e4 = +TEST=load_e5 +DATA_FIXED_WAIT=2
TOP_top_load_e5 = fdsp_tb_top
FILES_top_load_e5 = dv/tb/fdsp_tb.f
ARGS_top_load_e5 = +TEST=load_e5 +DATA_FIXED_WAIT=3
TOP_top_load_e6 = fdsp_tb_top
FILES_top_load_e6 = dv/tb/fdsp_tb.f
ARGS_top_load_e6 = +TEST=load_e5 +DATA_FIXED_WAIT=4

# Random branches to any packet start, with fixed seeds
TESTS += top_random_flow_s1 top_random_flow_s2 top_random_flow_zero_wait_s3
TOP_top_random_flow_s1 = fdsp_tb_top
FILES_top_random_flow_s1 = dv/tb/fdsp_tb.f
SEED_top_random_flow_s1 = 1
ARGS_top_random_flow_s1 = +TEST=random_flow
TOP_top_random_flow_s2 = fdsp_tb_top
FILES_top_random_flow_s2 = dv/tb/fdsp_tb.f
SEED_top_random_flow_s2 = 2
ARGS_top_random_flow_s2 = +TEST=random_flow
TOP_top_random_flow_zero_wait_s3 = fdsp_tb_top
FILES_top_random_flow_zero_wait_s3 = dv/tb/fdsp_tb.f
SEED_top_random_flow_zero_wait_s3 = 3
ARGS_top_random_flow_zero_wait_s3 = +TEST=random_flow +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_random_flow_loops_s4 top_random_layouts_free_s5
TOP_top_random_flow_loops_s4 = fdsp_tb_top
FILES_top_random_flow_loops_s4 = dv/tb/fdsp_tb.f
SEED_top_random_flow_loops_s4 = 4
ARGS_top_random_flow_loops_s4 = +TEST=random_flow +BACKWARD_PERCENT=80 +FUEL=60 +BRANCH_PERCENT=40
TOP_top_random_layouts_free_s5 = fdsp_tb_top
FILES_top_random_layouts_free_s5 = dv/tb/fdsp_tb.f
SEED_top_random_layouts_free_s5 = 5
ARGS_top_random_layouts_free_s5 = +TEST=random_layouts +FREE_BRANCHES=1 +BRANCH_PERCENT=20

# Random branches with measured loops in zero-wait memories, and with random interrupt edges
TESTS += top_random_flow_zero_wait_s6 top_random_flow_irq_s1 top_random_flow_irq_zero_wait_s2
TOP_top_random_flow_zero_wait_s6 = fdsp_tb_top
FILES_top_random_flow_zero_wait_s6 = dv/tb/fdsp_tb.f
SEED_top_random_flow_zero_wait_s6 = 6
ARGS_top_random_flow_zero_wait_s6 = +TEST=random_flow +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_random_flow_irq_s1 = fdsp_tb_top
FILES_top_random_flow_irq_s1 = dv/tb/fdsp_tb.f
SEED_top_random_flow_irq_s1 = 1
ARGS_top_random_flow_irq_s1 = +TEST=random_flow_irq
TOP_top_random_flow_irq_zero_wait_s2 = fdsp_tb_top
FILES_top_random_flow_irq_zero_wait_s2 = dv/tb/fdsp_tb.f
SEED_top_random_flow_irq_zero_wait_s2 = 2
ARGS_top_random_flow_irq_zero_wait_s2 = +TEST=random_flow_irq +FETCH_WAIT=zero +DATA_WAIT=zero

# Seeds of random_flow_irq from long runs that take too few interrupts, kept as known failures
TESTS += top_random_flow_irq_s28 top_random_flow_irq_zero_wait_s35
TOP_top_random_flow_irq_s28 = fdsp_tb_top
FILES_top_random_flow_irq_s28 = dv/tb/fdsp_tb.f
SEED_top_random_flow_irq_s28 = 28
ARGS_top_random_flow_irq_s28 = +TEST=random_flow_irq
TOP_top_random_flow_irq_zero_wait_s35 = fdsp_tb_top
FILES_top_random_flow_irq_zero_wait_s35 = dv/tb/fdsp_tb.f
SEED_top_random_flow_irq_zero_wait_s35 = 35
ARGS_top_random_flow_irq_zero_wait_s35 = +TEST=random_flow_irq +FETCH_WAIT=zero +DATA_WAIT=zero

# Loop rate with zero-wait memories: loops of 6, 7, 9, 12, 16 and 24 packets of 1, 4, 7 and 8
# instructions at eight start words, and a six-packet loop of full fetch packets
TESTS += top_loop_rate_n6 top_loop_rate_n7 top_loop_rate_n9 top_loop_rate_n12 top_loop_rate_aligned
TOP_top_loop_rate_n6 = fdsp_tb_top
FILES_top_loop_rate_n6 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_n6 = +TEST=loop_rate_n6 +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_n7 = fdsp_tb_top
FILES_top_loop_rate_n7 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_n7 = +TEST=loop_rate_n7 +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_n9 = fdsp_tb_top
FILES_top_loop_rate_n9 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_n9 = +TEST=loop_rate_n9 +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_n12 = fdsp_tb_top
FILES_top_loop_rate_n12 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_n12 = +TEST=loop_rate_n12 +FETCH_WAIT=zero +DATA_WAIT=zero
TESTS += top_loop_rate_n16 top_loop_rate_n24
TOP_top_loop_rate_n16 = fdsp_tb_top
FILES_top_loop_rate_n16 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_n16 = +TEST=loop_rate_n16 +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_n24 = fdsp_tb_top
FILES_top_loop_rate_n24 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_n24 = +TEST=loop_rate_n24 +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_aligned = fdsp_tb_top
FILES_top_loop_rate_aligned = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_aligned = +TEST=loop_rate_aligned +FETCH_WAIT=zero +DATA_WAIT=zero

# The loop-rate programs on the reference model alone, where every iteration takes N cycles
TESTS += alone_loop_rate_n6 alone_loop_rate_n7 alone_loop_rate_n9 alone_loop_rate_n12
TOP_alone_loop_rate_n6 = fdsp_model_alone
FILES_alone_loop_rate_n6 = dv/tests/model_alone.f
ARGS_alone_loop_rate_n6 = +TEST=loop_rate_n6 +EXACT_RATE
TOP_alone_loop_rate_n7 = fdsp_model_alone
FILES_alone_loop_rate_n7 = dv/tests/model_alone.f
ARGS_alone_loop_rate_n7 = +TEST=loop_rate_n7 +EXACT_RATE
TOP_alone_loop_rate_n9 = fdsp_model_alone
FILES_alone_loop_rate_n9 = dv/tests/model_alone.f
ARGS_alone_loop_rate_n9 = +TEST=loop_rate_n9 +EXACT_RATE
TESTS += alone_loop_rate_n16 alone_loop_rate_n24
TOP_alone_loop_rate_n16 = fdsp_model_alone
FILES_alone_loop_rate_n16 = dv/tests/model_alone.f
ARGS_alone_loop_rate_n16 = +TEST=loop_rate_n16 +EXACT_RATE
TOP_alone_loop_rate_n24 = fdsp_model_alone
FILES_alone_loop_rate_n24 = dv/tests/model_alone.f
ARGS_alone_loop_rate_n24 = +TEST=loop_rate_n24 +EXACT_RATE
TOP_alone_loop_rate_n12 = fdsp_model_alone
FILES_alone_loop_rate_n12 = dv/tests/model_alone.f
ARGS_alone_loop_rate_n12 = +TEST=loop_rate_n12 +EXACT_RATE

# Loop rate with zero-wait memories in fetch packets with headers: loops of 6, 7 and 9 packets of
# 2, 5 and 8 slots at six start words and halfwords, laid out as compact pairs wherever they fit,
# as pairs and 32-bit words in turn, with one pair a fetch packet, or alternating with plain fetch
# packets
TESTS += top_loop_rate_compact_n6 top_loop_rate_compact_n7 top_loop_rate_compact_n9
TOP_top_loop_rate_compact_n6 = fdsp_tb_top
FILES_top_loop_rate_compact_n6 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_compact_n6 = +TEST=loop_rate_compact_n6 +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_compact_n7 = fdsp_tb_top
FILES_top_loop_rate_compact_n7 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_compact_n7 = +TEST=loop_rate_compact_n7 +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_compact_n9 = fdsp_tb_top
FILES_top_loop_rate_compact_n9 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_compact_n9 = +TEST=loop_rate_compact_n9 +FETCH_WAIT=zero +DATA_WAIT=zero

# The same programs on the reference model alone, held to exactly N cycles an iteration
TESTS += alone_loop_rate_compact_n6 alone_loop_rate_compact_n7 alone_loop_rate_compact_n9
TOP_alone_loop_rate_compact_n6 = fdsp_model_alone
FILES_alone_loop_rate_compact_n6 = dv/tests/model_alone.f
ARGS_alone_loop_rate_compact_n6 = +TEST=loop_rate_compact_n6 +EXACT_RATE
TOP_alone_loop_rate_compact_n7 = fdsp_model_alone
FILES_alone_loop_rate_compact_n7 = dv/tests/model_alone.f
ARGS_alone_loop_rate_compact_n7 = +TEST=loop_rate_compact_n7 +EXACT_RATE
TOP_alone_loop_rate_compact_n9 = fdsp_model_alone
FILES_alone_loop_rate_compact_n9 = dv/tests/model_alone.f
ARGS_alone_loop_rate_compact_n9 = +TEST=loop_rate_compact_n9 +EXACT_RATE

# Loop rate with zero-wait memories in random layouts: 24 loops a seed of 6 to 24 packets of 1 to 8
# slots, from random start words and halfwords, in plain and header fetch packets with 32-bit words
# and compact pairs
TESTS += top_loop_rate_random_s1 top_loop_rate_random_s2 top_loop_rate_random_s3 top_loop_rate_random_s4
TOP_top_loop_rate_random_s1 = fdsp_tb_top
FILES_top_loop_rate_random_s1 = dv/tb/fdsp_tb.f
SEED_top_loop_rate_random_s1 = 1
ARGS_top_loop_rate_random_s1 = +TEST=loop_rate_random +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_random_s2 = fdsp_tb_top
FILES_top_loop_rate_random_s2 = dv/tb/fdsp_tb.f
SEED_top_loop_rate_random_s2 = 2
ARGS_top_loop_rate_random_s2 = +TEST=loop_rate_random +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_random_s3 = fdsp_tb_top
FILES_top_loop_rate_random_s3 = dv/tb/fdsp_tb.f
SEED_top_loop_rate_random_s3 = 3
ARGS_top_loop_rate_random_s3 = +TEST=loop_rate_random +FETCH_WAIT=zero +DATA_WAIT=zero
TOP_top_loop_rate_random_s4 = fdsp_tb_top
FILES_top_loop_rate_random_s4 = dv/tb/fdsp_tb.f
SEED_top_loop_rate_random_s4 = 4
ARGS_top_loop_rate_random_s4 = +TEST=loop_rate_random +FETCH_WAIT=zero +DATA_WAIT=zero

# A 16-packet loop of packets of 8 8 5 8 4 4 6 5 3 7 1 1 1 7 1 6 slots from word 5, in each of the
# four fixed layouts
TESTS += top_loop_rate_directed_n16
TOP_top_loop_rate_directed_n16 = fdsp_tb_top
FILES_top_loop_rate_directed_n16 = dv/tb/fdsp_tb.f
ARGS_top_loop_rate_directed_n16 = +TEST=loop_rate_directed_n16 +FETCH_WAIT=zero +DATA_WAIT=zero

# The same programs on the reference model alone, held to exactly N cycles an iteration
TESTS += alone_loop_rate_random_s1 alone_loop_rate_random_s2 alone_loop_rate_random_s3
TESTS += alone_loop_rate_random_s4 alone_loop_rate_directed_n16
TOP_alone_loop_rate_random_s1 = fdsp_model_alone
FILES_alone_loop_rate_random_s1 = dv/tests/model_alone.f
SEED_alone_loop_rate_random_s1 = 1
ARGS_alone_loop_rate_random_s1 = +TEST=loop_rate_random +EXACT_RATE
TOP_alone_loop_rate_random_s2 = fdsp_model_alone
FILES_alone_loop_rate_random_s2 = dv/tests/model_alone.f
SEED_alone_loop_rate_random_s2 = 2
ARGS_alone_loop_rate_random_s2 = +TEST=loop_rate_random +EXACT_RATE
TOP_alone_loop_rate_random_s3 = fdsp_model_alone
FILES_alone_loop_rate_random_s3 = dv/tests/model_alone.f
SEED_alone_loop_rate_random_s3 = 3
ARGS_alone_loop_rate_random_s3 = +TEST=loop_rate_random +EXACT_RATE
TOP_alone_loop_rate_random_s4 = fdsp_model_alone
FILES_alone_loop_rate_random_s4 = dv/tests/model_alone.f
SEED_alone_loop_rate_random_s4 = 4
ARGS_alone_loop_rate_random_s4 = +TEST=loop_rate_random +EXACT_RATE
TOP_alone_loop_rate_directed_n16 = fdsp_model_alone
FILES_alone_loop_rate_directed_n16 = dv/tests/model_alone.f
ARGS_alone_loop_rate_directed_n16 = +TEST=loop_rate_directed_n16 +EXACT_RATE

# Illegal programs under program-memory waits of 1 to 3 cycles and request ready at 40%, 55% and
# 70%, with branches into a region of layout-0 headers, and with the header packets alone
PM_WAIT = +FETCH_MIN_WAIT=1 +FETCH_MAX_WAIT=3
TESTS += top_random_illegal_region_pm_wait_s1 top_random_illegal_region_pm_wait_s2
TESTS += top_random_illegal_region_pm_wait_s3 top_random_illegal_header_pm_wait_s4
TOP_top_random_illegal_region_pm_wait_s1 = fdsp_tb_top
FILES_top_random_illegal_region_pm_wait_s1 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_region_pm_wait_s1 = 1
ARGS_top_random_illegal_region_pm_wait_s1 = +TEST=random_illegal_region +READY_PERCENT=40 $(PM_WAIT)
TOP_top_random_illegal_region_pm_wait_s2 = fdsp_tb_top
FILES_top_random_illegal_region_pm_wait_s2 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_region_pm_wait_s2 = 2
ARGS_top_random_illegal_region_pm_wait_s2 = +TEST=random_illegal_region +READY_PERCENT=55 $(PM_WAIT)
TOP_top_random_illegal_region_pm_wait_s3 = fdsp_tb_top
FILES_top_random_illegal_region_pm_wait_s3 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_region_pm_wait_s3 = 3
ARGS_top_random_illegal_region_pm_wait_s3 = +TEST=random_illegal_region +READY_PERCENT=70 $(PM_WAIT)
TOP_top_random_illegal_header_pm_wait_s4 = fdsp_tb_top
FILES_top_random_illegal_header_pm_wait_s4 = dv/tb/fdsp_tb.f
SEED_top_random_illegal_header_pm_wait_s4 = 4
ARGS_top_random_illegal_header_pm_wait_s4 = +TEST=random_illegal_header +READY_PERCENT=40 $(PM_WAIT)
