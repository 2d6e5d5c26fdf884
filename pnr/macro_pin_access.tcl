# Routing keep-out at the pin edge of the 128x64 register file

# The signal pins of fakeregfile_128x64 are 24 nm squares on metal 4 whose
# inner ends lie 24 nm from the macro's metal 4 supply straps. A via from
# metal 5 or metal 3 onto such a pin has a metal 4 pad wider than the pin,
# which then reaches into that gap. Blocking metal 5 and its vias over the
# pin column leaves the router a straight metal 4 wire from outside the
# macro into each pin. Metal 3 is already blocked inside the macro.

# The flow sources this file inside a procedure, so the settings are arguments
# layers: blocked layers; outside, inside: um outward from the pin edge and
# inward to the macro's metal 4 obstruction
proc pin_keepout_instance {inst layers outside inside} {
  set block [ord::get_db_block]
  set tech [[ord::get_db] getTech]
  set box [$inst getBBox]
  set outside [ord::microns_to_dbu $outside]
  set inside [ord::microns_to_dbu $inside]

  # Span of the signal pins, as the macro is placed
  set pins_x0 [$box xMax]
  set pins_x1 [$box xMin]
  set pins_y0 [$box yMax]
  set pins_y1 [$box yMin]
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set pins_x0 [expr {min($pins_x0, [$pin xMin])}]
    set pins_x1 [expr {max($pins_x1, [$pin xMax])}]
    set pins_y0 [expr {min($pins_y0, [$pin yMin])}]
    set pins_y1 [expr {max($pins_y1, [$pin yMax])}]
  }

  # Pin edge on the left or on the right
  if {$pins_x0 == [$box xMin]} {
    set x0 [expr {[$box xMin] - $outside}]
    set x1 [expr {[$box xMin] + $inside}]
  } elseif {$pins_x1 == [$box xMax]} {
    set x0 [expr {[$box xMax] - $inside}]
    set x1 [expr {[$box xMax] + $outside}]
  } else {
    error "pin keep-out: [$inst getName] has no signal pins on a vertical edge"
  }

  foreach name $layers {
    set layer [$tech findLayer $name]
    odb::dbObstruction_create $block $layer $x0 $pins_y0 $x1 $pins_y1
  }
  puts "pin keep-out: [$inst getName] on $layers,\
    x [ord::dbu_to_microns $x0] to [ord::dbu_to_microns $x1] um"
}

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_128x64"} {
    pin_keepout_instance $inst {V4 M5} 0.036 0.100
  }
}
