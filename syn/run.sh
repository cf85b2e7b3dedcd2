#!/usr/bin/env bash
# usage: syn/run.sh synth|pnr|timing|report <unit|top> <small|large> [NAME=VALUE...]
#        syn/run.sh breakdown <unit> <small|large>
#        syn/run.sh design|arrival|budgets <small|large>
# timing repeats the post-synthesis timing report on the last synthesis result, and report the post-route
# figures of the last layout; design synthesizes every unit of the top alone and times the unit netlists
# linked under the top; breakdown counts a unit's cells per submodule with the parameters of its first
# instance in the top; arrival prints the earliest arrival from another unit at the RAM macro input pins and
# at the register data pins of the last linked top, which sets the SDC's minimum input delay; budgets writes
# syn/port_budgets.tcl from the unit netlists of the last design run and the blocks of reduced runs
# synthesized in the same folder, with the arrival at every port on a combinational path through one;
# parameters after the build replace the build's own for a reduced run, whose results go to the variant
# <build>_reduced
set -euo pipefail

usage() {
  echo "usage: $0 synth|pnr|timing|report <unit|top> <small|large> [NAME=VALUE...]" >&2
  echo "       $0 breakdown <unit> <small|large>" >&2
  echo "       $0 design|arrival|budgets <small|large>" >&2
  exit 2
}

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
: "${ICU_BUILD_DIR:?ICU_BUILD_DIR must name a build folder outside the repository}"

# units of icu_top, each synthesized alone by the design mode, the longest runs first
units=(icu_dec_front icu_enc_lane icu_inv_dwt icu_fwd_dwt icu_tree_writer icu_assembler icu_read_dma icu_write_dma
  icu_job_queue icu_scheduler icu_regs icu_coef_store icu_recon_store icu_quality icu_sample_pack)

mode=${1:-}
case $mode in
  synth | pnr | timing | report) [ $# -ge 3 ] || usage ;;
  breakdown) [ $# -eq 3 ] || usage ;;
  design | arrival | budgets) [ $# -eq 2 ] || usage ;;
  *) usage ;;
esac
case $mode in
  design | arrival | budgets) build=$2 ;;
  *) build=$3 ;;
esac
[ -f "$repo/rtl/icu_$build.f" ] || { echo "no file list rtl/icu_$build.f" >&2; exit 2; }

# yosys abc can hang on a long TMPDIR
export TMPDIR=/tmp
export ICU_BUILD=$build
build_params=$(make -s --no-print-directory -C "$repo" "params-$build" | sed -E 's/-G([A-Za-z0-9_]+)=/\1 /g')
[ -n "$build_params" ] || { echo "no parameters for build $build" >&2; exit 2; }

variant=$build
for setting in "${@:4}"; do
  [[ $setting =~ ^([A-Z][A-Z0-9_]*)=([0-9]+)$ ]] || usage
  build_params="$(sed -E "s/(^| )${BASH_REMATCH[1]} [^ ]+//" <<<"$build_params") ${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"
  variant=${build}_reduced
done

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
  local script=$work/sta_${unit}_$variant.tcl
  cat >"$script.new" <<TCL
define_corners WC BC
foreach lib {$(libs WC)} { read_liberty -corner WC \$lib }
foreach lib {$(libs BC)} { read_liberty -corner BC \$lib }
read_db $database
read_sdc $sdc
if {"$stage" eq "synth"} {
  # the synchronous reset is buffered only at placement, so before that only data pins are timed
  set_false_path -from [get_ports rst_n]

  # Buffer and resize for slew and load as placement will, so that unbuffered nets do not dominate. Without
  # -pre_placement nothing is buffered, and a RAM data bit that fans out to 128 macro pins fails by 4.5 ns.
  source $FLOW_HOME/platforms/asap7/setRC.tcl
  repair_design -pre_placement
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

  # insertion delay, and the clock pin the port delays were referred to at clock tree synthesis
  source $repo/syn/clock_arrival.tcl
  set arrivals [clock_arrivals {WC BC}]
  foreach corner {WC BC} {
    puts [format "insertion %s %.1f %.1f %.1f" \$corner {*}[arrival_summary \$arrivals \$corner]]
  }
  set stream [open $sdc]
  set references [lsort -unique [regexp -all -inline -- {-reference_pin \[get_pins \{[^\}]*\}\]} [read \$stream]]]
  close \$stream
  if {[llength \$references] == 1} {
    regexp {\{(.*)\}} [lindex \$references 0] -> reference
    set pin [get_full_name [get_pins \$reference]]
    puts [format "reference %s %.1f %.1f" \$pin [dict get \$arrivals WC \$pin] [dict get \$arrivals BC \$pin]]
  } else {
    puts "reference none"
  }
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

