# Dead logic removal sees through the ports of the kept modules and takes the drivers of output
# bits that no other unit reads, so that a unit no longer matches its RTL alone. The nets at the
# outputs and their drivers are held through floorplan, unread and constant ones to the end.
source [file join [file dirname [info script]] module_outputs.tcl]
set nets [concat [module_output_nets read] [module_output_nets unread]]
set drivers [module_output_drivers $nets]
if {[llength $nets] > 0} {
  set_dont_touch $nets
}
if {[llength $drivers] > 0} {
  set_dont_touch $drivers
}
puts "held [llength $nets] nets at the outputs of kept modules and [llength $drivers] cells that drive them"
