#!/usr/bin/env bash
# Projection planner unit tests
source "$(dirname "$0")/../unit.sh"

files=("$rtl/fst_pkg.sv" "$rtl/fst_plan_pkg.sv" "$rtl/fst_ram_1r1w.sv" "$rtl/fst_fifo.sv"
  "$rtl/fst_plan_fetch.sv" "$rtl/fst_plan_proj.sv" "$rtl/fst_plan_emit.sv" "$rtl/fst_plan.sv"
  "$tb/tb_plan.sv")

# Both fields, frames up to 512 pixels wide
testbench bidir tb_plan -GBIDIR_EN=1 -GMAX_WIDTH=512 "${files[@]}"
run bidir zero 1
run bidir field 2
run bidir field 3
run bidir field 4
run bidir mixed 5
run bidir err 6
run bidir err 7

# Forward field only
testbench fwd tb_plan -GBIDIR_EN=0 -GMAX_WIDTH=512 "${files[@]}"
run fwd field 8
run fwd mixed 9

# Full width
testbench full tb_plan -GBIDIR_EN=1 -GMAX_WIDTH=3840 "${files[@]}"
run full wide 10

run_selected "$@"
