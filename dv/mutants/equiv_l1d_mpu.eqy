# Protection check, unchanged (gold.v) against a mutated copy (gate.v)

# Read the elaborated netlists
[gold]
read_verilog -icells gold.v
prep -top fdsp_l1d_mpu_equiv
memory_map

[gate]
read_verilog -icells gate.v
prep -top fdsp_l1d_mpu_equiv
memory_map

# Match the ports alone. The unit is combinational, so its inner nets need not match, and a
# mutation of a net that no output reads must not count as a difference.
[match *]
gold-nomatch _*
gate-nomatch _*
gold-nomatch u_mpu.*
gate-nomatch u_mpu.*

[strategy sat]
use sat
depth 1
