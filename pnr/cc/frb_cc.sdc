# Congestion-control engine timing constraints for layout
# Times are in picoseconds, the unit of the ASAP7 libraries.

set clk_period 2500
set io_max [expr {$clk_period * 0.4}]
set in_min 50
set out_min 0

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays on the real clock
# The engine is placed in the system as a block of its own, and the logic beside it is
# clocked from the system's tree at the engine's clock pin. The delays are therefore
# given against the clk port, so the engine's clock insertion delay counts in full.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset is asserted asynchronously and released by the system's reset synchronizer,
# which must meet recovery and removal at the engine's flops. Its paths to the flops are
# not timed here. The path through to fb_tready and db_tready stays timed, because
# fb_tready follows rst_n alone and would otherwise be left without a check.
set_false_path -from [get_ports rst_n] -to [all_registers]
