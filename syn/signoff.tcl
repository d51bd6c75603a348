# worst slack at each corner and the routed nets, for the layout report
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]
puts $signoff "clock period [get_property [get_clocks clk] period]"
close $signoff

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set signoff [open $signoff_file a]
    puts $signoff "corner $corner $check"
    puts $signoff "worst slack [format %.1f [worst_slack -$delay -corner $corner]]"
    close $signoff
    report_checks -path_delay $delay -corner $corner -format full >> $signoff_file
  }
}

# a net with two or more pins needs a wire
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
set signoff [open $signoff_file a]
puts $signoff "nets $nets"
puts $signoff "routed nets $routed"
close $signoff
