+define+FDSP_RAM_MACROS
-F ../macros/macros.f
-F fdsp_l1d_tb.f
