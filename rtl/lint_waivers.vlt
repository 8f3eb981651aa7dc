`verilator_config
// Lint waivers for Verilator, each with its reason above it

// The controller package's address helpers take whole doubleword addresses and byte enables, as
// the ports carry them, and each reads only its own field
lint_off -rule UNUSEDSIGNAL -file "*/fdsp_l1d_pkg.sv" -match "Bits of function variable are not used: '*'*"
