`verilator_config
// The enable latch of the clock-gate wrapper is intended
lint_off -rule LATCH -file "*/fst_clkgate.sv"
// Package constants also serve the register header and the testbench, so not every one is used in RTL
lint_off -rule UNUSEDPARAM -file "*/fst_pkg.sv"
