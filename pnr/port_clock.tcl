# Port clock from the unit's own clock tree, measured again at each stage
# that repairs or signs off timing, because the tree's delays move with the
# parasitics (about 90 ps at the fast corner in cl_regs from placement
# estimates to extracted wires)

# Rise arrival of the clock at a pin in one corner, earliest and latest
proc cl_pin_arrival {pin corner} {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  if {![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> earliest latest]} {
    error "port_clock: no rise arrival of clk at [get_full_name $pin] in $corner:\n$text"
  }
  return [list $earliest $latest]
}

# Flip-flop clock pins only. The flow's tree reaches macro clock pins well
# ahead of the registers (137 to 183 ps in cl_axi), a skew that a balanced
# chip tree does not give a neighbour's launching register.
proc cl_flop_clock_pins {} {
  set pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![get_property $cell is_macro] && ![get_property $cell is_memory]} {
      lappend pins $pin
    }
  }
  if {$pins eq {}} {
    error "port_clock: no flip-flop clock pin"
  }
  return $pins
}

proc cl_set_port_clock {stage} {
  set inputs {}
  foreach port [all_inputs] {
    if {[get_name $port] ne "clk_i"} {
      lappend inputs $port
    }
  }
  set outputs [all_outputs]

  # Earliest and latest flip-flop of each corner
  set pins [cl_flop_clock_pins]
  set figures {}
  foreach corner $::env(CORNERS) {
    set earliest_pin {}
    set latest_pin {}
    foreach pin $pins {
      lassign [cl_pin_arrival $pin $corner] early late
      if {$earliest_pin eq {} || $early < $earliest} {
        set earliest $early
        set earliest_pin $pin
      }
      if {$latest_pin eq {} || $late > $latest} {
        set latest $late
        set latest_pin $pin
      }
    }
    dict set figures $corner [list $earliest $latest $earliest_pin $latest_pin]
    utl::metric_float "clock__insertion__min__corner:$corner" $earliest
    utl::metric_float "clock__insertion__max__corner:$corner" $latest
  }

  # Hold: inputs launch at the earliest flip-flop and outputs are captured at
  # the latest, each referred to that flip-flop's clock pin, so that every
  # corner takes the pin's arrival in its own tree and later stages follow
  # the tree without measuring again. The pins are the fast corner's, whose
  # hold checks are the tight ones, chosen once after clock tree synthesis.
  # They are not replaced later, because OpenROAD crashed in the next timing
  # update after a reference-pin delay had been removed.
  set pin_file $::env(RESULTS_DIR)/port_clock_pins.txt
  if {$stage eq "cts" && ![info exists ::cl_port_pins_set]} {
    set ::cl_port_pins_set 1
    lassign [dict get $figures BC] - - hold_in_pin hold_out_pin
    unset_input_delay -min -clock clk $inputs
    unset_output_delay -min -clock clk $outputs
    set_input_delay -clock clk -min -20 -reference_pin $hold_in_pin -add_delay $inputs
    set_output_delay -clock clk -min -64 -reference_pin $hold_out_pin -add_delay $outputs
    set file [open $pin_file w]
    puts $file "[get_full_name $hold_in_pin] [get_full_name $hold_out_pin]"
    close $file
  } else {
    set file [open $pin_file]
    lassign [read $file] hold_in_name hold_out_name
    close $file
    set hold_in_pin [get_pins $hold_in_name]
    set hold_out_pin [get_pins $hold_out_name]
  }
  set report {}
  foreach corner $::env(CORNERS) {
    set hold_in [lindex [cl_pin_arrival $hold_in_pin $corner] 0]
    set hold_out [lindex [cl_pin_arrival $hold_out_pin $corner] 1]
    utl::metric_float "port_clock__hold__min__corner:$corner" $hold_in
    utl::metric_float "port_clock__hold__max__corner:$corner" $hold_out
    lassign [dict get $figures $corner] earliest latest
    lappend report "$corner flops $earliest to $latest, hold $hold_in $hold_out"
  }

  # Setup: the virtual clocks take the latest flip-flop of any corner for
  # inputs and the earliest of any corner for outputs. OpenSTA allows one
  # reference pin for a port's minimum and maximum delay, and this keeps
  # every corner's setup check on the safe side.
  set setup_in {}
  set setup_out {}
  foreach corner $::env(CORNERS) {
    lassign [dict get $figures $corner] earliest latest
    if {$setup_in eq {} || $latest > $setup_in} {
      set setup_in $latest
    }
    if {$setup_out eq {} || $earliest < $setup_out} {
      set setup_out $earliest
    }
  }
  set_clock_latency -source $setup_in [get_clocks port_in_clk]
  set_clock_latency -source $setup_out [get_clocks port_out_clk]
  utl::metric_float "port_clock__setup__in" $setup_in
  utl::metric_float "port_clock__setup__out" $setup_out
  puts "port_clock: $stage [join $report {, }], setup $setup_in $setup_out ps"
}

# The flow's timing repair at this stage starts from a fresh port clock, and
# its hold repair may add buffers up to the design's own instance count. With
# the flow's default of 20%, a RAM wrapper stopped with -133 ps left, because
# its macro clock pins get the clock about 150 ps after the registers that
# write them, and every macro data pin needs several buffers.
proc cl_wrap_repair {stage} {
  if {[info procs repair_timing_helper_stock] eq ""} {
    rename repair_timing_helper repair_timing_helper_stock
    proc repair_timing_helper {args} [format {
      cl_set_port_clock %s
      repair_timing_helper_stock {*}$args -max_buffer_percent 100
    } $stage]
  }
}
