# Synthesis of one top to ASAP7

lassign $argv top filelist sdc out_dir

# Flatten nested file lists, paths from the repository root
proc list_files {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[list_files [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# Read the path groups of the constraints as name and endpoint query
proc read_groups {sdc} {
  set groups {}
  set handle [open $sdc]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {![string match "group_path *" $line]} {
      continue
    }
    if {![regexp {^group_path -name (\S+) -to \[((?:get_cells|get_pins|all_outputs|all_registers)[^\]]*)\]$} \
          $line -> name query]} {
      error "cannot read the path group line: $line"
    }
    lappend groups $name $query
  }
  close $handle
  return $groups
}

# Pull start, end and slack out of one path report
proc read_path {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  if {![regexp -line {^Endpoint (\S+), slack (\S+)} $text -> endpoint slack]
      || ![regexp -line {^Startpoint (\S+),} $text -> startpoint]} {
    error "no timed path in $path"
  }
  return [list $slack $startpoint $endpoint]
}

# Worst setup slack and worst path of every group, and of the paths each group starts
proc report_groups {sdc prefix} {
  set groups [read_groups $sdc]
  if {[llength $groups] == 0} {
    puts "no path groups in $sdc"
    return
  }
  file mkdir $prefix.groups
  set table [open $prefix.groups.rpt w]
  puts $table [format "%-12s %9s %12s %12s  %s" group endpoints slack_to slack_from "worst path to the group"]
  set missing {}
  set grouped [dict create]
  foreach {name query} $groups {
    set ends [eval $query]
    if {[llength $ends] == 0} {
      lappend missing $name
      continue
    }
    foreach cell $ends {
      dict set grouped [get_full_name $cell] 1
    }
    report_checks -path_delay max -to $ends > $prefix.groups/$name.to.rpt
    lassign [read_path $prefix.groups/$name.to.rpt] slack startpoint endpoint
    set from "-"
    if {![string match "all_outputs*" $query]} {
      report_checks -path_delay max -from $ends > $prefix.groups/$name.from.rpt
      set from [format "%.1f" [lindex [read_path $prefix.groups/$name.from.rpt] 0]]
    }
    puts $table [format "%-12s %9d %12.1f %12s  %s -> %s" $name [llength $ends] $slack $from \
                   $startpoint $endpoint]
    puts "group $name: worst setup slack $slack from $startpoint to $endpoint"
  }
  close $table
  if {[llength $missing] > 0} {
    error "path groups with no endpoint in the netlist: $missing"
  }

  # Fail on a register that no group holds, such as one of a unit without a group
  set loose {}
  foreach cell [all_registers -cells] {
    if {![dict exists $grouped [get_full_name $cell]]} {
      lappend loose [get_full_name $cell]
    }
  }
  if {[llength $loose] > 0} {
    error "[llength $loose] registers in no path group, first [lrange $loose 0 4]"
  }
}

# Read cells, then the design with the RAM macros
set_thread_count [expr {[info exists ::env(GJ_THREADS)] ? $::env(GJ_THREADS) : 1}]
foreach lib $::env(GJ_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Override parameters for a reduced build
set parameters {}
if {[info exists ::env(GJ_PARAMS)]} {
  foreach parameter $::env(GJ_PARAMS) {
    lappend parameters -parameter $parameter
  }
}
read_rtl -top $top -define GJ_ASAP7_MACROS {*}$parameters {*}[list_files $filelist]
set_design_rules -same_polarity
set_reset_inputs rst_ni
read_sdc $sdc

# Build and report, keeping the stages for the equivalence checker when asked
file mkdir $out_dir
if {[info exists ::env(GJ_STAGES)] && $::env(GJ_STAGES) ne ""} {
  synthesize -stages $::env(GJ_STAGES)
} else {
  synthesize
}
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/$top.cells.rpt
report_design_area > $out_dir/$top.area.rpt
set slack_file [open $out_dir/$top.slack.rpt w]
puts $slack_file "worst_setup_slack [worst_slack -max]"
close $slack_file
report_checks -path_delay max > $out_dir/$top.timing.rpt
report_groups $sdc $out_dir/$top
