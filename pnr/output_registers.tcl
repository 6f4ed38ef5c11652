# Global placement can leave a register that drives an output port far from
# its pin, between the pin and the logic that loads it. Every such register
# is moved beside its pin, with the buffers and inverters between them, and
# detailed placement legalizes the moved cells afterwards.
set block [ord::get_db_block]
set core [$block getCoreArea]
set chain_limit 4

proc null {object} {
  return [expr {$object eq "" || $object eq "NULL"}]
}

proc net_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      return [$iterm getInst]
    }
  }
  return ""
}

proc repeater_input {inst} {
  if {![regexp {^(BUF|HB|INV)} [[$inst getMaster] getName]]} {
    return ""
  }
  foreach iterm [$inst getITerms] {
    if {[$iterm isInputSignal]} {
      return [$iterm getNet]
    }
  }
  return ""
}

# pins of each register and its repeaters
array set pins {}
array set cells {}
foreach bterm [$block getBTerms] {
  if {[$bterm getIoType] ne "OUTPUT" || [null [$bterm getNet]]} {
    continue
  }
  set box [$bterm getBBox]
  set pin [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]

  set net [$bterm getNet]
  set chain {}
  set register ""
  for {set depth 0} {$depth <= $chain_limit} {incr depth} {
    set driver [net_driver $net]
    if {[null $driver]} {
      break
    }
    if {[[$driver getMaster] isSequential]} {
      set register $driver
      break
    }
    set net [repeater_input $driver]
    if {[null $net]} {
      break
    }
    lappend chain $driver
  }
  if {$register eq ""} {
    continue
  }

  foreach inst [linsert $chain end $register] {
    set name [$inst getName]
    set cells($name) $inst
    lappend pins($name) $pin
  }
}

# move to the mean of the pins, inside the core
set moved 0
foreach name [array names cells] {
  set inst $cells($name)
  set master [$inst getMaster]
  set sum_x 0
  set sum_y 0
  foreach pin $pins($name) {
    lassign $pin pin_x pin_y
    incr sum_x $pin_x
    incr sum_y $pin_y
  }
  set count [llength $pins($name)]
  set x [expr {$sum_x / $count - [$master getWidth] / 2}]
  set y [expr {$sum_y / $count - [$master getHeight] / 2}]
  set x [expr {max([$core xMin], min($x, [$core xMax] - [$master getWidth]))}]
  set y [expr {max([$core yMin], min($y, [$core yMax] - [$master getHeight]))}]
  $inst setLocation $x $y
  $inst setPlacementStatus PLACED
  incr moved
}
puts "output registers: moved $moved cells beside their pins"
