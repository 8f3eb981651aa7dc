# Controller registers, unchanged (gold.v) against a mutated copy (gate.v)

# Read the elaborated netlists
[gold]
read_verilog -icells gold.v
prep -top fdsp_l1d_regs_equiv
memory_map

[gate]
read_verilog -icells gate.v
prep -top fdsp_l1d_regs_equiv
memory_map

# Match named nets and registers only, because the numbered names shift as soon as the two
# netlists differ. The matched registers are the cut points of the proof.
[match *]
gold-nomatch _*
gate-nomatch _*

[strategy sat]
use sat
depth 1
