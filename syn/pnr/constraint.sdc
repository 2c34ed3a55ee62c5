# One clock at 400 MHz (ASAP7 units are ps)
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# Ports see 20% of the period outside the unit at most and 2% at least
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $data_inputs
set_input_delay -min [expr {$clk_period * 0.02}] -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.02}] -clock clk [all_outputs]

# rst_ni is asserted asynchronously and released by the SoC's reset
# synchronizer one level up, where its recovery and removal are timed
set_false_path -from [get_ports rst_ni]
