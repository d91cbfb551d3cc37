# Slice timing constraints for layout
# Times are in picoseconds, the unit of the ASAP7 libraries.

set clk_period 2500
set io_max [expr {$clk_period * 0.4}]
set in_min 50
set out_min 0

create_clock -name clk -period $clk_period [get_ports clk]

# The flops beside the slice at the top level hang on the same clock tree as its own.
# The ports are therefore timed against a virtual clock that the router gives the
# arrival of the slice's clock at its registers as source latency.
create_clock -name clk_ports -period $clk_period

# Give every data port a late and an early delay
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk_ports $data_inputs
set_input_delay -min $in_min -clock clk_ports $data_inputs
set_output_delay -max $io_max -clock clk_ports [all_outputs]
set_output_delay -min $out_min -clock clk_ports [all_outputs]

# The reset is asserted asynchronously and released by the system's reset synchronizer,
# which must meet recovery and removal at the slice's flops. The port is not timed here.
set_false_path -from [get_ports rst_n]
