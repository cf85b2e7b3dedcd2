# 480 MHz, asap7 timing is in picoseconds
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# These delays count from the clock edge at the neighbouring unit's registers. Until clock tree synthesis the
# clock is ideal, so that edge is the port's. From then on syn/cts_ports.tcl refers them to the clock pin of
# the register or macro nearest this unit's mean insertion delay, which a neighbour on the same balanced tree
# shares at each corner (a virtual clock has one latency for both corners, and the tree's delay at BC is about
# half that at WC). That clock is taken early by a skew allowance, which charges the skew between two units once
# on every path between them: to hold at the inputs and to setup at the outputs.

# A path between two units has one cycle less the skew allowance, and the boundary splits it evenly: each
# side of a port gets half the cycle, and the allowance is charged at the outputs. A path that runs
# combinationally through a unit crosses more than one boundary, so its ports take the arrivals of
# syn/port_budgets.tcl instead, which share the cycle along the path in proportion to each unit's delay.
set boundary_arrival [expr {0.5 * $clk_period}]

# A neighbour's output changes no earlier than its register's clock-to-output
# delay after its clock edge. In the small build's linked top, before placement
# and with ideal clocks, the earliest arrival from a register of another unit is
# 44.0 ps at a register data pin (register block's descriptor ring base into the
# job queue's fetch address) and 74.6 ps at a RAM macro pin (sample packer into
# the write DMA buffer), both at the BC corner.
set input_delay_min 44
set output_delay_min 0

set_input_delay -max $boundary_arrival -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max [expr {$clk_period - $boundary_arrival}] -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# arrivals at the ports on combinational paths through units, in cycles
set budgets_file [file join [file dirname [info script]] port_budgets.tcl]
if {[info exists ::env(ICU_PORT_BUDGETS)]} {
  set budgets_file $::env(ICU_PORT_BUDGETS)
}
source $budgets_file
set design [current_design]
if {[dict exists $port_arrivals $design]} {
  dict for {port arrival} [dict get $port_arrivals $design] {
    set arrival [expr {$arrival * $clk_period}]
    set inputs [get_ports -quiet "$port $port\\\[*\\\]" -filter "direction == input"]
    set outputs [get_ports -quiet "$port $port\\\[*\\\]" -filter "direction == output"]
    if {[llength $inputs] + [llength $outputs] == 0} {
      error "port budget of $design names no port $port"
    }
    if {[llength $inputs]} {
      set_input_delay -max $arrival -clock clk $inputs
    }
    if {[llength $outputs]} {
      set_output_delay -max [expr {$clk_period - $arrival}] -clock clk $outputs
    }
  }
}
