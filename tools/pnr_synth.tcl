# gatesyn script of make pnr: one unit, synthesized for layout
# Words: unit, file list, constraints, output folder, threads, effort, then
# NAME=VALUE parameter overrides

lassign $argv unit file_list sdc_file out_dir threads effort
set parameters [lrange $argv 6 end]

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

# Tie cells and port buffers that the router can place, and registers that
# keep the polarity of the source for the equivalence check
set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -same_polarity -keep_tap_names

set read_options [list -top $unit -ignore_assertions]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}[list_files $file_list]

set_reset_inputs rst_ni
set_thread_count $threads
set_memory_limit 4096

# Wire estimate from the platform's layers
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
flow_source $platform/setRC.tcl
set_layout_estimate -port_buffer BUFx2_ASAP7_75t_R

file mkdir $out_dir
write_reference -findings $out_dir/reference.found $out_dir/reference.v

read_sdc $sdc_file
synthesize -effort $effort -stages $out_dir/stages

report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
write_netlist -flat $out_dir/$unit.v
