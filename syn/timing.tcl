# worst setup paths of one flow result at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(TIMING_ODB) $::env(TIMING_SDC)

set stage $::env(TIMING_STAGE)
set report [open $::env(TIMING_REPORT) w]

# The reset ports have no buffer tree before placement, so only data paths
# are timed at that stage.
if {$stage == "synthesis"} {
  set reset_ports [get_ports -quiet {rst_n datapath_rst_n}]
  if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
  }
} else {
  set work [file dirname $::env(TIMING_REPORT)]
  estimate_parasitics -placement -spef_file $work/placed.spef
  write_verilog $work/placed.v
}

proc instance_of {pin_name} {
  set slash [string last "/" $pin_name]
  if {$slash < 0} {
    return ""
  }
  return [string range $pin_name 0 [expr {$slash - 1}]]
}

# One line a path: slack, cells between the registers (buffers and inverters
# among them), start and end. The internal list leaves out the paths from and
# to the unit's ports, whose budget depends on the neighbouring unit.
proc path_line {label path_end} {
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set cells {}
  foreach point [get_property $path_end points] {
    set instance [instance_of [get_full_name [get_property $point pin]]]
    if {$instance != "" && [lsearch -exact $cells $instance] < 0} {
      lappend cells $instance
    }
  }
  set start_cell [instance_of $start]
  set end_cell [instance_of $end]
  set depth 0
  set buffers 0
  foreach cell $cells {
    if {$cell == $start_cell || $cell == $end_cell} {
      continue
    }
    incr depth
    set master [get_property [get_cells $cell] ref_name]
    if {[regexp {^sg13g2_(buf|inv)_} $master]} {
      incr buffers
    }
  }
  return [format "%s %.3f %d %d %s %s" $label $slack $depth $buffers $start $end]
}

proc list_paths {report label path_ends} {
  foreach path_end $path_ends {
    puts $report [path_line $label $path_end]
  }
}

# Worst path through each port, whose other side is timed in the neighbouring
# unit. A path end lives only until the next search, so its line is formed at
# once.
proc list_port_paths {report label direction ports} {
  set buses {}
  foreach port $ports {
    set name [get_full_name $port]
    regexp {^(.*)\[\d+\]$} $name -> name
    dict lappend buses $name $port
  }
  set ranked {}
  dict for {name bits} $buses {
    foreach path_end [find_timing_paths -path_delay max -corner slow $direction $bits \
      -group_path_count 1 -endpoint_path_count 1] {
      lappend ranked [list [get_property $path_end slack] [path_line $label $path_end]]
    }
  }
  foreach pair [lsort -real -index 0 $ranked] {
    puts $report [lindex $pair 1]
  }
}

puts $report "stage $stage"
puts $report "corner slow"
list_paths $report path [find_timing_paths -path_delay max -corner slow -sort_by_slack \
  -group_path_count 20 -endpoint_path_count 1]
list_paths $report internal [find_timing_paths -path_delay max -corner slow -sort_by_slack \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 20 -endpoint_path_count 1]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
list_port_paths $report input -from $inputs
list_port_paths $report output -to [all_outputs]

# hold with the ideal clock of a placed unit, whose clock tree is not built yet
if {$stage == "placement"} {
  puts $report "corner fast"
  list_paths $report hold [find_timing_paths -path_delay min -corner fast -sort_by_slack \
    -group_path_count 10 -endpoint_path_count 1]
}
close $report
report_tns -digits 3 >> $::env(TIMING_REPORT)

report_checks -path_delay max -corner slow -fields {fanout cap slew} -digits 3 \
  -format full_clock_expanded
