set build [lindex $argv 0]

# SLOW-CORNER LIBRARIES
# The cell libraries come first, because the first file sets the time unit
# (ps); the macro libraries are in ns.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {SEQ INVBUF SIMPLE AO OA} {
  foreach file [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
set macros {fakeram7_256x32 fakeram_512x8 fakeram7_64x21 fakeram7_64x25 fakeregfile_64x64}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# DEFAULT BUILD
set file_list [split [string trim [read [open rtl/lvl_top.f]]] "\n"]
read_rtl -top lvl_top -include rtl -ignore_assertions \
  -parameter THREADS=4 -parameter LQ_ENTRIES=72 -parameter SQ_ENTRIES=48 -parameter MSHR_ENTRIES=16 \
  {*}[lsearch -all -inline -not $file_list +incdir*]

# Units keep their modules with the ports of their text, and no logic
# passes a border, so that cells and paths can be told apart by unit and the
# port budgets are those of the blocks that are laid out. Each unit is still
# built in place with the times of the whole design.
set_keep_hierarchy -in_place {lvl_core_if lvl_alloc lvl_share_ctrl lvl_ld_pipe lvl_st_pipe lvl_dtlb lvl_lq
  lvl_sq lvl_mdp lvl_dcache lvl_miss lvl_amo lvl_pf lvl_csr lvl_ras}
read_sdc syn/lvl_top.sdc

set_thread_count 4
synthesize
write_netlist $build/lvl_top_synth.v

# CELLS AND MACROS
set units {u_core_if u_alloc u_share_ctrl u_ld_pipe0 u_ld_pipe1 u_st_pipe u_dtlb u_lq u_sq u_mdp
  u_dcache u_miss u_amo u_pf u_csr u_ras}
set out [open $build/cells.rpt w]
puts $out "cells [llength [get_cells *]]"
set macro_count [llength [get_cells -filter "is_macro == true" *]]
puts $out "flip-flops [expr {[llength [all_registers -cells]] - $macro_count}]"
foreach macro $macros {
  puts $out "macro $macro [llength [get_cells -filter "ref_name == $macro" *]]"
}
foreach unit $units {
  puts $out "unit $unit [llength [get_cells -quiet $unit/*]]"
}
close $out
report_design_area >> $build/cells.rpt
report_memories >> $build/cells.rpt
report_cell_usage > $build/cell_usage.rpt

# TIMING
# The estimate of the layout decides, because it counts the buffering and
# sizing that layout adds. The netlist's own timing is before any repair,
# so its slacks are far lower on wide nets and only rank paths by unit.
report_estimate -path_count 4 > $build/estimate.rpt
report_results > $build/timing.rpt
report_check_types >> $build/timing.rpt
report_checks -path_count 40 -format end >> $build/timing.rpt
report_borders > $build/borders.rpt

# A path counts for the unit of its end point, a register or a macro.
set ends_all [concat [all_registers -cells] [get_cells -filter "is_macro == true" *]]
close [open $build/units.rpt w]
close [open $build/paths.rpt w]
foreach unit $units {
  set ends {}
  foreach cell $ends_all {
    if {[string match $unit/* [get_full_name $cell]]} {
      lappend ends $cell
    }
  }
  if {[llength $ends] == 0} {
    error "unit $unit has no registers"
  }
  set out [open $build/units.rpt a]
  puts $out "== $unit"
  close $out
  report_checks -to $ends -path_count 8 -format end >> $build/units.rpt
  report_checks -to $ends >> $build/paths.rpt
}

# SUMMARY
set worst ""
set worst_path ""
set in [open $build/estimate.rpt]
foreach line [split [read $in] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.* slack (-?[0-9.]+)$} $line -> from to slack]} {
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
      set worst_path "$from -> $to"
    }
  }
}
close $in
if {$worst eq ""} {
  error "the estimate of the layout names no path"
}
set out [open $build/summary.txt w]
puts $out "estimated worst slack $worst ps ($worst_path)"
puts $out "netlist worst slack before repair [format %.1f [worst_slack -max]] ps"
close $out
if {$worst < 0} {
  set period [get_property [get_clocks clk] period]
  puts "the clock of $period ps is missed by [expr {-$worst}] ps by the estimate of the layout"
  exit 1
}
