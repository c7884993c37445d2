# Elaboration check for one build: fails on a latch outside fst_clkgate, a combinational
# loop, or an undriven or multiply driven net.
set filelist $::env(FILELIST)
set params [expr {[info exists ::env(PARAMS)] ? $::env(PARAMS) : ""}]
set top [expr {[info exists ::env(TOP)] ? $::env(TOP) : "fst_frc_top"}]
if {[info exists ::env(LOG)]} { yosys tee -q -o $::env(LOG) log "elab $filelist $params" }

yosys read_slang --keep-hierarchy --top $top -f $filelist {*}$params
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# the enable latch of the clock-gate wrapper is the only latch allowed
yosys select -assert-none */t:\$*latch* fst_clkgate*/* %d

# loops that cross module boundaries show only after flattening
yosys flatten
yosys opt_clean
yosys check -assert
yosys log "elab: $top $params clean"
