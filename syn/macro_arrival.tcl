# earliest arrival at every RAM macro input pin and register data pin of a linked top, at both corners; a
# line per pin path:
# hold <corner> <1 if launched in another unit> <arrival> <margin> <slack> <start> <end> <macro|register>
source $::env(ICU_ARRIVAL_LIBS)
read_db $::env(ICU_ARRIVAL_DB)
read_sdc $::env(ICU_ARRIVAL_SDC)
set_false_path -from [get_ports rst_n]
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
repair_design -pre_placement

set pins {}
foreach cell [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[get_property $pin name] ne "clk"} { lappend pins $pin }
  }
}
puts "macro input pins [llength $pins]"
set pins [concat $pins [all_registers -data_pins]]

proc unit_of {name} {
  if {[string first / $name] < 0} { return port }
  return [lindex [split $name /] 0]
}

foreach corner {BC WC} {
  set path_ends [find_timing_paths -scenes $corner -path_delay min -to $pins \
    -group_path_count [expr {[llength $pins] + 1}] -endpoint_path_count 1 -sort_by_slack]
  puts "paths $corner [llength $path_ends]"
  foreach path_end $path_ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end_pin [get_property $path_end endpoint]
    set end [get_full_name $end_pin]
    set cross [expr {[unit_of $start] ne [unit_of $end]}]
    set kind register
    if {[string match fake* [get_property [get_cells -of_objects $end_pin] ref_name]]} { set kind macro }
    puts [format "hold %s %d %s %s %s %s %s %s" $corner $cross \
      [sta::format_time [$path_end data_arrival_time] 1] [sta::format_time [$path_end margin] 1] \
      [sta::format_time [$path_end slack] 1] $start $end $kind]
  }
}
