# Layout constraints of one unit alone, ASAP7 times in ps

# 384 MHz, the only clock
create_clock -name clk -period 2604 [get_ports clk_i]
set_clock_uncertainty -setup 100 [get_clocks clk]

# Each side of a unit boundary gets 40% of the period (1042 ps) for its
# logic, as in synthesis. For hold, a neighbour's register sits on the same
# balanced clock tree, so it launches one insertion delay plus a clock-to-Q
# after the ideal edge. We take 200 ps for that at the inputs, about the slow
# corner's insertion delay of a small unit. An output may change at the ideal
# edge. The reset comes from the top's synchronizer register and is timed like
# any other input, so its recovery and removal checks are made here.
set inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend inputs $port
  }
}
set_input_delay -clock clk -max 1042 $inputs
set_input_delay -clock clk -min 200 $inputs
set_output_delay -clock clk -max 1042 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Drive and load as in synthesis
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
