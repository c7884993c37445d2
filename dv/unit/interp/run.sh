#!/usr/bin/env bash
# Interpolator and output stage unit tests
source "$(dirname "$0")/../unit.sh"

files=("$rtl/fst_pkg.sv" "$rtl/fst_clkgate.sv" "$rtl/fst_ram_1r1w.sv" "$rtl/fst_fifo.sv"
  "$rtl/fst_axi_slice.sv" "$rtl/fst_interp_bilinear.sv" "$rtl/fst_interp_mode.sv"
  "$rtl/fst_interp_blend.sv" "$rtl/fst_interp.sv" "$rtl/fst_out.sv" "$tb/tb_interp.sv"
  "$tb/interp_ref.c" -CFLAGS -O1)

# The testbench runs one random test, so each build names it after itself
testbench cmf1 tb_interp -GCMF_EN=1 -GFIFO_DEPTH=32 "${files[@]}"
run cmf1 cmf1 1
run cmf1 cmf1 2
run cmf1 cmf1 3

testbench cmf0 tb_interp -GCMF_EN=0 -GFIFO_DEPTH=32 "${files[@]}"
run cmf0 cmf0 1
run cmf0 cmf0 2

testbench cmf1_deep tb_interp -GCMF_EN=1 -GFIFO_DEPTH=256 "${files[@]}"
run cmf1_deep cmf1_deep 4

run_selected "$@"
