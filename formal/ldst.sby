[tasks]
a
b

[options]
mode prove

[engines]
abc pdr

[script]
a: read_slang -D FORMAL --top fdsp_ldst_formal -G SLOT=fdsp_pkg::SLOT_D1 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
b: read_slang -D FORMAL --top fdsp_ldst_formal -G SLOT=fdsp_pkg::SLOT_D2 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
prep -top fdsp_ldst_formal

[files]
rtl ../rtl
formal ../formal
dv/unit/common/fdsp_packet_decode.sv ../dv/unit/common/fdsp_packet_decode.sv
