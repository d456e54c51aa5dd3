# Constraints of jr_venc before placement
source [file join [file dirname [info script]] jr_venc.sdc]

# The synchronous reset reaches every flop through one unbuffered net until
# placement builds its tree, so only data pins are timed before then.
set_false_path -from [get_ports i_rst_n]
