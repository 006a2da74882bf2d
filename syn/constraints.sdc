# Gongga-ATS timing constraints (ASAP7, times in ps)
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
# Jitter does not apply to a hold check on one edge, so hold keeps a smaller
# margin than setup.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets: the MACs, host DMA and register master are synchronous to clk.
# The budgets count from the clock at a register, not from the clock port,
# because the logic on the other side of a port sits on the same clock tree.
# Without the reference every input would miss hold by the tree's insertion
# delay once the tree is built.
set clock_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.40 * $clk_period}] -reference_pin $clock_reference $data_inputs
set_input_delay -clock clk -min 30 -reference_pin $clock_reference $data_inputs
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] -reference_pin $clock_reference [all_outputs]
set_output_delay -clock clk -min 30 -reference_pin $clock_reference [all_outputs]

# Port drive and load. Every data input is driven by a mid-strength buffer of
# the neighbouring unit, and every output drives a few cell inputs (about
# 0.6 fF each) and some 10 um of wire (about 0.17 fF/um), so that the inputs
# see real transitions and the repair step sizes the port drivers. Loads are in
# fF, the library's capacitance unit.
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# The reset input is asynchronous and enters through the synchronizer only
set_input_delay -clock clk -max [expr {0.40 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min 30 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
