# Constraints of jr_venc before placement
source [file join [file dirname [info script]] jr_venc.sdc]

# The registered reset rst_n_r reaches every flop through one net that gets its buffer tree
# only at placement, so that net alone is taken as ideal until then. The reset register, the
# i_rst_n port and all logic behind the net (clock-gate enables, RAM enables and unit resets
# combined with abort) are still timed. A unit synthesized alone gets the net at its i_rst_n.
set reset_net [get_nets -quiet rst_n_r]
if {[llength $reset_net] == 0} {
  set reset_net [get_nets -quiet i_rst_n]
}
set_ideal_network -no_propagation $reset_net
