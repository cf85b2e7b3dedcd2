source [file join [file dirname [info script]] clock_arrival.tcl]
if {[info exists ::env(ICU_HOLD_BUFFER_PERCENT)]} {
  source [file join [file dirname [info script]] hold_buffers.tcl]
}

# Refer every port delay to the clock at the register or macro pin nearest this unit's mean insertion delay.
# OpenSTA gives the delays back only through write_sdc, so they are read from there.
proc refer_port_delays {} {
  # skew between the clock trees of two units, taken once on every path between them
  set skew_allowance 50

  set corners $::env(CORNERS)
  set arrivals [clock_arrivals $corners]
  set reference [mean_clock_pin $arrivals $corners]
  set reference_pins [get_pins $reference]
  if {[llength $reference_pins] != 1} {
    error "reference pin $reference not found"
  }
  foreach corner $corners {
    lassign [arrival_summary $arrivals $corner] mean earliest latest
    puts [format "port clock %s: %s at %.1f ps, mean insertion delay %.1f ps (%.1f to %.1f) over %d pins" \
      $corner $reference [dict get $arrivals $corner $reference] $mean $earliest $latest \
      [dict size [dict get $arrivals $corner]]]
  }

  set scratch [file join $::env(OBJECTS_DIR) ideal_port_delays.sdc]
  write_sdc -no_timestamp $scratch
  set stream [open $scratch]
  set lines [split [read $stream] "\n"]
  close $stream
  set count 0
  foreach line $lines {
    if {![regexp {^set_(input|output)_delay (\S+) (.*)$} $line -> side delay rest]} { continue }
    if {[string first -reference_pin $rest] >= 0} {
      error "port delays already referred to a pin: $line"
    }

    # Write_sdc gives one line for a port whose minimum and maximum are equal, so each is set alone.
    regsub { -add_delay} $rest {} rest
    if {[regexp {(^| )-(min|max)( |$)} $rest -> - kind]} {
      regsub " -$kind" $rest {} rest
      set kinds [list $kind]
    } else {
      set kinds {min max}
    }

    # The early neighbour clock moves an input's minimum earlier and an output's maximum later. An input's
    # maximum and an output's minimum stay, so that neither setup at an input nor hold at an output is credited.
    foreach kind $kinds {
      set referred $delay
      if {$side eq "input" && $kind eq "min"} {
        set referred [expr {$delay - $skew_allowance}]
      } elseif {$side eq "output" && $kind eq "max"} {
        set referred [expr {$delay + $skew_allowance}]
      }
      # without -add_delay, which would keep the larger maximum and the smaller minimum of old and new
      eval [list set_${side}_delay $referred -$kind -reference_pin $reference_pins] $rest
    }
    incr count
  }
  if {$count == 0} {
    error "no port delay to refer to the clock tree"
  }
  puts "port clock: $count port delays referred to $reference, input minimum $skew_allowance ps earlier and output maximum $skew_allowance ps later"
}

# before the hold repair that follows clock tree synthesis
rename repair_timing_helper repair_timing_with_ideal_ports
proc repair_timing_helper {args} {
  refer_port_delays
  repair_timing_with_ideal_ports {*}$args
}
