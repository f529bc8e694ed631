# Driver of a module net

# Find the driver of a module net as a kind and a pin: a cell output, an output of a unit
# below, or an input port of the parent module or the top. An empty list means no driver.
proc net_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      return [list cell $iterm]
    }
  }
  foreach moditerm [$net getModITerms] {
    if {[[$moditerm getChildModBTerm] getIoType] eq "OUTPUT"} {
      return [list unit $moditerm]
    }
  }
  foreach modbterm [$net getModBTerms] {
    if {[$modbterm getIoType] eq "INPUT"} {
      return [list port $modbterm]
    }
  }
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      return [list port $bterm]
    }
  }
  return {}
}
