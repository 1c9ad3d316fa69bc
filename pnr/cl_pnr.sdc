# Layout constraints of one unit alone, ASAP7 times in ps

# 384 MHz, the only clock
create_clock -name clk -period 2604 [get_ports clk_i]

# The ports stand for a neighbour's registers on the same balanced tree.
# Hold is timed against clk itself: once the tree is built, pnr/port_clock.tcl
# refers the minimum delays to the clock pin of our earliest flip-flop
# (inputs) and of our latest (outputs), so each corner's check takes that
# corner's own arrival. Setup is timed against virtual copies of the clock,
# which the script gives the latest and the earliest flip-flop arrival of any
# corner. Macro clock pins are left out of both.
create_clock -name port_in_clk -period 2604
create_clock -name port_out_clk -period 2604
set_clock_uncertainty -setup 100 [all_clocks]

# Each side of a unit boundary gets 40% of the period (1042 ps) for its
# logic, as in synthesis. For hold, an input changes one clock-to-Q after the
# port clock, less 50 ps of skew between units (DFFHQNx1 at the fast corner,
# 30 ps). An output holds for a capture register's hold time plus the same
# 50 ps (DFFHQNx1 at the slow corner, 14 ps). The reset comes from the top's
# synchronizer register and is timed like any other input.
set inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend inputs $port
  }
}
set_input_delay -clock port_in_clk -max 1042 $inputs
set_input_delay -clock clk -min -20 -add_delay $inputs
set_output_delay -clock port_out_clk -max 1042 [all_outputs]
set_output_delay -clock clk -min -64 -add_delay [all_outputs]

# Drive and load as in synthesis
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
