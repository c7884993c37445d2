#!/usr/bin/env bash
# Synthesis through the OpenROAD flow (ASAP7) and a slow-corner timing report with OpenSTA
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/synth}")
filelist=${FILELIST:-rtl/fst_default.f}
units=${UNITS:-fst_frc_top}

expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    case $line in
      '' | //*) ;;
      -f\ *) expand "$root/${line#-f }" ;;
      *) echo "$root/$line" ;;
    esac
  done <"$1"
}

FST_FILES=$(expand "$root/$filelist" | tr "\n" " ")
export FST_FILES
export FST_PARAMS=${PARAMS:-}
export FST_SYN_DIR=$root/syn

# RAM wrappers map arrays over 4,096 bits to macros (config.mk). Any other array that big is
# mocked as one row and listed below, so its area and address paths are missing.
export SYNTH_MOCK_LARGE_MEMORIES=1

mkdir -p "$out"
cd "$out"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk")

cat >timing.tcl <<'TCL'
suppress_msg 1212
foreach lib $::env(STA_LIBS) { read_liberty $lib }
read_verilog $::env(STA_NETLIST)
link_design $::env(FST_TOP)
read_sdc $::env(FST_SYN_DIR)/constraints.sdc

# Before placement the reset is one unbuffered net into every register, so its paths are
# left to layout.
set_false_path -from [get_ports -quiet i_rst_n]

report_checks -path_delay max -group_path_count 3 -digits 0
report_check_types -max_slew -max_capacitance -max_fanout -violators -digits 0

# Worst paths, one per endpoint, with the number of cells after the launching register
puts "slack(ps) depth startpoint -> endpoint"
foreach path [find_timing_paths -path_delay max -group_path_count 15 -endpoint_path_count 1 \
                -sort_by_slack] {
  set depth 0
  set first 1
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    if {$first && [string first / $name] >= 0} { incr depth -1 }
    set first 0
    if {[string first / $name] >= 0 && [get_property $pin direction] == "output"} { incr depth }
  }
  puts [format "%9.0f %5d %s -> %s" [get_property $path slack] [expr {max($depth, 0)}] \
          [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Worst slack by endpoint kind
proc worst_to {targets} {
  set paths [find_timing_paths -path_delay max -to $targets]
  expr {[llength $paths] ? [format %.0f [get_property [lindex $paths 0] slack]] : "none"}
}
foreach {kind pattern} {flops DFF* latches DLL* macros fake*} {
  set cells [get_cells -quiet -filter "ref_name =~ $pattern" *]
  puts "timing: worst slack into $kind: [expr {[llength $cells] ? [worst_to $cells] : "none"}]"
}
puts "timing: worst slack into outputs: [worst_to [all_outputs]]"

set reg_paths [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
                 -to [all_registers -data_pins]]
set reg_slack [expr {[llength $reg_paths] ? [get_property [lindex $reg_paths 0] slack] : "none"}]
set worst [worst_slack -max]
puts "timing: $::env(FST_TOP) WC setup at $::env(STA_PERIOD) ps: worst slack [format %.0f $worst] ps,\
  register to register [format %.0f $reg_slack] ps, TNS [format %.0f [total_negative_slack -max]] ps"
if {$worst eq "INF" || $worst < 0} { puts "timing: $::env(FST_TOP) FAIL"; exit 1 }
puts "timing: $::env(FST_TOP) met"
TCL

status=0
for unit in $units; do
  export FST_TOP=$unit FST_NICKNAME=$unit
  rm -rf {logs,objects,reports,results}/asap7/"$unit"
  echo "synth: $unit (${FST_PARAMS:-default parameters}) from $filelist"
  if ! "${flow[@]}" synth >"synth_$unit.log" 2>&1; then
    echo "synth: $unit FAIL, see $out/synth_$unit.log"
    tail -n 20 "synth_$unit.log"
    status=1
    continue
  fi

  reports=reports/asap7/$unit/base
  grep -E "^ +[0-9]+ +[0-9.E+-]* *cells$|Chip area" "$reports/synth_stat.txt" | head -n 2
  echo "synth: memories mocked as one row:"
  sed 's/^/  /' "$reports/synth_mocked_memories.txt" | grep . || echo "  none"

  export STA_NETLIST=results/asap7/$unit/base/1_2_yosys.v
  export STA_LIBS=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  export STA_PERIOD=$(cat "results/asap7/$unit/base/clock_period.txt")
  sta -no_init -no_splash -exit timing.tcl >"$reports/timing_wc.txt" 2>&1 || status=1
  grep -A 15 "^slack(ps) depth" "$reports/timing_wc.txt" || tail -n 20 "$reports/timing_wc.txt"
  grep "^timing:" "$reports/timing_wc.txt" || { echo "timing: $unit did not run"; status=1; }
done
exit $status
