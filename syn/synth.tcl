# Yosys synthesis of one top module on ASAP7 RVT cells at the slow corner
yosys -import

set top $::env(SYN_TOP)
set out_dir $::env(SYN_OUT)
set file_list $::env(SYN_FILE_LIST)
set period_ps $::env(SYN_PERIOD_PS)
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Slow corner libraries, as the flow lists them for CORNER=WC
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set dff_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_libs [lsort [concat \
  [glob $lib_dir/fakeram7_*.lib] \
  [glob $lib_dir/fakeregfile_*.lib]]]

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set stat_args $lib_args
foreach lib $macro_libs {
  lappend stat_args -liberty $lib
}

# Same exclusions as the flow: fractional drive strengths, scan and clock gates
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# Cells and macros as black boxes
read_liberty -overwrite -setattr liberty_cell -lib {*}$cell_libs {*}$macro_libs

# Elaborate
set black_boxes {}
foreach module [split $::env(SYN_BLACKBOX) ","] {
  if {$module ne ""} {
    lappend black_boxes --blackboxed-module $module
  }
}
read_slang -DSYNTHESIS -DCL_ASAP7_MACROS --ignore-assertions --keep-hierarchy \
  {*}$black_boxes -f $file_list --top $top
setattr -unset init
hierarchy -check -top $top

# Coarse and fine synthesis, hierarchy kept so repeated units map once
# Carry chains map to Kogge-Stone prefix trees before the full adders are
# extracted, as in the flow, so counters do not become ripple chains
set lcu_map [list -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]
synth -top $top -run :fine {*}$lcu_map
synth -top $top -run fine:check {*}$lcu_map
chformal -remove
delete t:\$print
renames -wire
opt -purge

# Full adders
extract_fa
techmap -map $platform/yoSys/cells_adders_R.v
techmap
opt -fast -purge

# Latches, flops
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

# Combinational mapping against the clock period. The flow's speed script
# (five rounds of &syn2 and &dch) runs for about eight minutes per 100,000
# cells, too long for the two engines, so we use the Yosys default delay
# script unless SYN_ABC_SCRIPT names another.
set constr_file $out_dir/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_script {}
if {[info exists ::env(SYN_ABC_SCRIPT)] && $::env(SYN_ABC_SCRIPT) ne ""} {
  set abc_script [list -script $::env(SYN_ABC_SCRIPT)]
}
abc {*}$abc_script {*}$lib_args {*}$dont_use_args -constr $constr_file -D $period_ps

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# Reports and netlist
tee -o $out_dir/check.txt check
tee -o $out_dir/stat.txt stat -top $top {*}$stat_args
tee -q -o $out_dir/stat.json stat -json -top $top {*}$stat_args
check -assert -mapped
write_verilog -noattr -nohex -nodec $out_dir/netlist.v
