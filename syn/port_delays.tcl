# delays in ps at WC of a unit's synthesized netlist, port buses taken by their worst bit, one line each:
# input <port> <delay to a register or macro>
# output <port> <delay from a register or macro>
# through <input> <output> <delay>
source $::env(ICU_PORT_LIBS)
read_db $::env(ICU_PORT_DB)
read_sdc $::env(ICU_PORT_SDC)
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
repair_design -pre_placement

# delays from the port edge itself
set period [get_property [get_clocks clk] period]
set_input_delay 0 -clock clk [all_inputs -no_clocks]
set_output_delay 0 -clock clk [all_outputs]

proc bus {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] {} name
  return $name
}

proc keep_worst {key delay} {
  global worst
  if {![info exists worst($key)] || $worst($key) < $delay} {
    set worst($key) $delay
  }
}

set sequential [concat [all_registers] [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# one search per input bus, because every start of every endpoint is too many paths in the larger units
set buses [dict create]
foreach port $inputs {
  dict lappend buses [bus $port] $port
}
dict for {name ports} $buses {
  foreach path_end [find_timing_paths -scenes WC -path_delay max -from $ports -to $sequential \
      -group_path_count 1 -endpoint_path_count 1] {
    keep_worst "input $name" [expr {$period - [sta::time_sta_ui [$path_end slack]]}]
  }
  foreach path_end [find_timing_paths -scenes WC -path_delay max -from $ports -to $outputs \
      -group_path_count 1000000 -endpoint_path_count 1] {
    keep_worst "through $name [bus [get_property $path_end endpoint]]" \
      [sta::time_sta_ui [$path_end data_arrival_time]]
  }
}
foreach path_end [find_timing_paths -scenes WC -path_delay max -from $sequential -to $outputs \
    -group_path_count 1000000 -endpoint_path_count 1] {
  keep_worst "output [bus [get_property $path_end endpoint]]" [sta::time_sta_ui [$path_end data_arrival_time]]
}

foreach key [lsort [array names worst]] {
  puts [format "%s %.1f" $key $worst($key)]
}
