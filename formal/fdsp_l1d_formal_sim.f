-F ../dv/l1d/fdsp_l1d_tb.f
fdsp_l1d_order_checker.sv
fdsp_l1d_formal_bind.sv
