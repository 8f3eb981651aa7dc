[tasks]
p0 prove
p1 prove
p2 prove
p3 prove
p4 prove
p5 prove
p6 prove
p7 prove
p8 prove
p9 prove
p10 prove
p11 prove
p12 prove
p13 prove
p14 prove
p15 prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 5

[engines]
smtbmc bitwuzla

[script]
p0: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=0 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p1: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=1 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p2: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=2 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p3: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=3 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p4: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=4 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p5: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=5 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p6: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=6 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p7: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=7 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p8: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=8 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p9: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=9 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p10: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=10 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p11: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=11 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p12: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=12 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p13: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=13 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p14: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=14 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
p15: read_slang -D FORMAL --top fdsp_dispatch_formal -G POINTER=15 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
cover: read_slang -D FORMAL --top fdsp_dispatch_formal -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
prep -flatten -top fdsp_dispatch_formal

[files]
rtl ../rtl
formal ../formal
dv/unit/common/fdsp_packet_decode.sv ../dv/unit/common/fdsp_packet_decode.sv
