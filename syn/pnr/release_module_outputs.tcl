source [file join [file dirname [info script]] module_outputs.tcl]
set nets [module_output_nets]
if {[llength $nets] > 0} {
  unset_dont_touch $nets
}
puts "released [llength $nets] nets at the outputs of kept modules"
