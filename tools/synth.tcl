# gatesyn script of make synth
# Words: top, file list, constraints, output folder, threads, effort, kept
# units, layout figures, then NAME=VALUE parameter overrides

lassign $argv top file_list sdc_file out_dir threads effort units figures
set parameters [lrange $argv 8 end]

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Slow corner, regular threshold cells, then the RAM macros
set cell_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]

# Expand a file list with nested -F lists
proc list_files {flist} {
  set dir [file dirname $flist]
  set files [list]
  set fh [open $flist r]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[lindex $line 0] eq "-F"} {
      set files [concat $files [list_files [file join $dir [lindex $line 1]]]]
    } else {
      lappend files [file join $dir $line]
    }
  }
  close $fh
  return $files
}

# Cells the platform bars
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
read_liberty $macro_libs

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
