# Unit of an instance path: the top-level instance, or the one below u_router.
proc unit_names {path} {
  set names {}
  foreach name [split [string map {\\ ""} $path] "/."] {
    regsub {\[[0-9]+\]$} $name "" name
    # A clock gate counts with the unit whose clock it gates.
    if {[string match u_* $name] && ![string match *_gate $name] && $name ne "u_icg"} {
      lappend names [string range $name 2 end]
    }
  }
  return $names
}

proc unit_of {path} {
  set names [unit_names $path]
  if {[llength $names] == 0} {
    return ck_icn
  }
  if {[lindex $names 0] eq "router" && [llength $names] > 1} {
    return ck_[lindex $names 1]
  }
  return ck_[lindex $names 0]
}

# Every instance below one whose unit is decided by its own name belongs to that unit.
proc unit_decided {path} {
  set names [unit_names $path]
  return [expr {[llength $names] > 1 || ([llength $names] == 1 && [lindex $names 0] ne "router")}]
}

proc parent_of {pin_name} {
  return [join [lrange [split $pin_name "/"] 0 end-1] "/"]
}

# Units along a timing path, each with the delay it adds, as "ck_ibuf 1012 > ck_swalloc 1950".
proc path_shape {path_end} {
  set shape {}
  set last_unit ""
  set last_arrival 0.0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    set name [get_full_name $pin]
    # A port's arrival is the input delay outside the block.
    if {[string first "/" $name] < 0} {
      set unit port
    } else {
      set unit [unit_of [parent_of $name]]
    }
    set delay [expr {$arrival - $last_arrival}]
    set last_arrival $arrival
    if {$unit eq $last_unit} {
      lset shape end 1 [expr {[lindex $shape end 1] + $delay}]
    } else {
      lappend shape [list $unit $delay]
      set last_unit $unit
    }
  }
  set parts {}
  foreach part $shape {
    lappend parts [format "%s %.0f" {*}$part]
  }
  return [join $parts " > "]
}
