# clock arrival in ps at the clock pin of every register and RAM macro with a timed data pin, as a dict of
# corner to a dict of pin to arrival; the late arrival, as a hold check sees it
proc clock_arrivals {corners} {
  set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]
  set endpoints [concat [all_registers -data_pins] \
    [get_pins -quiet -of_objects $macros -filter "direction == input"]]
  set arrivals [dict create]
  foreach corner $corners {
    set path_ends [find_timing_paths -scenes $corner -path_delay min -to $endpoints \
      -group_path_count [expr {[llength $endpoints] + 1}] -endpoint_path_count 1]
    foreach path_end $path_ends {
      set clock_path [$path_end target_clk_path]
      if {$clock_path eq "NULL"} { continue }
      dict set arrivals $corner [get_full_name [$clock_path pin]] [sta::time_sta_ui [$clock_path arrival]]
    }
    if {![dict exists $arrivals $corner]} {
      error "no clock pin of a register or macro reached at $corner"
    }
  }
  return $arrivals
}

# mean, earliest and latest arrival of one corner
proc arrival_summary {arrivals corner} {
  set values [dict values [dict get $arrivals $corner]]
  set mean [expr {[tcl::mathop::+ {*}$values] / [llength $values]}]
  return [list $mean [tcl::mathfunc::min {*}$values] [tcl::mathfunc::max {*}$values]]
}

# the clock pin reached at every corner whose largest distance from that corner's mean arrival is the least
proc mean_clock_pin {arrivals corners} {
  foreach corner $corners {
    set mean($corner) [lindex [arrival_summary $arrivals $corner] 0]
  }
  set best {}
  foreach pin [dict keys [dict get $arrivals [lindex $corners 0]]] {
    set distances {}
    foreach corner $corners {
      if {[dict exists $arrivals $corner $pin]} {
        lappend distances [expr {abs([dict get $arrivals $corner $pin] - $mean($corner))}]
      }
    }
    if {[llength $distances] < [llength $corners]} { continue }
    set distance [tcl::mathfunc::max {*}$distances]
    if {$best eq {} || $distance < $best_distance} {
      set best $pin
      set best_distance $distance
    }
  }
  if {$best eq {}} {
    error "no clock pin reached at every corner"
  }
  return $best
}
