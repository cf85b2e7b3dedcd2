#!/usr/bin/env bash
# usage: syn/run.sh synth|pnr|timing <unit|top> <small|large>
# timing repeats the post-synthesis timing report on the last synthesis result
set -euo pipefail

usage() {
  echo "usage: $0 synth|pnr|timing <unit|top> <small|large>" >&2
  exit 2
}

[ $# -eq 3 ] || usage
mode=$1
unit=$2
build=$3
case $mode in synth | pnr | timing) ;; *) usage ;; esac
[ "$unit" = top ] && unit=icu_top

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
: "${ICU_BUILD_DIR:?ICU_BUILD_DIR must name a build folder outside the repository}"
[ -f "$repo/rtl/icu_$build.f" ] || { echo "no file list rtl/icu_$build.f" >&2; exit 2; }
[ "$unit" = icu_top ] || [ -f "$repo/rtl/$unit.v" ] || { echo "no unit rtl/$unit.v" >&2; exit 2; }

# yosys abc can hang on a long TMPDIR
export TMPDIR=/tmp
export ICU_UNIT=$unit
export ICU_BUILD=$build
export ICU_TOP_PARAMS
ICU_TOP_PARAMS=$(make -s --no-print-directory -C "$repo" "params-$build" | sed -E 's/-G([A-Za-z0-9_]+)=/\1 /g')
[ -n "$ICU_TOP_PARAMS" ] || { echo "no parameters for build $build" >&2; exit 2; }

work=$ICU_BUILD_DIR/syn
flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/config.mk" "WORK_HOME=$work")
results=$work/results/asap7/$unit/$build
reports=$work/reports/asap7/$unit/$build
mkdir -p "$work"

case $mode in
  synth)
    "${flow[@]}" clean_synth >/dev/null
    "${flow[@]}" synth
    ;;
  pnr)
    "${flow[@]}" clean_all >/dev/null
    "${flow[@]}" finish
    ;;
esac
if [ "$mode" = pnr ]; then
  stage=pnr
  database=$results/6_final.odb
  sdc=$results/6_final.sdc
  parasitics=$results/6_final.spef
else
  stage=synth
  database=$results/1_synth.odb
  sdc=$repo/syn/constraint.sdc
  parasitics=
fi
[ -f "$database" ] || { echo "no $database, run synthesis first" >&2; exit 1; }

# timing per corner
libs() { "${flow[@]}" -s --no-print-directory "print-$1_LIB_FILES" | sed -E "s/^[A-Z_]+: //"; }
cat >"$work/sta_${unit}_$build.tcl" <<TCL
define_corners WC BC
foreach lib {$(libs WC)} { read_liberty -corner WC \$lib }
foreach lib {$(libs BC)} { read_liberty -corner BC \$lib }
read_db $database
read_sdc $sdc
if {"$stage" eq "synth"} {
  # the synchronous reset is buffered only at placement, so before that only data pins are timed
  set_false_path -from [get_ports rst_n]

  # buffer and resize for slew and load as placement will, so that unbuffered nets do not dominate
  source $FLOW_HOME/platforms/asap7/setRC.tcl
  repair_design
} else {
  read_spef $parasitics
  set_propagated_clock [all_clocks]

  # signal nets with more than one pin and no routed wire
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[\$net isSpecial] || [\$net getWire] ne "NULL"} { continue }
    if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] > 1} { incr unrouted }
  }
  puts "unrouted \$unrouted"
  report_design_area
}

# cells between launch and capture; the path lists its pins from the endpoint back
proc logic_depth {path_end} {
  set pins [[\$path_end path] pins]
  set depth 0
  foreach pin \$pins {
    if {![\$pin is_top_level_port] && [get_property \$pin direction] eq "output"} { incr depth }
  }
  if {![[lindex \$pins end] is_top_level_port]} { incr depth -1 }
  return \$depth
}

proc print_path {corner delay path_end} {
  puts [format "path %s %s %s %d %s %s" \$corner \$delay [sta::format_time [\$path_end slack] 1] \
    [logic_depth \$path_end] [get_full_name [get_property \$path_end startpoint]] \
    [get_full_name [get_property \$path_end endpoint]]]
}

foreach corner {WC BC} {
  foreach delay {max min} {
    set path_ends [find_timing_paths -scenes \$corner -path_delay \$delay -group_path_count 10 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength \$path_ends] == 0} {
      puts "slack \$corner \$delay none"
      continue
    }
    puts "slack \$corner \$delay [sta::format_time [[lindex \$path_ends 0] slack] 1]"
    foreach path_end \$path_ends {
      print_path \$corner \$delay \$path_end
    }
  }
}

# register and macro paths only, port budgets aside
set sequential [concat [all_registers] [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]]
set path_ends [find_timing_paths -scenes WC -path_delay max -from \$sequential -to \$sequential \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
if {[llength \$path_ends] == 0} {
  puts "slack WC internal none"
} else {
  puts "slack WC internal [sta::format_time [[lindex \$path_ends 0] slack] 1]"
}
foreach path_end \$path_ends {
  print_path WC internal \$path_end
}
TCL
openroad -no_init -no_splash -exit "$work/sta_${unit}_$build.tcl" >"$reports/sta_$stage.rpt" 2>&1 \
  || { tail -20 "$reports/sta_$stage.rpt" >&2; echo "timing failed" >&2; exit 1; }

python3 "$repo/syn/report.py" --mode "$stage" --stat "$reports/synth_stat.txt" --timing "$reports/sta_$stage.rpt" \
  ${parasitics:+--drc "$reports/5_route_drc.rpt" --route-log "$work/logs/asap7/$unit/$build/5_2_route.log"}
