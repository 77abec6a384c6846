# nets at the output pins of the kept modules, on both sides of each pin, and the cells that drive
# them; an output that no other unit reads has no net outside, only the one inside
proc module_output_nets {} {
  set nets {}
  foreach cell [get_cells *] {
    if {![get_property $cell is_hierarchical]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      set outside [get_nets -quiet -of_objects $pin]
      if {$outside ne ""} {
        lappend nets $outside
      }
      set inside [get_nets -quiet [get_full_name $pin]]
      if {$inside ne ""} {
        lappend nets $inside
      }
    }
  }
  return [lsort -unique $nets]
}

proc module_output_drivers {nets} {
  set drivers {}
  foreach net $nets {
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set cell [get_cells -quiet -of_objects $pin]
      if {$cell ne "" && ![get_property $cell is_hierarchical]} {
        lappend drivers $cell
      }
    }
  }
  return [lsort -unique $drivers]
}