# before the paths are searched, because a later search frees the path ends of an earlier one
foreach corner {WC BC} {
  foreach delay {max min} {
    puts [format "tns %s %s %.1f" \$corner \$delay [sta::total_negative_slack -scene \$corner -\$delay]]
  }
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

  # a reused netlist keeps its timing report when the script is unchanged
  if [ "${ICU_SYN_REUSE:-0}" = 1 ] && cmp -s "$script.new" "$script" && [ "$reports/sta_$stage.rpt" -nt "$database" ] &&
    [ "$reports/sta_$stage.rpt" -nt "$script" ] && [ "$reports/figures.json" -nt "$reports/sta_$stage.rpt" ]; then
    rm "$script.new"
    echo "timing reuses the report of $(date -r "$reports/sta_$stage.rpt" '+%F %T')"
  else
    mv "$script.new" "$script"
    openroad -no_init -no_splash -exit "$script" >"$reports/sta_$stage.rpt" 2>&1 \
      || { tail -20 "$reports/sta_$stage.rpt" >&2; echo "timing failed" >&2; return 1; }
  fi

  python3 "$repo/syn/report.py" --mode "$stage" "${stat[@]}" --timing "$reports/sta_$stage.rpt" \
    --json "$reports/figures.json" \
    ${parasitics:+--drc "$reports/5_route_drc.rpt" --route-log "$work/logs/asap7/$unit/$variant/5_2_route.log"}
}

# breakdown: generic gates per submodule from a separate yosys run that keeps the hierarchy
if [ "$mode" = breakdown ]; then
  module=$2
  boxed=$work/results/asap7/icu_top/${build}_boxed/1_2_yosys.v
  [ -f "$boxed" ] || { echo "no $boxed, run syn/run.sh design $build first" >&2; exit 1; }
  params=$(python3 "$repo/syn/units.py" list --top "$boxed" --units "${units[*]}" |
    awk -v module="$module" '$2 == module { $1 = $2 = $3 = ""; print; exit }')
  [ -n "$params" ] || { echo "no instance of $module in the $build top" >&2; exit 2; }
  reports=$work/reports/asap7/$module/${build}_breakdown
  mkdir -p "$reports"
  export ICU_TOP_PARAMS=$build_params
  macro_libs=$(flow "$module" "$build" -s --no-print-directory print-ADDITIONAL_LIBS | sed -E "s/^[A-Z_]+: //")
  (cd "$repo" && ICU_UNIT=$module ICU_UNIT_PARAMS=${params//=/ } ICU_MACRO_LIBS=$macro_libs \
    ICU_STAT=$reports/breakdown_stat.txt yosys -q -l "$reports/breakdown.log" -c syn/breakdown.tcl >/dev/null) \
    || { tail -20 "$reports/breakdown.log" >&2; echo "breakdown of $module stopped early" >&2; exit 1; }
  python3 "$repo/syn/report.py" --breakdown "$reports/breakdown_stat.txt" --unit "$module"
  exit
fi

if [ "$mode" = arrival ]; then
  variant=${build}_linked
  database=$work/results/asap7/icu_top/$variant/1_synth.odb
  [ -f "$database" ] || { echo "no $database, run syn/run.sh design $build first" >&2; exit 1; }
  export ICU_TOP_PARAMS=$build_params
  reports=$work/reports/asap7/icu_top/$variant
  mkdir -p "$reports"
  {
    echo "define_corners WC BC"
    for corner in WC BC; do
      lib_files=$(flow icu_top "$variant" -s --no-print-directory "print-${corner}_LIB_FILES" | sed -E "s/^[A-Z_]+: //")
      echo "foreach lib {$lib_files} { read_liberty -corner $corner \$lib }"
    done
  } >"$reports/arrival_libs.tcl"
  ICU_ARRIVAL_LIBS=$reports/arrival_libs.tcl ICU_ARRIVAL_DB=$database ICU_ARRIVAL_SDC=$repo/syn/constraint.sdc \
    openroad -no_init -no_splash -exit "$repo/syn/macro_arrival.tcl" >"$reports/arrival.rpt" 2>&1 \
    || { tail -20 "$reports/arrival.rpt" >&2; echo "arrival timing failed" >&2; exit 1; }
  grep -q "^paths BC" "$reports/arrival.rpt" || { echo "arrival timing printed no paths" >&2; exit 1; }
  for corner in BC WC; do
    for kind in macro register; do
      awk -v corner="$corner" -v kind="$kind" '$1 == "hold" && $2 == corner && $3 == 1 && $9 == kind {
          if (!n++ || $4 < low) low = $4 }
        END { if (!n) exit 1; printf "%s earliest arrival from another unit at %s pins %.1f ps over %d pins\n",
          corner, kind, low, n }' "$reports/arrival.rpt" || { echo "no $corner path from another unit" >&2; exit 1; }
    done
  done
  exit
