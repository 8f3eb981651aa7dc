-F fdsp_l1d_tb.f
fdsp_l1d_cover.sv
