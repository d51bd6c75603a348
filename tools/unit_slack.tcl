# worst setup slack of each unit, from a timed flat netlist
#
# set before sourcing:
#   unit_top      top module
#   unit_reset    reset input
#   unit_modules  modules that count as units, the deepest one on an instance path wins
#   unit_files    RTL source files
#   unit_paths    named path groups, {name {from patterns} {to patterns}} each
#   unit_report   output file
#
# an endpoint belongs to the deepest listed module among the instances of its name, and
# to the top if none is listed. output ports belong to the top.

# instances of each module, from the sources
proc unit_instance_map {files} {
  set map [dict create]
  foreach file $files {
    set channel [open $file]
    set text [read $channel]
    close $channel
    set parent ""
    set pending ""
    foreach line [split $text \n] {
      regsub {//.*$} $line {} line
      if {[regexp {^\s*module\s+(\w+)} $line -> name]} {
        set parent $name
        set pending ""
      } elseif {[regexp {^\s*(\w+)\s+(\w+)\s*\(} $line -> module instance]
                && $module ni {module function task if else for case begin}} {
        dict set map $parent $instance $module
        set pending ""
      } elseif {[regexp {^\s*(\w+)\s*#\s*\(} $line -> module]} {
        set pending $module
      } elseif {$pending ne "" && [regexp {^\s*\)\s*(\w+)\s*\(} $line -> instance]} {
        dict set map $parent $instance $pending
        set pending ""
      }
    }
  }
  return $map
}

# unit of a hierarchical cell name (a.b[0].c.reg_name)
proc unit_of {map top modules name} {
  set module $top
  set unit $top
  foreach part [split $name .] {
    regsub {\[[0-9]+\]$} $part {} part
    if {[dict exists $map $module $part]} {
      set module [dict get $map $module $part]
      if {$module in $modules} {
        set unit $module
      }
    }
  }
  return $unit
}

# start and cell count of the worst path into one endpoint
proc unit_path {pin file} {
  report_checks -to $pin > $file
  set channel [open $file]
  set text [read $channel]
  close $channel
  set start "?"
  regexp -line {^Startpoint ([^,\s]+)} $text -> start
  set depth [regexp -all -line {\S+ -> \S+ \(} $text]
  return [list $start $depth]
}

set unit_map [unit_instance_map $unit_files]
if {![dict exists $unit_map $unit_top]} {
  error "unit_slack.tcl: no instances found under $unit_top"
}

# modules instantiated below the top
set unit_built [list $unit_top]
for {set index 0} {$index < [llength $unit_built]} {incr index} {
  set parent [lindex $unit_built $index]
  if {[dict exists $unit_map $parent]} {
    foreach module [dict values [dict get $unit_map $parent]] {
      if {$module ni $unit_built} {
        lappend unit_built $module
      }
    }
  }
}

set scratch "$unit_report.path"
set channel [open $unit_report w]
puts $channel "# unit slack_ps depth endpoint startpoint"

# the reset input reaches every control register through an unbuffered net until the
# layout builds its tree, so its paths are listed on their own line and then left out
# of the unit figures by a false path that holds for this report alone
report_checks -from [get_ports $unit_reset] > $scratch
set text [read [set path_channel [open $scratch]]]
close $path_channel
if {![regexp -line {^\s*(-?[0-9.]+)\s+slack} $text -> slack]} {
  error "unit_slack.tcl: no timed path from $unit_reset"
}
regexp -line {arrival at (\S+)} $text -> end
set depth [regexp -all -line {\S+ -> \S+ \(} $text]
puts $channel [format "%-12s %10.1f %5d %s %s" reset $slack $depth $end $unit_reset]
set_false_path -from [get_ports $unit_reset]

# worst endpoint of each unit
set unit_worst [dict create]
set unit_count 0
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack > 1e29} {
    continue
  }
  incr unit_count
  set name [get_full_name $pin]
  set cell [regsub {/[^/]*$} $name {}]
  set unit [unit_of $unit_map $unit_top $unit_modules $cell]
  if {![dict exists $unit_worst $unit] || $slack < [lindex [dict get $unit_worst $unit] 0]} {
    dict set unit_worst $unit [list $slack $pin $name]
  }
}
if {$unit_count == 0} {
  error "unit_slack.tcl: no timed endpoint"
}

foreach unit [concat [list $unit_top] $unit_modules] {
  if {![dict exists $unit_worst $unit]} {
    if {$unit in $unit_built} {
      puts $channel [format "%-12s %10s" $unit "no endpoint of its own"]
    } else {
      puts $channel [format "%-12s %10s" $unit "not in the design"]
    }
    continue
  }
  lassign [dict get $unit_worst $unit] slack pin name
  lassign [unit_path $pin $scratch] start depth
  puts $channel [format "%-12s %10.1f %5d %s %s" $unit $slack $depth $name $start]
}

# named path groups
foreach group $unit_paths {
  lassign $group label from to
  set starts {}
  foreach pattern $from {
    set starts [concat $starts [get_ports -quiet $pattern]]
  }
  set ends {}
  foreach pattern $to {
    set ends [concat $ends [get_pins -quiet $pattern]]
  }
  if {[llength $starts] == 0 || [llength $ends] == 0} {
    error "unit_slack.tcl: path group $label matches no start or no end"
  }
  report_checks -from $starts -to $ends > $scratch
  set text [read [set path_channel [open $scratch]]]
  close $path_channel
  set path_channel [open "[file rootname $unit_report]_$label.txt" w]
  puts -nonewline $path_channel $text
  close $path_channel
  if {![regexp -line {^\s*(-?[0-9.]+)\s+slack} $text -> slack]} {
    error "unit_slack.tcl: no timed path in group $label"
  }
  regexp -line {arrival at (\S+)} $text -> end
  set start "?"
  regexp -line {^Startpoint ([^,\s]+)} $text -> start
  set depth [regexp -all -line {\S+ -> \S+ \(} $text]
  puts $channel [format "path %-7s %10.1f %5d %s %s" $label $slack $depth $end $start]
}
close $channel
file delete $scratch
