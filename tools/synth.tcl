# words: top= reset= parameters= files= sdc= libs= dont_use= threads= out=
# optional: units= unit_paths= unit_script= (per-unit slack into units.txt), free_period=,
# boxes= (modules kept as black boxes), stages= (inner stages for the equivalence checker)
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set arg($key) $value
}
foreach key {top reset parameters files sdc libs dont_use threads out} {
  if {![info exists arg($key)]} {
    error "synth.tcl: missing $key="
  }
}

# file list with +incdir+ and nested -F lists, paths relative to the list
set rtl_files {}
proc read_file_list {list} {
  global rtl_files
  set folder [file dirname $list]
  set channel [open $list]
  set words [regexp -all -inline {\S+} [regsub -all -line {//.*$} [read $channel] {}]]
  close $channel
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    incr index
    if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        read_rtl -include [file join $folder $dir]
      }
    } elseif {$word eq "-F"} {
      read_file_list [file join $folder [lindex $words $index]]
      incr index
    } else {
      read_rtl [file join $folder $word]
      lappend rtl_files [file join $folder $word]
    }
  }
}

set_thread_count $arg(threads)

# standard cells first, since the first library sets the units
read_liberty -dont_use $arg(dont_use) {*}$arg(libs)

read_rtl -top $arg(top)
if {[info exists arg(boxes)]} {
  foreach module $arg(boxes) {
    read_rtl -blackbox $module
  }
}
set_reset_inputs $arg(reset)
foreach parameter $arg(parameters) {
  read_rtl -parameter $parameter
}
read_file_list $arg(files)

set_design_rules -same_polarity

# built for speed: the period is found, and the SDC variable named here scales the port delays
if {[info exists arg(free_period)]} {
  set_free_period -variable $arg(free_period)
}
read_sdc $arg(sdc)
if {[info exists arg(stages)]} {
  synthesize -stages $arg(stages)
} else {
  synthesize
}

file mkdir $arg(out)
set report [file join $arg(out) report.txt]
write_netlist [file join $arg(out) $arg(top).v]
report_results > $report
report_checks -path_count 40 -format end >> $report
report_checks >> $report
report_cell_usage >> $report
report_memories >> $report
report_estimate >> $report

# worst slack of each unit
if {[info exists arg(unit_script)]} {
  set unit_top $arg(top)
  set unit_reset $arg(reset)
  set unit_modules $arg(units)
  set unit_files $rtl_files
  set unit_paths $arg(unit_paths)
  set unit_report [file join $arg(out) units.txt]
  source $arg(unit_script)
}
