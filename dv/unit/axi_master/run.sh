#!/usr/bin/env bash
# AXI master and storage wrapper unit tests
source "$(dirname "$0")/../unit.sh"

files=("$rtl/fst_pkg.sv" "$rtl/fst_clkgate.sv" "$rtl/fst_ram_1p.sv" "$rtl/fst_ram_1r1w.sv"
  "$rtl/fst_fifo.sv" "$rtl/fst_axi_slice.sv" "$rtl/fst_axi_rd.sv" "$rtl/fst_axi_wr.sv"
  "$rtl/fst_axi_master.sv")

# Storage wrappers used by the master
testbench storage tb_storage "${files[@]}" "$tb/tb_storage.sv"
run storage storage 1
run storage storage 2

# The same with the RAMs over 4,096 bits built from macro models
testbench macros tb_storage +define+FST_RAM_MACROS "${files[@]}" "$tb/asap7_macro_models.sv" \
  "$tb/tb_storage.sv"
run macros storage 3

testbench axi tb_axi_master "${files[@]}" "$tb/tb_axi_master.sv"
run axi clean 1
run axi mixed 2
run axi mixed 3
run axi saturate 4
run axi stall 5
run axi storm 7
run axi priority 6

run_selected "$@"
