source [file join [file dirname [info script]] module_outputs.tcl]
set nets [module_output_nets]
set drivers [module_output_drivers $nets]
if {[llength $nets] > 0} {
  unset_dont_touch $nets
}
if {[llength $drivers] > 0} {
  unset_dont_touch $drivers
}
puts "released [llength $nets] nets at the outputs of kept modules and [llength $drivers] cells that drive them"
