# Power of one synthesized unit at the slow corner with its clock running every cycle
#
# Environment: NETLIST (the unit's netlist), MODULE, FLOW_HOME
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty $lib_dir/$name
}
foreach lib [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}

read_verilog $::env(NETLIST)
link_design $::env(MODULE)
read_sdc [file join [file dirname [info script]] jr_venc.sdc]

# Inputs toggle at the tool's default rate
set_power_activity -input -activity 0.1 -duty 0.5

report_power -digits 6
