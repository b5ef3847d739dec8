`verilator_config

// Waivers of the buffer manager, each with its reason above it

// The package holds the sizes of every build, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/bm/cs_bm_pkg.sv"
