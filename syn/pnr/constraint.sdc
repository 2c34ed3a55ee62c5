# One clock at 400 MHz (ASAP7 units are ps)
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# Ports see 20% of the period outside the unit at most and 2% at least
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $inputs
set_input_delay -min [expr {$clk_period * 0.02}] -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.02}] -clock clk [all_outputs]

# rst_ni takes the same budget as a data input and has no exception. Its
# assertion is asynchronous, but the SoC's reset synchronizer releases it on a
# clock edge, so its release is timed here as recovery and removal.
