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

# Read cells, then the design with the RAM macros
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
