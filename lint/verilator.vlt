`verilator_config

// Waivers, each with its reason above it

// The package holds the sizes of every build and constants that only the
// testbench reads, so each build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cs_pkg.sv"
