# placed units timed together, an output joined to every input of the same name
set units $::env(JOINED_UNITS)
set work $::env(JOINED_WORK)
set report_file $::env(JOINED_REPORT)
foreach lib $::env(JOINED_LIBS) {
  read_liberty $lib
}

# port bits of every unit, grouped into buses
array set width {}
array set drivers {}
array set loads {}
array set unit_ports {}
foreach unit $units {
  read_verilog $work/$unit/placed.v
  link_design $unit
  foreach port [get_ports *] {
    set name [get_full_name $port]
    set index 0
    regexp {^(.*)\[(\d+)\]$} $name -> name index
    if {![info exists width($name)] || $width($name) <= $index} {
      set width($name) [expr {$index + 1}]
    }
    if {[get_property $port direction] == "output"} {
      lappend drivers($name) $unit
    } else {
      lappend loads($name) $unit
    }
    lappend unit_ports($unit) $name
  }
}

# wrapper, in which a name that one unit drives and another reads is a net
set joined {}
set declarations {}
set port_names {}
foreach name [lsort [array names width]] {
  set range ""
  if {$width($name) > 1} {
    set range "\[[expr {$width($name) - 1}]:0\] "
  }
  if {[info exists drivers($name)] && [info exists loads($name)]} {
    lappend declarations "  wire $range\\$name ;"
    lappend joined $name
  } elseif {[info exists drivers($name)]} {
    lappend declarations "  output $range\\$name ;"
    lappend port_names "\\$name "
  } else {
    lappend declarations "  input $range\\$name ;"
    lappend port_names "\\$name "
  }
}
set wrapper_file [file rootname $report_file].v
set wrapper [open $wrapper_file w]
puts $wrapper "module joined_units ([join $port_names {, }]);"
puts $wrapper [join $declarations "\n"]
foreach unit $units {
  set connections {}
  foreach name [lsort -unique $unit_ports($unit)] {
    lappend connections "    .\\$name (\\$name )"
  }
  puts $wrapper "  $unit u_$unit (\n[join $connections ",\n"]\n  );"
}
puts $wrapper "endmodule"
close $wrapper

# a link drops the modules read before it, so every netlist is read again
foreach unit $units {
  read_verilog $work/$unit/placed.v
}
read_verilog $wrapper_file
link_design joined_units
foreach unit $units {
  read_spef -path u_$unit $work/$unit/placed_slow.spef
}
read_sdc $::env(JOINED_SDC)

# Worst path through each joined name, over all its bits. A search through a
# net between two hierarchical pins finds nothing, so it goes through the pins
# of the driving unit.
array set pins {}
foreach unit $units {
  foreach pin [get_pins -of_objects [get_cells u_$unit]] {
    set name [string range [get_full_name $pin] [string length u_$unit/] end]
    regexp {^(.*)\[\d+\]$} $name -> name
    if {[info exists drivers($name)] && [lsearch -exact $drivers($name) $unit] >= 0} {
      lappend pins($name) $pin
    }
  }
}
# A path from a port of the joined design still has that port's budget, so the
# paths that start at a register of the joined units are listed apart.
set report [open $report_file w]
puts $report "units $units"
set registers [all_registers -clock_pins]
foreach name $joined {
  foreach {kind from} [list any {} register [list -from $registers]] {
    foreach path_end [find_timing_paths -path_delay max -sort_by_slack {*}$from \
      -through $pins($name) -group_path_count 1 -endpoint_path_count 1] {
      puts $report [format "%s %s %.3f %s %s" $kind $name [get_property $path_end slack] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
close $report
