# BUFFERS BETWEEN PORTS
# The buffers that synthesis puts between two ports, as on a feed-through,
# are kept. Removed after the pins are placed, they would leave a net from
# pin to pin, and where the two pins lie on neighbouring tracks its jog has
# two vias one pitch apart, which break the cut spacing of V3 and V4.
set kept 0
foreach inst [[ord::get_db_block] getInsts] {
  set inputs {}
  set outputs {}
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$net getSigType] ne "SIGNAL"} {
      continue
    }
    if {[$iterm isInputSignal]} {
      lappend inputs $net
    } elseif {[$iterm isOutputSignal]} {
      lappend outputs $net
    }
  }
  if {[llength $inputs] == 1 && [llength $outputs] == 1
      && [llength [[lindex $inputs 0] getBTerms]] > 0 && [llength [[lindex $outputs 0] getBTerms]] > 0} {
    $inst setDoNotTouch 1
    incr kept
  }
}
puts "Kept $kept cells between ports"
