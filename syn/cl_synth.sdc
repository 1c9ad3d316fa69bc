# Timing constraints for every synthesized unit, ASAP7 times in ps

# 384 MHz, the only clock. Ideal before clock tree synthesis.
create_clock -name clk -period 2604 [get_ports clk_i]

# Setup margin for clock jitter and the skew left after clock tree synthesis,
# about 4% of the period
set_clock_uncertainty -setup 100 [get_clocks clk]

# Every unit port meets logic in a neighbouring unit, or the AXI fabric at the
# top. Each side gets 40% of the period (1042 ps) for its boundary logic,
# which leaves 20% for a combinational pass through the unit, such as a ready
# that follows a valid. A path through the boundary logic of two units is
# checked in the whole-design run, where no budget applies.
set non_clock_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend non_clock_inputs $port
  }
}
set_input_delay -clock clk 1042 $non_clock_inputs
set_output_delay -clock clk 1042 [all_outputs]

# Inputs are driven as by the smallest buffer the flow allows, outputs load
# four buffer inputs, as the flow assumes for ABC (3.898 fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 3.898 [all_outputs]

# The reset is not buffered before placement, so its tree is ideal here and
# its assertion is asynchronous. Recovery and removal checks are switched off
# in the STA script, and the port itself is a false path.
set_ideal_network [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
