# nets at the output pins of the kept modules, on both sides of each pin, and the cells that drive
# them; an output that no other unit reads has no net outside, only the one inside
proc module_output_nets {which} {
  set nets {}
  foreach cell [get_cells *] {
    if {![get_property $cell is_hierarchical]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      set outside [get_nets -quiet -of_objects $pin]
      set inside [get_nets -quiet [get_full_name $pin]]
      if {$which eq "read" && $outside eq ""} {
        continue
      }
      if {$which eq "unread" && $outside ne ""} {
        continue
      }
      foreach net [list $outside $inside] {
        if {$net ne ""} {
          lappend nets $net
        }
      }
    }
  }
  return [lsort -unique $nets]
}

# the cells that drive a net
proc net_drivers {net} {
  set cells {}
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set cell [get_cells -quiet -of_objects $pin]
    if {$cell ne "" && ![get_property $cell is_hierarchical]} {
      lappend cells $cell
    }
  }
  return $cells
}

# output nets driven by a tie cell, directly or through a buffer; the flow removes such a driver
# after floorplan and leaves the reading unit's input without one
proc constant_output_nets {} {
  set constant {}
  foreach net [module_output_nets read] {
    foreach cell [net_drivers $net] {
      set master [get_property $cell ref_name]
      if {[string match TIE* $master]} {
        lappend constant $net
      } elseif {[string match BUF* $master]} {
        foreach input [get_pins -quiet -of_objects $cell -filter "direction == input"] {
          foreach source [net_drivers [get_nets -quiet -of_objects $input]] {
            if {[string match TIE* [get_property $source ref_name]]} {
              lappend constant $net
              lappend constant [get_nets -quiet -of_objects $input]
            }
          }
        }
      }
    }
  }
  return [lsort -unique $constant]
}

proc module_output_drivers {nets} {
  set drivers {}
  foreach net $nets {
    lappend drivers {*}[net_drivers $net]
  }
  return [lsort -unique $drivers]
}
