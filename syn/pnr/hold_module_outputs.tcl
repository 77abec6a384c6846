# Dead logic removal at floorplan sees through the ports of the kept modules and takes the drivers
# of output bits that no other unit reads, so that a unit no longer matches its RTL alone. Those
# nets are held until the end of floorplan.
source [file join [file dirname [info script]] module_outputs.tcl]
set nets [module_output_nets]
if {[llength $nets] > 0} {
  set_dont_touch $nets
}
puts "held [llength $nets] nets at the outputs of kept modules"
