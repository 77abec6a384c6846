# Dead logic removal at floorplan sees through the ports of the kept modules and takes the drivers
# of output bits that no other unit reads, so that a unit no longer matches its RTL alone. Those
# nets and their drivers are held until the end of floorplan.
source [file join [file dirname [info script]] module_outputs.tcl]
set nets [module_output_nets]
set drivers [module_output_drivers $nets]
if {[llength $nets] > 0} {
  set_dont_touch $nets
}
if {[llength $drivers] > 0} {
  set_dont_touch $drivers
}
puts "held [llength $nets] nets at the outputs of kept modules and [llength $drivers] cells that drive them"
