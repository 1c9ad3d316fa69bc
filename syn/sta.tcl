# Slow-corner timing of one synthesized unit
set top $::env(SYN_TOP)
set out_dir $::env(SYN_OUT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# OpenROAD needs the LEF views before the netlist
set repair [expr {[info exists ::env(SYN_REPAIR)] && $::env(SYN_REPAIR)}]
if {$repair} {
  set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
  read_lef $lef_dir/asap7_tech_1x_201209.lef
  read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
  foreach lef [lsort [concat [glob $lef_dir/fakeram7_*.lef] [glob $lef_dir/fakeregfile_*.lef]]] {
    read_lef $lef
  }
}

foreach lib [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz] {
  read_liberty $lib
}
foreach lib [lsort [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]] {
  read_liberty $lib
}

# One unit, or the whole design from every unit netlist
if {[info exists ::env(SYN_NETLISTS)]} {
  set units [open $::env(SYN_UNITS_FILE) r]
  while {[gets $units line] >= 0} {
    if {[regexp {^\s*(#|$)} $line]} {
      continue
    }
    read_verilog $::env(SYN_NETLISTS)/[lindex $line 0]/netlist.v
  }
  close $units
} else {
  read_verilog $out_dir/netlist.v
}
link_design $top
read_sdc $::env(SYN_SDC)

# Buffer trees for slew, capacitance and fanout, as the flow builds them
# after placement, with the same cells excluded
if {$repair} {
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  set_max_fanout 32 [current_design]
  repair_design
}

# The reset tree is built in placement, so its recovery and removal checks
# wait until then
set sta_recovery_removal_checks_enabled 0

# The violation count crashes OpenSTA unless the timing is already updated
set worst [sta::worst_slack_cmd max]
set tns [sta::total_negative_slack_cmd max]
set failing [sta::endpoint_violation_count max]
set report [open $out_dir/sta_summary.txt w]
puts $report "worst_slack $worst"
puts $report "tns $tns"
puts $report "failing_endpoints $failing"
puts $report "slew_violations [sta::max_slew_violation_count]"
close $report

# Every failing endpoint in full, so the report can sort them by cause
set path_count [expr {max(50, min($failing, 20000))}]
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out_dir/sta_paths.txt
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 \
  -format end > $out_dir/sta_ends.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out_dir/sta_hold.txt
