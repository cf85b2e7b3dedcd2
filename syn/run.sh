#!/usr/bin/env bash
# usage: syn/run.sh synth|pnr|timing <unit|top> <small|large>
#        syn/run.sh design <small|large>
# timing repeats the post-synthesis timing report on the last synthesis result; design synthesizes every
# unit of the top alone and times the unit netlists linked under the top
set -euo pipefail

usage() {
  echo "usage: $0 synth|pnr|timing <unit|top> <small|large>" >&2
  echo "       $0 design <small|large>" >&2
  exit 2
}

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
: "${ICU_BUILD_DIR:?ICU_BUILD_DIR must name a build folder outside the repository}"

# units of icu_top, each synthesized alone by the design mode
units=(icu_regs icu_job_queue icu_scheduler icu_read_dma icu_write_dma icu_fwd_dwt icu_tree_writer icu_coef_store
  icu_enc_lane icu_assembler icu_dec_front icu_recon_store icu_inv_dwt icu_quality icu_sample_pack)

mode=${1:-}
case $mode in
  synth | pnr | timing) [ $# -eq 3 ] || usage ;;
  design) [ $# -eq 2 ] || usage ;;
  *) usage ;;
esac
build=${!#}
[ -f "$repo/rtl/icu_$build.f" ] || { echo "no file list rtl/icu_$build.f" >&2; exit 2; }

# yosys abc can hang on a long TMPDIR
export TMPDIR=/tmp
export ICU_BUILD=$build
build_params=$(make -s --no-print-directory -C "$repo" "params-$build" | sed -E 's/-G([A-Za-z0-9_]+)=/\1 /g')
[ -n "$build_params" ] || { echo "no parameters for build $build" >&2; exit 2; }

work=$ICU_BUILD_DIR/syn
mkdir -p "$work"

# flow <unit> <variant> <target...>, with ICU_TOP_PARAMS, ICU_BLACKBOXES and ICU_NETLISTS from the caller
flow() {
  local unit=$1 variant=$2
  shift 2
  ICU_UNIT=$unit ICU_VARIANT=$variant make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/config.mk" \
    "WORK_HOME=$work" "$@"
}

# timing <unit> <variant> <stage> [linked]: both corners, both checks, then the summary of report.py; a
# linked top has no statistics of its own, its units have
timing() {
  local unit=$1 variant=$2 stage=$3
  local results=$work/results/asap7/$unit/$variant
  local reports=$work/reports/asap7/$unit/$variant
  local stat=(--stat "$reports/synth_stat.txt")
  [ "${4:-}" = linked ] && stat=()
  mkdir -p "$reports"
  local database sdc parasitics
  if [ "$stage" = pnr ]; then
    database=$results/6_final.odb
    sdc=$results/6_final.sdc
    parasitics=$results/6_final.spef
  else
    database=$results/1_synth.odb
    sdc=$repo/syn/constraint.sdc
    parasitics=
  fi
  [ -f "$database" ] || { echo "no $database, run synthesis first" >&2; return 1; }

  libs() { flow "$unit" "$variant" -s --no-print-directory "print-$1_LIB_FILES" | sed -E "s/^[A-Z_]+: //"; }
  cat >"$work/sta_${unit}_$variant.tcl" <<TCL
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
  openroad -no_init -no_splash -exit "$work/sta_${unit}_$variant.tcl" >"$reports/sta_$stage.rpt" 2>&1 \
    || { tail -20 "$reports/sta_$stage.rpt" >&2; echo "timing failed" >&2; return 1; }

  python3 "$repo/syn/report.py" --mode "$stage" "${stat[@]}" --timing "$reports/sta_$stage.rpt" \
    --json "$reports/figures.json" \
    ${parasitics:+--drc "$reports/5_route_drc.rpt" --route-log "$work/logs/asap7/$unit/$variant/5_2_route.log"}
}

if [ "$mode" != design ]; then
  unit=$2
  [ "$unit" = top ] && unit=icu_top
  [ "$unit" = icu_top ] || [ -f "$repo/rtl/$unit.v" ] || { echo "no unit rtl/$unit.v" >&2; exit 2; }
  export ICU_TOP_PARAMS=$build_params
  case $mode in
    synth)
      flow "$unit" "$build" clean_synth >/dev/null
      flow "$unit" "$build" synth
      ;;
    pnr)
      flow "$unit" "$build" clean_all >/dev/null
      flow "$unit" "$build" finish
      ;;
  esac
  timing "$unit" "$build" "$([ "$mode" = pnr ] && echo pnr || echo synth)"
  exit
fi

# design: the top with every unit as a black box, to learn each instance's parameters
status=0
export ICU_TOP_PARAMS=$build_params
boxed=$work/results/asap7/icu_top/${build}_boxed
flow icu_top "${build}_boxed" clean_synth >/dev/null
ICU_BLACKBOXES="${units[*]}" flow icu_top "${build}_boxed" "$boxed/1_2_yosys.v"
variants=$(python3 "$repo/syn/units.py" list --top "$boxed/1_2_yosys.v" --units "${units[*]}")

# every unit variant alone, with its instance's parameters
netlists=$work/netlists/$build
rm -rf "$netlists"
mkdir -p "$netlists"
summary=()
while read -r variant module params; do
  echo "design $build: $variant ($module)"
  export ICU_TOP_PARAMS=${params//=/ }
  flow "$module" "${build}_$variant" clean_synth >/dev/null
  if ! flow "$module" "${build}_$variant" synth >"$work/synth_${build}_$variant.log" 2>&1; then
    tail -20 "$work/synth_${build}_$variant.log" >&2
    echo "design $build: synthesis of $variant stopped early" >&2
    exit 1
  fi
  cp "$work/results/asap7/$module/${build}_$variant/1_2_yosys.v" "$netlists/$variant.v"
  timing "$module" "${build}_$variant" synth || status=$?
  [ "$status" -eq 1 ] && exit 1
  summary+=("$variant=$work/reports/asap7/$module/${build}_$variant/figures.json")
done <<<"$variants"

# the unit netlists linked under the top, timed as one design
python3 "$repo/syn/units.py" link --top "$boxed/1_2_yosys.v" --units "${units[*]}" --netlists "$netlists" \
  --out "$netlists/linked"
export ICU_TOP_PARAMS=$build_params
flow icu_top "${build}_linked" clean_synth >/dev/null
ICU_NETLISTS="$(ls "$netlists"/linked/*.v | tr '\n' ' ')" flow icu_top "${build}_linked" synth
timing icu_top "${build}_linked" synth linked || status=$?
[ "$status" -eq 1 ] && exit 1
summary+=("icu_top=$work/reports/asap7/icu_top/${build}_linked/figures.json")

python3 "$repo/syn/report.py" --summary "$build" "${summary[@]}" || status=$?
exit "$status"
