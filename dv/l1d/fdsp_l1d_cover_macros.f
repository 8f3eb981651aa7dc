-F fdsp_l1d_tb_macros.f
fdsp_l1d_cover.sv
