# gatesyn script: synthesize one build against the ASAP7 slow corner and write the reports
#
# Words: OUT_DIR TOP EFFORT FILE_LIST SDC PARAM=VALUE..
lassign $argv out_dir top effort file_list sdc_file
set params [lrange $argv 5 end]

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

# Standard cells first, since the first library sets the time unit (ps)
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty $lib_dir/$name
}
read_liberty [glob $lib_dir/fakeram7_*.lib]
read_liberty [glob $lib_dir/fakeregfile_*.lib]

# The platform's barred cells, but for the clock gate that the wrapper instantiates
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
unset_dont_use ICGx2_ASAP7_75t_R

# Sources in the order of the file list
set files {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend files $line
}
close $handle

# The routed netlist's equivalence check names stored values, so a flattened
# unit keeps every register in the polarity of its source
if {[info exists ::env(SYNTH_FLAT)] && $::env(SYNTH_FLAT) eq "1"} {
  set_design_rules -same_polarity
}

set read_args [list -top $top -define JR_MACROS=1]
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$files

# Each unit stays a module, so its cells, area and slack can be told apart. A unit
# synthesized alone keeps every module below it instead, for its area breakdown.
# SYNTH_FLAT=1 flattens the unit for layout and writes the stages that the
# equivalence check of the routed netlist reads.
set flat [expr {[info exists ::env(SYNTH_FLAT)] && $::env(SYNTH_FLAT) eq "1"}]
set units {jr_regs jr_fetch jr_rmd jr_rc jr_rdo jr_pred jr_xfm jr_recon jr_lf jr_cabac jr_nal jr_axi_wr_arb}
if {$flat} {
  set_keep_hierarchy -none
} elseif {$top eq "jr_venc"} {
  set_keep_hierarchy -ports $units
} else {
  set_keep_hierarchy -all
}

set_thread_count $threads
set_build_cache $out_dir/cache

read_sdc $sdc_file

if {$flat} {
  file delete -force $out_dir/stages
  synthesize -effort $effort -stages $out_dir/stages
} else {
  synthesize -effort $effort
}

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 1 > $out_dir/worst_path.txt

write_netlist $out_dir/$top.v
