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

# the port budget as the constraint file sets it (the flow keeps a copy), read with its
# commands left out
set budget [interp create]
foreach command {create_clock set_input_delay set_output_delay get_ports all_inputs all_outputs
                 delete_from_list get_clocks set_false_path set_load set_driving_cell} {
  $budget alias $command list
}
$budget eval [list source [file join $::env(RESULTS_DIR) 1_2_yosys.sdc]]
set signoff [open $signoff_file a]
puts $signoff "budget input [$budget eval {set input_delay_max}] output [$budget eval {set output_delay_max}]"
close $signoff
interp delete $budget

# setup slack of each port's worst path at the slow corner, for the crossing check of the
# layout report: from each input to any register and to each output, and from any register
# to each output
set corner $::env(CORNER)
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set registers [all_registers -data_pins]
set outputs [all_outputs]
set signoff [open $signoff_file a]
puts $signoff "port slack $corner"
foreach path [find_timing_paths -from [all_registers -clock_pins] -to $outputs -path_delay max -corner $corner \
                  -group_path_count [llength $outputs] -endpoint_path_count 1] {
  puts $signoff "output [get_full_name [get_property $path endpoint]] [format %.1f [get_property $path slack]]"
}
foreach port $data_inputs {
  foreach path [find_timing_paths -from $port -to $registers -path_delay max -corner $corner] {
    puts $signoff "input [get_full_name $port] [format %.1f [get_property $path slack]]"
  }
  foreach path [find_timing_paths -from $port -to $outputs -path_delay max -corner $corner \
                    -group_path_count [llength $outputs] -endpoint_path_count 1] {
    puts $signoff "through [get_full_name $port] [get_full_name [get_property $path endpoint]]\
                   [format %.1f [get_property $path slack]]"
  }
}
puts $signoff "end of port slack"
close $signoff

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
