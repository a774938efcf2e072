# ============================================================================
# synth.tcl
# Full-size synthesis on the ASAP7 slow corner
# ============================================================================
#
# Usage: gatesyn tools/synth.tcl FILE_LIST TOP OUT_DIR [DEFINE ...]
# The file list holds one source path per line, relative to the working folder.
# SYNTH_SDC, SYNTH_MACRO_LIBS and SYNTH_UNITS replace the constraints, the
# macro libraries and the units of the operand collector for another top.

lassign $argv file_list top out_dir
set defines [lrange $argv 3 end]

set sdc_file   syn/ttc_top.sdc
set macro_libs {fakeram7_256x32.lib}
set units      {u_rst_sync u_ibuf u_warp_sched u_scoreboard u_collect u_bank_arb u_vrf
                g_spipe u_wb u_csr u_counters}
if {[info exists ::env(SYNTH_SDC)]} {
  set sdc_file $::env(SYNTH_SDC)
}
if {[info exists ::env(SYNTH_MACRO_LIBS)]} {
  set macro_libs $::env(SYNTH_MACRO_LIBS)
}
if {[info exists ::env(SYNTH_UNITS)]} {
  set units $::env(SYNTH_UNITS)
}

set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set lib_list [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
foreach macro_lib $macro_libs {
  lappend lib_list $lib_dir/$macro_lib
}

file mkdir $out_dir

# Libraries
read_liberty $lib_list
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Design
set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "+*" $line] || [string match "-*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

set define_args {}
foreach name $defines {
  lappend define_args -define $name
}
set_design_rules -same_polarity
read_rtl -top $top {*}$define_args {*}$sources
link_design $top
read_sdc $sdc_file

# Build and report
synthesize
report_results                       > $out_dir/results.rpt
report_checks -path_count 20 -group_path_count 20 > $out_dir/paths.rpt
report_design_area                   > $out_dir/area.rpt
report_cell_usage                    > $out_dir/cells.rpt
report_memories                      > $out_dir/memories.rpt

# Worst path into each unit of the top
set unit_file $out_dir/unit.rpt
set handle    [open $out_dir/units.rpt w]
foreach unit $units {
  file delete $unit_file
  report_checks -to [get_cells -quiet "${unit}*"] -path_count 1 -format end > $unit_file
  set reader [open $unit_file r]
  set line   [string trim [read $reader]]
  close $reader
  if {![string match "Endpoint *" $line]} {
    set line "no timed path"
  }
  puts $handle "$unit: $line"
}
close $handle
file delete $unit_file
write_netlist $out_dir/$top.v
