# REGISTER-FILE PIN ACCESS
# The pins of the register-file macros are 24 nm squares on M4 at one edge, 24 nm from the ends of
# the macros' own wide M4 supply stripes. A via from M5 onto such a pin puts its M4 enclosure next
# to a stripe end and breaks the wide-metal spacing, and the M5 track over the pin column cannot
# take every pin. We keep M5 off a strip along the pin edge, so that every pin is reached by a
# straight M4 wire from the channel.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set keepout [expr {round(0.15 * $dbu)}]
set strip_layers {M5}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile* [$master getName]]} {
    continue
  }

  # Pin edge from the placed signal pins
  set left ""
  set right ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$left eq "" || [$box xMin] < $left} {
      set left [$box xMin]
    }
    if {$right eq "" || [$box xMax] > $right} {
      set right [$box xMax]
    }
  }
  if {$left eq ""} {
    continue
  }
  set outline [$inst getBBox]
  if {[expr {$left - [$outline xMin]}] < [expr {[$outline xMax] - $right}]} {
    set edge [$outline xMin]
  } else {
    set edge [$outline xMax]
  }

  foreach name $strip_layers {
    odb::dbObstruction_create $block [$tech findLayer $name] [expr {$edge - $keepout}] \
      [$outline yMin] [expr {$edge + $keepout}] [$outline yMax]
  }
  puts "pin access strip on $strip_layers at x [expr {double($edge) / $dbu}] um for [$inst getName]"
}
