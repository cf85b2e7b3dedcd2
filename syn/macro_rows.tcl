set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_llx [expr {[$core xMin] / double($dbu)}]
set core_lly [expr {[$core yMin] / double($dbu)}]
set core_urx [expr {[$core xMax] / double($dbu)}]
set core_ury [expr {[$core yMax] / double($dbu)}]

set pin_gap $::env(ICU_MACRO_PIN_GAP)
set back_gap $::env(ICU_MACRO_BACK_GAP)
set row_gap $::env(ICU_MACRO_ROW_GAP)
set channel $::env(ICU_MACRO_CHANNEL)

# the core grid's M5 stripes repeat every 5.4 um, and a macro narrower than that must lie across a pair
set stripe_pitch 5.4

# With ICU_MACRO_GAP_STRIPES=1 the pin gap of a pair of wider macros is centred on a stripe pair, whose
# middle lies 0.45 um past the core edge. The rows in a gap of 6.62 um are 2.6 um wide, and a gap whose rows
# began on a VSS stripe had no VSS at all (PSM-0069).
set gap_stripes [expr {[info exists ::env(ICU_MACRO_GAP_STRIPES)] && $::env(ICU_MACRO_GAP_STRIPES)}]
set stripe_pair_middle 0.45

# macros of each master, in name order
set pending [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} { continue }
  dict lappend pending [$master getName] [$inst getName]
}
foreach master [dict keys $pending] {
  dict set pending $master [lsort -dictionary [dict get $pending $master]]
}

proc master_size {name} {
  set master [[ord::get_db] findMaster $name]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

# ICU_MACRO_ROWS lists the rows from the bottom up as direction:master:count, with "|" for a clock
# channel. An "up" row has its clock pins on its top edge and a "down" row is mirrored to have them on its
# bottom edge, so the rows beside a channel have their clock pins along it.
set rows {}
set y 0.0
set total_width 0.0
set previous ""
set channels {}
set gaps {}
foreach token $::env(ICU_MACRO_ROWS) {
  if {$token eq "|"} {
    lappend channels [expr {$y + $channel / 2.0}]
    set y [expr {$y + $channel}]
    set previous "|"
    continue
  }
  lassign [split $token :] direction master count
  lassign [master_size $master] width height
  if {$previous ne "" && $previous ne "|"} {
    lappend gaps [list $y [expr {$y + $row_gap}]]
    set y [expr {$y + $row_gap}]
  }
  set pairs [expr {$count / 2}]
  set row_width [expr {$pairs * (2 * $width + $pin_gap) + ($count % 2) * ($width + $pin_gap) \
    + (($count + 1) / 2 - 1) * $back_gap}]
  set total_width [expr {max($total_width, $row_width)}]
  lappend rows [list $direction $master $count $width $height $y $row_width]
  set y [expr {$y + $height}]
  set previous $token
}
set total_height $y

set origin_x [expr {$core_llx + ($core_urx - $core_llx - $total_width) / 2.0}]
set origin_y [expr {$core_lly + ($core_ury - $core_lly - $total_height) / 2.0}]
if {$origin_x < $core_llx || $origin_y < $core_lly} {
  utl::error FLW 1 "macro rows of [format %.1f $total_width] by [format %.1f $total_height] um do not fit the core"
}

set macros_llx $core_urx
set macros_urx $core_llx
foreach row $rows {
  lassign $row direction master count width height y row_width
  set names [dict get $pending $master]
  if {[llength $names] < $count} {
    utl::error FLW 2 "row of $count $master macros, only [llength $names] left"
  }
  dict set pending $master [lrange $names $count end]
  set x [expr {$origin_x + ($total_width - $row_width) / 2.0}]
  for {set index 0} {$index < $count} {incr index} {
    # Even places are mirrored so that their pins, on the left edge of the master, face right. Two
    # neighbours then share one pin channel, and their edges without pins sit back to back.
    set mirrored [expr {$index % 2 == 0 && $index + 1 < $count}]
    if {$direction eq "up"} {
      set orientation [expr {$mirrored ? "MY" : "R0"}]
    } else {
      set orientation [expr {$mirrored ? "R180" : "MX"}]
    }
    if {$width < $stripe_pitch} {
      set x [expr {$core_llx + ceil(($x - $core_llx) / $stripe_pitch - 1e-6) * $stripe_pitch}]
    } elseif {$mirrored && $gap_stripes} {
      set gap_middle [expr {$x + $width + $pin_gap / 2.0 - $core_llx - $stripe_pair_middle}]
      set x [expr {$x + round($gap_middle / $stripe_pitch) * $stripe_pitch - $gap_middle}]
    }
    place_macro -macro_name [lindex $names $index] -location [list $x [expr {$origin_y + $y}]] \
      -orientation $orientation
    [$block findInst [lindex $names $index]] setPlacementStatus FIRM
    set macros_llx [expr {min($macros_llx, $x)}]
    set macros_urx [expr {max($macros_urx, $x + $width)}]
    if {$mirrored} {
      set x [expr {$x + $width + $pin_gap}]
    } else {
      set x [expr {$x + $width + $back_gap}]
    }
  }
}

# With ICU_MACRO_GAP_ROWS=0 no cell row crosses the gap between two macro rows. Where the pin gaps of the
# rows above and below overlap, the rows there span only the overlap, which no stripe pair reaches, and
# their rails had no supply (PSM-0069).
if {[info exists ::env(ICU_MACRO_GAP_ROWS)] && !$::env(ICU_MACRO_GAP_ROWS)} {
  set cut_llx [expr {round($macros_llx * $dbu)}]
  set cut_urx [expr {round($macros_urx * $dbu)}]
  foreach gap $gaps {
    set gap_lly [expr {round(($origin_y + [lindex $gap 0]) * $dbu)}]
    set gap_ury [expr {round(($origin_y + [lindex $gap 1]) * $dbu)}]
    foreach row [$block getRows] {
      set box [$row getBBox]
      if {[$box yMin] >= $gap_ury || [$box yMax] <= $gap_lly} { continue }
      if {[$box xMax] <= $cut_llx || [$box xMin] >= $cut_urx} { continue }
      set site [$row getSite]
      set site_width [$site getWidth]
      lassign [$row getOrigin] row_x row_y
      set name [$row getName]
      set orient [$row getOrient]
      set left_sites [expr {max(0, ($cut_llx - $row_x) / $site_width)}]
      set right_x [expr {$row_x + (($cut_urx - $row_x + $site_width - 1) / $site_width) * $site_width}]
      set right_sites [expr {($row_x + [$row getSiteCount] * $site_width - $right_x) / $site_width}]
      odb::dbRow_destroy $row
      if {$left_sites > 0} {
        odb::dbRow_create $block ${name}_left $site $row_x $row_y $orient HORIZONTAL $left_sites $site_width
      }
      if {$right_sites > 0} {
        odb::dbRow_create $block ${name}_right $site $right_x $row_y $orient HORIZONTAL $right_sites \
          $site_width
      }
    }
  }
}

foreach master [dict keys $pending] {
  if {[llength [dict get $pending $master]] > 0} {
    utl::error FLW 3 "[llength [dict get $pending $master]] $master macros have no row"
  }
}

# The clock port enters at the left end of the channel nearest the middle, because a tree from a corner
# of the die crosses the macro rows, where no buffer can be placed.
if {[llength $channels] > 0} {
  set clock_y [lindex $channels [expr {([llength $channels] - 1) / 2}]]
  place_pin -pin_name clk -layer M4 -location [list 0 [expr {$origin_y + $clock_y}]] \
    -pin_size {0.1 0.024} -force_to_die_boundary
}
