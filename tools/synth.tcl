# Synthesis of one top at the ASAP7 slow corner, with timing reports.
# Words: file list, top, SDC, output folder, then optional defines.
lassign $argv file_list top sdc out_dir
set defines [lrange $argv 4 end]
file mkdir $out_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib_dir/asap7sc7p5t_$group
}
# Macros last, because the first library sets the time unit
foreach macro {fakeram7_256x32 fakeregfile_64x64} {
  read_liberty $lib_dir/$macro.lib
}

# File list: +incdir+ lines and source files, relative to the working folder
set sources {}
set includes {}
set fh [open $file_list r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} continue
  if {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $fh

set options [list -top $top]
foreach dir $includes { lappend options -include $dir }
foreach define $defines { lappend options -define $define }
read_rtl {*}$options {*}$sources
set_design_rules -same_polarity
link_design $top
read_sdc $sdc
# Inner stages guide the equivalence checker and leave the netlist as it is
set synth_options {-effort medium}
if {[info exists ::env(SYNTH_STAGES)]} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
synthesize {*}$synth_options

write_verilog $out_dir/$top.v
report_checks -path_count 20 > $out_dir/timing.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt

# Worst endpoint of each unit, by the instance names of the core
foreach {unit pattern} {ous_ctl u_core.u_ctl* ous_fe u_core.g_reader*u_fe.* ous_fse u_core.g_reader*u_fse.* \
                        ous_lad u_core.u_lad* ous_itp u_core.u_itp* ous_jeq u_core.g_joint*u_jeq* \
                        ous_tl u_core.u_tl* ous_sm u_core.u_sm* ous_pck u_core.u_pck*
                        ous_acq u_core.u_acq* ous_fse_lms u_core.g_reader*u_fse.u_lms* ous_tl_lms u_core.u_tl.u_lms*} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    puts "no registers matched for $unit"
    continue
  }
  report_checks -to $cells -format end > $out_dir/timing_$unit.rpt
}
