#!/usr/bin/env bash
# Planner and tile cache unit tests
source "$(dirname "$0")/../unit.sh"

files=("$rtl/fst_pkg.sv" "$rtl/fst_plan_pkg.sv" "$rtl/fst_ram_1r1w.sv" "$rtl/fst_fifo.sv"
  "$rtl/fst_clkgate.sv" "$rtl/fst_plan_fetch.sv" "$rtl/fst_plan_proj.sv" "$rtl/fst_plan_emit.sv"
  "$rtl/fst_plan.sv" "$rtl/fst_tcache_tags.sv" "$rtl/fst_tcache_fill.sv" "$rtl/fst_tcache_data.sv"
  "$rtl/fst_tcache_parts.sv" "$rtl/fst_tcache.sv" "$tb/tb_tcache.sv")

# Full-size cache
testbench full tb_tcache -GMAX_WIDTH=3840 "${files[@]}"
run full zero 1
run full zero 2
run full perf 3
run full vec 4
run full vec 11
run full err 5
run full err 12
run full reset 10

# Four sets of four ways, so every way of a set gets pinned
testbench small tb_tcache -GMAX_WIDTH=256 "${files[@]}"
run small zero 6
run small pin 7
run small pin 8
run small pin 13
run small pin 14
run small err 9
run small err 15

run_selected "$@"
