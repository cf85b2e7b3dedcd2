# 480 MHz, asap7 timing is in picoseconds
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Each side of a port gets 30% of the cycle, leaving 40% for a path straight
# through.
set input_delay_max [expr {0.3 * $clk_period}]
# Input ports that drive RAM macro pins directly would otherwise fail the
# macro's 50 ps hold time in a unit alone. In the large build's linked top the
# earliest arrival at such a pin, from a register of the neighbouring unit, is
# 74.9 ps at the BC corner (sample packer into the write DMA buffer) and 156.3
# ps at the WC corner, before placement and with ideal clocks.
set input_delay_min 74
set output_delay_max [expr {0.3 * $clk_period}]
set output_delay_min 0

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