fi

if [ "$mode" = budgets ]; then
  boxed=$work/results/asap7/icu_top/${build}_boxed/1_2_yosys.v
  [ -f "$boxed" ] || { echo "no $boxed, run syn/run.sh design $build first" >&2; exit 1; }
  export ICU_TOP_PARAMS=$build_params
  delays=$work/port_delays/$build
  rm -rf "$delays"
  mkdir -p "$delays"
  lib_script=$delays/libs.tcl
  {
    echo "define_corners WC BC"
    for corner in WC BC; do
      lib_files=$(flow icu_top "$build" -s --no-print-directory "print-${corner}_LIB_FILES" | sed -E "s/^[A-Z_]+: //")
      echo "foreach lib {$lib_files} { read_liberty -corner $corner \$lib }"
    done
  } >"$lib_script"

  # ICU_SYN_JOBS units at a time; the decoder front end takes about 2 GB
  python3 "$repo/syn/units.py" list --top "$boxed" --units "${units[*]}" | while read -r name module _; do
    database=$work/results/asap7/$module/${build}_$name/1_synth.odb
    [ -f "$database" ] || { echo "no $database, run syn/run.sh design $build first" >&2; exit 1; }
    echo "$name $database"
  done | ICU_PORT_LIBS=$lib_script ICU_PORT_SDC=$repo/syn/constraint.sdc ICU_PORT_SCRIPT=$repo/syn/port_delays.tcl \
    ICU_PORT_OUT=$delays xargs -P "${ICU_SYN_JOBS:-2}" -L 1 sh -c 'ICU_PORT_DB=$2 \
      openroad -no_init -no_splash -exit "$ICU_PORT_SCRIPT" >"$ICU_PORT_OUT/$1.log" 2>&1 &&
      grep -E "^(input|output|through) " "$ICU_PORT_OUT/$1.log" >"$ICU_PORT_OUT/$1.txt" ||
      { tail -5 "$ICU_PORT_OUT/$1.log" >&2; exit 255; }' sh \
    || { echo "port delays stopped early" >&2; exit 1; }
  # blocks of the reduced layouts that are not units of the top, as last synthesized in this build folder
  blocks=()
  for database in "$work"/results/asap7/*/"${build}_reduced/1_synth.odb"; do
    [ -f "$database" ] || continue
    module=$(basename "$(dirname "$(dirname "$database")")")
    [[ " ${units[*]} " == *" $module "* ]] && continue
    ICU_PORT_LIBS=$lib_script ICU_PORT_DB=$database ICU_PORT_SDC=$repo/syn/constraint.sdc \
      openroad -no_init -no_splash -exit "$repo/syn/port_delays.tcl" >"$delays/$module.log" 2>&1 \
      || { tail -5 "$delays/$module.log" >&2; echo "port delays of $module stopped early" >&2; exit 1; }
    grep -E "^(input|output|through) " "$delays/$module.log" >"$delays/$module.txt" || true
    blocks+=(--block "$module=$delays/$module.txt")
  done
  python3 "$repo/syn/units.py" budgets --top "$boxed" --units "${units[*]}" --netlists "$work/netlists/$build" \
    --delays "$delays" --build "$build" --out "$repo/syn/port_budgets.tcl" "${blocks[@]}"
  exit
fi

if [ "$mode" != design ]; then
  unit=$2
  [ "$unit" = top ] && unit=icu_top
  [ "$unit" = icu_top ] || [ -f "$repo/rtl/$unit.v" ] || { echo "no unit rtl/$unit.v" >&2; exit 2; }
  export ICU_TOP_PARAMS=$build_params
  case $mode in
    synth)
      flow "$unit" "$variant" clean_synth >/dev/null
      flow "$unit" "$variant" synth
      ;;
    pnr)
      # ICU_PNR_STOP=grt ends a layout after global route, and ICU_PNR_RESUME=1 carries on from the
      # stages already built
      [ "${ICU_PNR_RESUME:-0}" = 1 ] || flow "$unit" "$variant" clean_all >/dev/null
      flow "$unit" "$variant" 5_1_grt
      [ "${ICU_PNR_STOP:-}" = grt ] && exit

      # Detailed routes take turns on one lock for the whole machine, because one takes up to 12.7 GB.
      # ICU_ROUTE_LOCK names another lock file.
      lock=${ICU_ROUTE_LOCK:-/tmp/icu_detail_route.lock}
      (
        flock -n 9 || { echo "$unit waits for the detailed route lock $lock"; flock 9; }
        flow "$unit" "$variant" finish
      ) 9>>"$lock"
      ;;
  esac
  case $mode in
    pnr | report) timing "$unit" "$variant" pnr ;;
    *) timing "$unit" "$variant" synth ;;
  esac
  exit
fi

# design: the top with every unit as a black box, to learn each instance's parameters
status=0
export ICU_TOP_PARAMS=$build_params
boxed=$work/results/asap7/icu_top/${build}_boxed
flow icu_top "${build}_boxed" clean_synth >/dev/null
ICU_BLACKBOXES="${units[*]}" flow icu_top "${build}_boxed" "$boxed/1_2_yosys.v"
variants=$(python3 "$repo/syn/units.py" list --top "$boxed/1_2_yosys.v" --units "${units[*]}")

# fingerprint <module>: content hashes of the unit's RTL and of the flow set-up
fingerprint() {
  (cd "$repo" && { python3 syn/units.py sources --rtl rtl --module "$1"
    ls syn/config.mk syn/constraint.sdc syn/icu_ram_*_asap7.v; } | xargs sha1sum)
}

# variant <name> <module> <params>: synthesis alone, then timing
variant() {
  local name=$1 module=$2 params=$3
  local log=$work/synth_${build}_$name.log
  local results=$work/results/asap7/$module/${build}_$name
  export ICU_TOP_PARAMS=${params//=/ }

  # ICU_SYN_REUSE=1 keeps a netlist synthesized with the same parameters from the same sources of the unit
  # and the same flow set-up
  local sources
  sources=$(fingerprint "$module")
  if [ "${ICU_SYN_REUSE:-0}" = 1 ] && [ -f "$results/1_synth.odb" ] && [ -f "$results/1_2_yosys.v" ] &&
    [ "$(cat "$results/parameters.txt" 2>/dev/null)" = "$module $params" ] &&
    [ "$(cat "$results/sources.txt" 2>/dev/null)" = "$sources" ]; then
    echo "design $build: $name reuses the netlist of $(date -r "$results/1_2_yosys.v" '+%F %T')"
  else
    rm -f "$results/parameters.txt" "$results/sources.txt"
    if ! { flow "$module" "${build}_$name" clean_synth && flow "$module" "${build}_$name" synth; } >"$log" 2>&1; then
      tail -20 "$log"
      echo "design $build: synthesis of $name stopped early"
      return 1
    fi
    echo "$module $params" >"$results/parameters.txt"
    echo "$sources" >"$results/sources.txt"
  fi
  cp "$results/1_2_yosys.v" "$netlists/$name.v"
  timing "$module" "${build}_$name" synth
}

# Variants run ICU_SYN_JOBS at a time, each in its own process group so that a failure can stop the rest.
# A yosys run of the largest unit peaks at about 2.5 GB.
parallel=${ICU_SYN_JOBS:-2}
netlists=$work/netlists/$build
rm -rf "$netlists" "$work/jobs_$build"
mkdir -p "$netlists" "$work/jobs_$build"
set -m
running=()
trap 'for pid in "${running[@]}"; do kill -- -"$pid" 2>/dev/null || true; done' EXIT
names=()
summary=()

# print each finished variant, and stop at the first failed synthesis
collect() {
  local name result
  for name in "${names[@]}"; do
    result=$work/jobs_$build/$name
    [ -f "$result.status" ] && [ ! -f "$result.shown" ] || continue
    cat "$result.out"
    touch "$result.shown"
    case $(cat "$result.status") in
      0) ;;
      3) status=3 ;;
      *) echo "design $build: $name failed" >&2; exit 1 ;;
    esac
  done
  running=($(jobs -rp))
}

# largest units first, in the order of the units list
while read -r name module count params; do
  echo "design $build: $name ($module, $count instance$([ "$count" = 1 ] || echo s))"
  names+=("$name")
  summary+=("$name=$count=$work/reports/asap7/$module/${build}_$name/figures.json")
  (
    variant "$name" "$module" "$params" >"$work/jobs_$build/$name.out" 2>&1 && result=0 || result=$?
    echo "$result" >"$work/jobs_$build/$name.status"
  ) </dev/null &
  running=($(jobs -rp))
  while [ "${#running[@]}" -ge "$parallel" ]; do
    wait -n || true
    collect
  done
done < <(awk -v order="${units[*]}" 'BEGIN { n = split(order, list, " "); for (i = 1; i <= n; i++) rank[list[i]] = i }
  { print (($2 in rank) ? rank[$2] : n + 1), NR, $0 }' <<<"$variants" | sort -n -k1,1 -k2,2 | cut -d' ' -f3-)
while [ "${#running[@]}" -gt 0 ]; do
  wait -n || true
  collect
done
collect
for name in "${names[@]}"; do
  [ -f "$work/jobs_$build/$name.shown" ] || { echo "design $build: no result for $name" >&2; exit 1; }
done

# the unit netlists linked under the top, timed as one design
python3 "$repo/syn/units.py" link --top "$boxed/1_2_yosys.v" --units "${units[*]}" --netlists "$netlists" \
  --out "$netlists/linked"
export ICU_TOP_PARAMS=$build_params
flow icu_top "${build}_linked" clean_synth >/dev/null
ICU_NETLISTS="$(ls "$netlists"/linked/*.v | tr '\n' ' ')" flow icu_top "${build}_linked" synth
result=0
timing icu_top "${build}_linked" synth linked || result=$?
case $result in
  0) ;;
  3) status=3 ;;
  *) exit 1 ;;
esac

python3 "$repo/syn/report.py" --summary "$build" --top-stat "$work/reports/asap7/icu_top/${build}_boxed/synth_stat.txt" \
  --linked "$work/reports/asap7/icu_top/${build}_linked/figures.json" "${summary[@]}" || status=$?
exit "$status"
