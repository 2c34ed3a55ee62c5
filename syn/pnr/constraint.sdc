# One clock at 400 MHz (ASAP7 units are ps)
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# The flops on the other side of every port, in the neighbouring unit or in the
# SoC, hang on the same balanced clock tree as this unit's own flops. So the
# port delays are taken from the clock at one of our flops, which is the ideal
# edge before clock tree synthesis and includes the tree's insertion delay
# after it. Taken from the clock port instead, every input would miss hold by
# the whole insertion delay.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [get_full_name $pin]
    break
  }
}

# Ports see 20% of the period outside the unit at most and 2% at least
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set budget_max [expr {$clk_period * 0.2}]
set budget_min [expr {$clk_period * 0.02}]
set_input_delay -max $budget_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $budget_min -clock clk -reference_pin $reference $inputs
set_output_delay -max $budget_max -clock clk -reference_pin $reference $outputs
set_output_delay -min $budget_min -clock clk -reference_pin $reference $outputs

# rst_ni takes the same budget as a data input and has no exception. Its
# assertion is asynchronous, but the SoC's reset synchronizer releases it on a
# clock edge, so its release is timed here as recovery and removal.
