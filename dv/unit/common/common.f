fdsp_predecode_pkg.sv
fdsp_packet_decode.sv
