set clk_period 2500
set io_max [expr {0.40 * $clk_period}]

# outputs hold 20 ps after clk and inputs assume as much, less than a flop's clock-to-output at BC
set io_hold 20

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_hold $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min [expr {-$io_hold}] [all_outputs]

# the reset net is unbuffered until placement, so recovery and removal at the
# register reset pins are left out of synthesis and placement, and the layout
# flow times and repairs them from the clock tree on
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
