# Outputs that another unit reads can be buffered again. Unread and constant ones stay held,
# because a later step would remove their drivers.
source [file join [file dirname [info script]] module_outputs.tcl]
set constant [constant_output_nets]
set nets {}
foreach net [module_output_nets read] {
  if {$net ni $constant} {
    lappend nets $net
  }
}
set drivers [module_output_drivers $nets]
set unread_drivers [module_output_drivers [concat [module_output_nets unread] $constant]]
set released {}
foreach cell $drivers {
  if {$cell ni $unread_drivers} {
    lappend released $cell
  }
}
set drivers $released
if {[llength $constant] > 0} {
  set_dont_touch $constant
  set_dont_touch [module_output_drivers $constant]
}
if {[llength $nets] > 0} {
  unset_dont_touch $nets
}
if {[llength $drivers] > 0} {
  unset_dont_touch $drivers
}
puts "released [llength $nets] nets at the outputs of kept modules and [llength $drivers] cells that drive them,\
  kept [llength $constant] nets of constant outputs"
