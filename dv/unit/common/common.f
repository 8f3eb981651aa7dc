fdsp_predecode_pkg.sv
