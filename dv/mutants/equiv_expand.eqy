# Packet expansion, unchanged (gold.v) against a mutated copy (gate.v)

# Read the elaborated netlists
[gold]
read_verilog -icells gold.v
prep -top fdsp_expand_equiv
memory_map

[gate]
read_verilog -icells gate.v
prep -top fdsp_expand_equiv
memory_map

# Match named nets and registers only, because the numbered names shift as soon as the two
# netlists differ. The matched registers are the cut points of the proof.
[match *]
gold-nomatch _*
gate-nomatch _*

# Prove all outputs in one partition. One partition per output bit gave over 30,000 of them,
# too many to finish within the time of the mutant run. Note that the one partition did not
# finish in eight minutes either, on mutant m105, whose netlist is identical to the design's
# and so never reaches this proof.
[collect *]
group *

[strategy sat]
use sat
depth 1
