# Sign-off summary of a finished layout

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $signoff_file w]
puts $handle "design $::env(DESIGN_NAME)"
close $handle

# Report the worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $signoff_file a]
    puts $handle "section $check $corner"
    close $handle
    report_checks -path_delay $delay -scenes $corner -format slack_only -digits 3 >> $signoff_file
  }
}

# Keep the worst paths of each corner for the reader
set paths_file $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 3 \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $paths_file
  }
}

# Count signal nets without wires
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set handle [open $signoff_file a]
puts $handle "section routing"
puts $handle "signal_nets $nets"
puts $handle "unrouted_nets $unrouted"
close $handle

# List the ports and the constraints as timed, so that each port's delays can be checked
set ports_file $::env(REPORTS_DIR)/6_signoff_ports.rpt
set handle [open $ports_file w]
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  puts $handle "[string tolower [$bterm getIoType]] [$bterm getName]"
}
close $handle
write_sdc -no_timestamp $::env(REPORTS_DIR)/6_signoff.sdc
