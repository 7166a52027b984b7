# Path naming shared by the unit and whole-design timing

# Name a flop pin by the register it holds
proc register_name {pin_name} {
  if {[llength [get_pins -quiet $pin_name]] == 0} { return $pin_name }
  set cell [get_cells -of_objects [get_pins $pin_name]]
  if {![regexp {^DFF} [get_property $cell ref_name]]} { return $pin_name }
  set net [get_nets -of_objects [get_pins [get_full_name $cell]/Q*]]
  return [get_full_name $net]
}

# Count the logic levels of a path without buffers, flops and timing models
proc logic_levels {points models} {
  set levels 0
  foreach point [lrange $points 1 end-1] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} { continue }
    set cell_name [get_property [get_cells -of_objects $pin] ref_name]
    if {![regexp {^(BUF|DFF|fake)} $cell_name] && $cell_name ni $models} { incr levels }
  }
  return $levels
}
