-F ../dv/tb/fdsp_tb.f
fdsp_latency_checker.sv
fdsp_access_checker.sv
fdsp_commit_checker.sv
fdsp_dispatch_order_checker.sv
fdsp_entry_checker.sv
fdsp_control_checker.sv
fdsp_stall_checker.sv
fdsp_collision_checker.sv
fdsp_collision_checkers.sv
fdsp_formal_bind.sv
