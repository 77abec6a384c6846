lassign $argv top out_dir lib_dir sdc memory_bits
set sources [lrange $argv 5 end]

# slow corner, RVT cells, macros last
set cell_libs {}
foreach group {SEQ INVBUF SIMPLE AO OA} {
  lappend cell_libs {*}[lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*]]
}
set macro_libs {}
foreach macro {fakeram7_128x64 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeregfile_128x64} {
  lappend macro_libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [concat $cell_libs $macro_libs]

# units kept apart are proved one by one after layout
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports $::env(SYNTH_KEEP_MODULES)
}
read_rtl -top $top {*}$sources
set_design_rules -same_polarity
set_thread_count 2
set_memory_limit $memory_bits
read_sdc $sdc

# stages are the equivalence checker's hints
set options [list -stages $out_dir/stages]
if {[info exists ::env(SYNTH_OPTIONS)]} {
  lappend options {*}$::env(SYNTH_OPTIONS)
}
synthesize {*}$options

# reports
report_results
report_design_area
report_checks -path_count 20 -format end
report_estimate -path_count 4
report_checks -path_count 3
write_netlist $out_dir/$top.v
