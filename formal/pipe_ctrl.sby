[tasks]
entry collision: pdr
stall registers internal_error: kinduction

[options]
mode prove
kinduction: depth 5

[engines]
pdr: abc pdr
kinduction: smtbmc bitwuzla

[script]
entry: read_slang -D FORMAL --unroll-limit=100000 --top fdsp_pipe_ctrl_formal -G CHECK_ENTRY=1 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
stall: read_slang -D FORMAL --unroll-limit=100000 --top fdsp_pipe_ctrl_formal -G CHECK_STALL=1 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
registers: read_slang -D FORMAL --unroll-limit=100000 --top fdsp_pipe_ctrl_formal -G CHECK_REGISTERS=1 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
internal_error: read_slang -D FORMAL --unroll-limit=100000 --top fdsp_pipe_ctrl_formal -G CHECK_INTERNAL_ERROR=1 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
collision: read_slang -D FORMAL --unroll-limit=100000 --top fdsp_pipe_ctrl_formal -G CHECK_COLLISION=1 -G UNITS=46 -G REG_BITS=2 -F rtl/fdsp_cluster.f -F formal/fdsp_formal.f
prep -top fdsp_pipe_ctrl_formal

[files]
rtl ../rtl
formal ../formal
dv/unit/common/fdsp_packet_decode.sv ../dv/unit/common/fdsp_packet_decode.sv
