# Libraries and file lists shared by the synthesis scripts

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
