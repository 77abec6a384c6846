# nets at the output pins of the kept modules
proc module_output_nets {} {
  set nets {}
  foreach cell [get_cells *] {
    if {![get_property $cell is_hierarchical]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne ""} {
        lappend nets $net
      }
    }
  }
  return $nets
}
