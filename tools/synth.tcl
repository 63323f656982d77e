# Synthesis and timing of the default build at the slow corner.
# argv: build folder
set build [lindex $argv 0]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {SEQ INVBUF SIMPLE AO OA} {
  foreach file [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
foreach macro {fakeram7_256x32 fakeram_64x22} {
  read_liberty $lib_dir/$macro.lib
}
read_rtl -top lvl_top -include rtl -parameter THREADS=4 -parameter LQ_ENTRIES=72 \
  -parameter SQ_ENTRIES=48 -parameter MSHR_ENTRIES=16 -ignore_assertions \
  {*}[lsearch -all -inline -not [split [string trim [read [open rtl/lvl_top.f]]] "\n"] +incdir*]
read_sdc syn/lvl_top.sdc
set_thread_count 4
synthesize
write_netlist $build/lvl_top_synth.v
report_cell_usage > $build/cells.rpt
report_design_area >> $build/cells.rpt
report_memories >> $build/cells.rpt
report_worst_slack -max > $build/timing.rpt
report_tns -max >> $build/timing.rpt
report_checks -path_count 40 -format end >> $build/timing.rpt
report_checks -path_count 5 >> $build/timing.rpt
