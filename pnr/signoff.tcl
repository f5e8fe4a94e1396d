# Sign-off figures of make pnr, on the extracted final layout

set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc signoff_ps {seconds} {
  return [format "%.2f" [expr {$seconds * 1e12}]]
}

# Setup and hold at both corners
set slow [sta::find_scene WC]
set fast [sta::find_scene BC]
puts $signoff_file "setup_worst_slack_wc_ps [signoff_ps [sta::worst_slack_scene $slow max]]"
puts $signoff_file "setup_total_negative_slack_wc_ps [signoff_ps [sta::total_negative_slack_scene_cmd $slow max]]"
puts $signoff_file "hold_worst_slack_bc_ps [signoff_ps [sta::worst_slack_scene $fast min]]"
puts $signoff_file "hold_worst_slack_wc_ps [signoff_ps [sta::worst_slack_scene $slow min]]"
puts $signoff_file "setup_worst_slack_bc_ps [signoff_ps [sta::worst_slack_scene $fast max]]"

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "unrouted_nets $unrouted"
close $signoff_file

# Worst paths of each group, for the designers
set paths_file $::env(REPORTS_DIR)/6_signoff_paths.rpt
file delete $paths_file
foreach {scene delay title} {WC max "Setup at WC" BC max "Setup at BC" BC min "Hold at BC" WC min "Hold at WC"} {
  set heading [open $paths_file a]
  puts $heading "== $title"
  close $heading
  report_checks -path_delay $delay -scenes $scene -format summary -group_path_count 20 >> $paths_file
}
