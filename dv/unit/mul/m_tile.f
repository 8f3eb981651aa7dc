../../../rtl/fdsp_pkg.sv
../../../rtl/fdsp_m_tile.sv
fdsp_m_tile_tb.sv
