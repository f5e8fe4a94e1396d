# gatesyn script of make synth
# Words: top, file list, constraints, output folder, threads, effort, kept
# units, layout figures, then NAME=VALUE parameter overrides

lassign $argv top file_list sdc_file out_dir threads effort units figures
set parameters [lrange $argv 8 end]

source [file join [file dirname [info script]] synth_common.tcl]

set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}[list_files $file_list]

# Each unit is built once with its own ports, as layout takes it unit by
# unit, and the estimate then gives its paths by module
set_keep_hierarchy -ports {*}$units
set_reset_inputs rst_ni
set_thread_count $threads

read_sdc $sdc_file

# Buffer trees are built into the netlist rather than left to layout, so the
# timing of the whole design sees the repaired nets that each unit was built
# with
if {$figures ne ""} {
  set_layout_estimate -figures $figures
}
synthesize -effort $effort

file mkdir $out_dir
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_checks -group_count 200 -format end > $out_dir/endpoints.txt
report_checks -path_count 20 > $out_dir/paths.txt
write_netlist $out_dir/$top.v
