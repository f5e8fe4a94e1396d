# gatesyn script of make pnr: one unit, synthesized for layout
# Words: unit, file list, constraints, output folder, threads, effort, then
# NAME=VALUE parameter overrides

lassign $argv unit file_list sdc_file out_dir threads effort
set parameters [lrange $argv 6 end]

source [file join [file dirname [info script]] synth_common.tcl]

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
