# .M multiplier tile, unchanged (gold.v) against a mutated copy (gate.v)

# Read the elaborated netlists
[gold]
read_verilog -icells gold.v
prep -top fdsp_m_tile_equiv

[gate]
read_verilog -icells gate.v
prep -top fdsp_m_tile_equiv

# Match named nets only. The numbered names shift as soon as the two netlists differ, and a wrong
# match stopped the partition of a known unequal copy. Without any internal match the proof of
# the multiplier did not finish in ten minutes.
[match *]
gold-nomatch _*
gate-nomatch _*

# The tile has no state, so each partition is proved combinationally
[strategy sat]
use sat
depth 1
