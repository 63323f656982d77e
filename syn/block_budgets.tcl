set netlist $::env(BUDGET_NETLIST)
set report_file $::env(BUDGET_REPORT)
set sdc_file syn/lvl_block.sdc

# A block's port buffer and the wire to its pin, which the netlist lacks,
# are counted as this delay on each side of a border.
set margin 50

# The top level's own port delays, kept by the ports of the top level.
set top_input_delay 250
set top_output_delay 500

set start [clock milliseconds]

# LIBRARIES AND NETLIST
# The slow corner of the top-level synthesis. The cell libraries come first,
# because the first file sets the time unit (ps). The netlist has had no
# buffering or sizing yet and is timed without wires, so its delays are not
# those of the layout, and only their ratios are used below.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {SEQ INVBUF SIMPLE AO OA} {
  foreach file [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
foreach macro {fakeram7_256x32 fakeram_512x8 fakeram7_64x21 fakeram7_64x25 fakeregfile_64x64} {
  read_liberty $lib_dir/$macro.lib
}
read_verilog $netlist
link_design lvl_top
read_sdc syn/lvl_top.sdc
set period [get_property [get_clocks clk] period]
set units [lsort [lmap cell [get_cells -filter "is_hierarchical==true" *] {get_full_name $cell}]]

# Registers of the top level belong to no block.
set top_registers {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[string first / $name] < 0} {
    dict set top_registers $name 1
  }
}

proc base_name {name} {
  regsub {\[[0-9]+\]$} $name {}
}

# unit of a leaf pin, or "" for the top level
proc region {pin} {
  if {[$pin is_top_level_port]} {
    return ""
  }
  set name [get_full_name [$pin instance]]
  set end [string first / $name]
  if {$end < 0} {
    return ""
  }
  string range $name 0 [expr {$end - 1}]
}

# driver and loads of the flat net of a pin
proc net_pins {pin} {
  set driver ""
  set loads {}
  set pins [[$pin net] connected_pin_iterator]
  while {[$pins has_next]} {
    set leaf [$pins next]
    if {[$leaf is_driver]} {
      set driver $leaf
    } elseif {[$leaf is_load]} {
      lappend loads $leaf
    }
  }
  $pins finish
  list $driver $loads
}

# delay of the wire from a driver to a load: a margin for each border crossed
proc crossing {driver load} {
  global margin
  set from [region $driver]
  set to [region $load]
  if {$from eq $to} {
    return 0
  }
  expr {$margin * (($from ne "") + ($to ne ""))}
}

# BORDER CROSSINGS
# Every wire that leaves or enters a unit gets the margin of each side, so
# that a path through several units carries all of its borders.
set crossed {}
foreach unit $units {
  foreach pin [get_pins $unit/*] {
    if {[get_property $pin lib_pin_name] eq "clk" || [$pin net] eq "NULL"} {
      continue
    }
    lassign [net_pins $pin] driver loads
    if {$driver eq "" || [dict exists $crossed [get_full_name $driver]]} {
      continue
    }
    dict set crossed [get_full_name $driver] 1
    foreach load $loads {
      set delay [crossing $driver $load]
      if {$delay > 0} {
        set_assigned_delay -net -from $driver -to $load $delay
      }
    }
  }
}
sta::find_requireds
set timed [clock milliseconds]

# FAR ENDS OF A NET
# Followed through the cells of the top level. An end is "top" (a port of
# the top level), "register" (a register of the top level) or a unit and
# the name of its port bit.
proc net_ends {net side} {
  global top_registers visited
  set ends {}
  if {$side eq "source"} {
    set port_direction input
    set cell_direction output
    set next_direction input
  } else {
    set port_direction output
    set cell_direction input
    set next_direction output
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq $port_direction} {
      lappend ends top
    }
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    set direction [get_property $pin direction]
    set cell [get_full_name [$pin instance]]
    if {[$pin is_hierarchical]} {
      if {$direction eq $cell_direction} {
        lappend ends [list $cell [get_property $pin lib_pin_name]]
      }
      continue
    }
    if {$direction ne $cell_direction || [dict exists $visited $cell]} {
      continue
    }
    dict set visited $cell 1
    if {[dict exists $top_registers $cell]} {
      lappend ends register
      continue
    }
    foreach other [get_pins -of_objects [$pin instance]] {
      if {[get_property $other direction] eq $next_direction && [$other net] ne "NULL"} {
        lappend ends {*}[net_ends [$other net] $side]
      }
    }
  }
  return $ends
}

# TIMES AT A PORT
# The latest arrival at the port and the longest time from the port to an
# end point, its setup or output delay included, over the loads of the
# port's net on the far side of the port. The margin on the port's own side
# of the wire belongs to the unit. The loads of an input are also returned,
# to find the ports by which a path enters the unit.
proc port_times {pin unit} {
  global margin period
  set input [expr {[get_property $pin direction] eq "input"}]
  set arrival ""
  set rest ""
  lassign [net_pins $pin] driver loads
  set inside {}
  foreach load $loads {
    if {([region $load] eq $unit) != $input} {
      continue
    }
    lappend inside [get_full_name $load]
    set delay [crossing $driver $load]
    foreach vertex [$load vertices] {
      set path [sta::vertex_worst_slack_path $vertex max]
      if {$path eq "NULL" || [$path slack] > 1e20} {
        continue
      }
      set load_arrival [sta::time_sta_ui [[sta::vertex_worst_arrival_path $vertex max] arrival]]
      set load_rest [expr {$period - [sta::time_sta_ui [$path required]]}]
      if {$input} {
        set port_arrival [expr {$load_arrival - $margin}]
        set port_rest [expr {$load_rest + $margin}]
      } else {
        set port_arrival [expr {$load_arrival - $delay + $margin}]
        set port_rest [expr {$load_rest + $delay - $margin}]
      }
      if {$arrival eq "" || $port_arrival > $arrival} {
        set arrival $port_arrival
      }
      if {$rest eq "" || $port_rest > $rest} {
        set rest $port_rest
      }
    }
  }
  list $arrival $rest [expr {$input ? $inside : {}}]
}

# PORTS OF THE UNITS
# A port bit is keyed by unit and full name, and its peers are the port bits
# of other units at the far ends of its net. Ports that a synthesis adds
# across a border (_port0_ ..) would not be ports of the block and get no
# time, but their senders and loads are kept for the feed-throughs. The
# synthesis of make synth keeps the units' ports as written and adds none.
set ports {}
set entries {}
set glue_entries {}
set added_inputs {}
set unit_ports 0
foreach unit $units {
  foreach pin [get_pins $unit/*] {
    set name [get_property $pin lib_pin_name]
    if {$name eq "clk" || [$pin net] eq "NULL"} {
      continue
    }
    if {[string match _port*_ $name]} {
      if {[get_property $pin direction] eq "input"} {
        set visited {}
        set sources [lmap end [net_ends [$pin net] source] {
          expr {[llength $end] == 2 && [lindex $end 0] ne $unit ? $end : [continue]}
        }]
        set loads [lmap load [lindex [net_pins $pin] 1] {
          expr {[region $load] eq $unit ? [get_full_name $load] : [continue]}
        }]
        lappend added_inputs [list $unit $sources $loads]
      }
      continue
    }
    incr unit_ports
    set direction [get_property $pin direction]
    set visited {}
    set ends [net_ends [$pin net] [expr {$direction eq "input" ? "source" : "sink"}]]
    set others [lsearch -all -inline -not -exact $ends top]
    if {[llength $others] == 0} {
      continue
    }
    lassign [port_times $pin $unit] arrival rest inside
    if {$arrival eq ""} {
      continue
    }
    set key [list $unit $name]
    set peers {}
    foreach end $others {
      if {[llength $end] == 2 && $end ni $peers} {
        lappend peers $end
      }
    }
    dict set ports $key [dict create direction $direction arrival $arrival rest $rest \
      top [expr {"top" in $ends}] peers $peers]
    foreach load $inside {
      dict set entries $load $key
    }
    set driver [lindex [net_pins $pin] 0]
    if {$direction eq "input" && $driver ne "" && [region $driver] eq ""} {
      dict lappend glue_entries $driver $key
    }
  }
}

# FEED-THROUGHS
# Each input of a unit that reaches one of the unit's outputs, with the
# unit's part of the path between them, port margins included. Both the
# difference of the latest arrivals at the two pins and the difference of
# their required times bound the part from above, and each is exact for the
# latest path through both pins, so the smaller one is taken. A path is also
# taken to enter by an input when it passes the top-level cell that drives
# the input. That cell is counted in the unit, whose block will hold it. A
# path that enters by a port that a synthesis added (_port0_ ..) is taken to
# enter by every input of the unit that has a sender in common with it.
proc pin_times {pin} {
  set vertex [lindex [$pin vertices] 0]
  set path [sta::vertex_worst_arrival_path $vertex max]
  set slack_path [sta::vertex_worst_slack_path $vertex max]
  if {$path eq "NULL" || $slack_path eq "NULL" || [$slack_path slack] > 1e20} {
    return ""
  }
  list [sta::time_sta_ui [$path arrival]] [sta::time_sta_ui [$slack_path required]]
}

set unit_entries {}
dict for {load key} $entries {
  set pin [get_pins $load]
  set entry_times [pin_times $pin]
  if {$entry_times ne ""} {
    dict set unit_entries [lindex $key 0] $pin [list [list $key {*}$entry_times]]
  }
}
dict for {driver keys} $glue_entries {
  set entry_times [pin_times $driver]
  if {$entry_times eq ""} {
    continue
  }
  lassign $entry_times arrival required
  foreach key $keys {
    set unit [lindex $key 0]
    set list {}
    if {[dict exists $unit_entries $unit $driver]} {
      set list [dict get $unit_entries $unit $driver]
    }
    lappend list [list $key [expr {$arrival + $margin}] [expr {$required + $margin}]]
    dict set unit_entries $unit $driver $list
  }
}
foreach added $added_inputs {
  lassign $added unit sources loads
  set aliases {}
  dict for {key port} $ports {
    if {[lindex $key 0] ne $unit || [dict get $port direction] ne "input"} {
      continue
    }
    foreach source $sources {
      if {$source in [dict get $port peers]} {
        lappend aliases $key
        break
      }
    }
  }
  if {[llength $aliases] == 0} {
    continue
  }
  foreach load $loads {
    set pin [get_pins $load]
    set entry_times [pin_times $pin]
    if {$entry_times eq ""} {
      continue
    }
    set list {}
    if {[dict exists $unit_entries $unit $pin]} {
      set list [dict get $unit_entries $unit $pin]
    }
    foreach key $aliases {
      lappend list [list $key {*}$entry_times]
    }
    dict set unit_entries $unit $pin $list
  }
}

set feeds {}
foreach unit $units {
  if {![dict exists $unit_entries $unit]} {
    continue
  }
  set inputs [dict get $unit_entries $unit]
  foreach pin [get_pins $unit/*] {
    set key [list $unit [get_property $pin lib_pin_name]]
    if {[get_property $pin direction] ne "output" || ![dict exists $ports $key]} {
      continue
    }
    set driver [lindex [net_pins $pin] 0]
    if {$driver eq "" || [region $driver] ne $unit} {
      continue
    }
    set driver_times [pin_times $driver]
    if {$driver_times eq ""} {
      continue
    }
    lassign $driver_times arrival required
    foreach fanin [get_fanin -to $driver -flat] {
      if {![dict exists $inputs $fanin]} {
        continue
      }
      foreach entry [dict get $inputs $fanin] {
        lassign $entry source entry_arrival entry_required
        set delay [expr {min($arrival - $entry_arrival, $required - $entry_required) + 2 * $margin}]
        set feed [list $unit [lindex $source 1] [lindex $key 1]]
        if {![dict exists $feeds $feed] || $delay > [dict get $feeds $feed]} {
          dict set feeds $feed $delay
        }
      }
    }
  }
}

# CONSTRAINTS
# The border times are the unknowns of a system of difference constraints,
# each of the form t(to) - t(from) >= fixed + s * scaled, where node 0 is the
# clock edge. Every bit of a queue bus shares one unknown, because the queues
# are laid out at a reduced build whose bit i need not be the same signal.
# The netlist's delays are scaled by s, since the netlist is timed before
# buffering and without wires.
set bus_units {u_lq u_sq}

proc variable {key} {
  global bus_units
  if {[lindex $key 0] in $bus_units} {
    return [list [lindex $key 0] [base_name [lindex $key 1]]]
  }
  return $key
}

set nodes [dict create clock 0]
set names {clock}
proc node {key} {
  global nodes names
  set var [variable $key]
  if {![dict exists $nodes $var]} {
    dict set nodes $var [llength $names]
    lappend names $var
  }
  dict get $nodes $var
}

# Every port bit settles after its latest arrival and leaves its longest rest
# before the end of the period, so a path's parts add up to the period at
# each border. The top level's delays bound the ports that also reach the
# core. A receiver is never due before its sender, and an output that a
# unit drives from one of its inputs is due after the input by the unit's
# part of the path.
set edges {}
dict for {key port} $ports {
  set to [node $key]
  lappend edges [list 0 $to 0 [dict get $port arrival]]
  lappend edges [list $to 0 -$period [dict get $port rest]]
  if {[dict get $port top]} {
    if {[dict get $port direction] eq "output"} {
      lappend edges [list $to 0 [expr {$top_output_delay - $period}] 0]
    } else {
      lappend edges [list 0 $to $top_input_delay 0]
    }
  }
  if {[dict get $port direction] ne "input"} {
    continue
  }
  foreach source [dict get $port peers] {
    if {[dict exists $ports $source]} {
      lappend edges [list [node $source] $to 0 0]
    }
  }
}
dict for {feed delay} $feeds {
  lassign $feed unit input output
  lappend edges [list [node [list $unit $input]] [node [list $unit $output]] 0 $delay]
}

# Edges are taken in the order of their start's arrival, so that most paths
# settle in one pass.
set order [lrepeat [llength $names] 0]
dict for {key port} $ports {
  set index [node $key]
  lset order $index [expr {max([lindex $order $index], [dict get $port arrival])}]
}
set sorted {}
foreach edge $edges {
  lappend sorted [list [lindex $order [lindex $edge 0]] $edge]
}
set edges [lmap item [lsort -real -index 0 $sorted] {lindex $item 1}]

# a cycle of the predecessors, or {} if they have none
proc find_cycle {pred} {
  set seen [lrepeat [llength $pred] -1]
  for {set start 0} {$start < [llength $pred]} {incr start} {
    set node $start
    while {$node >= 0 && [lindex $seen $node] < 0} {
      lset seen $node $start
      set node [lindex $pred $node]
    }
    if {$node >= 0 && [lindex $seen $node] == $start} {
      set cycle [list $node]
      for {set next [lindex $pred $node]} {$next != $node} {set next [lindex $pred $next]} {
        lappend cycle $next
      }
      return [lreverse $cycle]
    }
  }
  return {}
}

# Longest times from the clock edge (Bellman-Ford), along the edges or
# against them. Returns the times, or {} and a cycle that gains time, in
# which case no times meet the constraints at this scale.
proc longest {scale reverse} {
  global edges names
  set count [llength $names]
  set dist [lrepeat $count -1e30]
  lset dist 0 0.0
  set pred [lrepeat $count -1]
  set list [expr {$reverse ? [lreverse $edges] : $edges}]
  for {set pass 0} {$pass <= $count} {incr pass} {
    set changed 0
    foreach edge $list {
      lassign $edge from to fixed scaled
      if {$reverse} {
        lassign [list $to $from] from to
      }
      set time [lindex $dist $from]
      if {$time < -1e29} {
        continue
      }
      set time [expr {$time + $fixed + $scale * $scaled}]
      if {$time > [lindex $dist $to] + 1e-6} {
        lset dist $to $time
        lset pred $to $from
        set changed 1
      }
    }
    if {!$changed} {
      return [list $dist {}]
    }
    set cycle [find_cycle $pred]
    if {[llength $cycle]} {
      return [list {} $cycle]
    }
  }
  error "no solution after $count passes"
}

# LOOPS
# A path that the feed-throughs above only take to enter by an input can
# close a loop through the unit's own output, which no times can meet. The
# feed-throughs of such a loop are dropped, found one loop at a time at a
# scale small enough that only a loop of feed-throughs gains time.
set dropped {}
while {1} {
  set cycle [lindex [longest 0.001 0] 1]
  if {[llength $cycle] == 0} {
    break
  }
  set pairs {}
  foreach from $cycle to [concat [lrange $cycle 1 end] [lindex $cycle 0]] {
    dict set pairs [list $from $to] 1
  }
  set edges [lmap edge $edges {
    if {[lindex $edge 0] != 0 && [lindex $edge 1] != 0 && [lindex $edge 3] > 0
        && [dict exists $pairs [lrange $edge 0 1]]} {
      lappend dropped [lmap index [lrange $edge 0 1] {lindex $names $index}]
      continue
    }
    set edge
  }]
}

# SCALE
# No scale can exceed that at which a single port bit's arrival and rest
# fill the period. The largest feasible scale is then found by bisection.
set high 1e30
dict for {key port} $ports {
  set high [expr {min($high, $period / ([dict get $port arrival] + [dict get $port rest]))}]
}
set low 0.0
set critical {}
lassign [longest $high 0] dist cycle
if {[llength $cycle]} {
  set critical $cycle
  set low [expr {$high / 2}]
  while {[llength [lindex [longest $low 0] 1]] && $low > 0.01} {
    set high $low
    set low [expr {$low / 2}]
  }
  while {$high - $low > 0.0005} {
    set middle [expr {($low + $high) / 2}]
    lassign [longest $middle 0] dist cycle
    if {[llength $cycle]} {
      set high $middle
      set critical $cycle
    } else {
      set low $middle
    }
  }
} else {
  set low $high
}
set scale $low

# BORDER TIMES
# Each unknown takes the midpoint of its earliest and its latest time at
# that scale, so the slack is shared at every border. Both are solutions of
# the system, so their average is one too. Outputs are rounded down and
# inputs up, so a receiver stays at or after its sender.
set earliest [lindex [longest $scale 0] 0]
set latest [lindex [longest $scale 1] 0]
set times {}
dict for {key port} $ports {
  set index [node $key]
  set time [expr {([lindex $earliest $index] - [lindex $latest $index]) / 2}]
  if {[dict get $port direction] eq "output"} {
    set time [expr {int(floor($time + 1e-6))}]
  } else {
    set time [expr {int(ceil($time - 1e-6))}]
  }
  dict set times $key $time
}
set bus_times {}
dict for {key time} $times {
  if {[lindex $key 0] ni $bus_units} {
    continue
  }
  set bus [variable $key]
  if {[dict exists $bus_times $bus] && [dict get $bus_times $bus] != $time} {
    error "[join $key /] differs from the time of its bus"
  }
  dict set bus_times $bus $time
}

# time that the layout of a port bit is given
proc block_time {key} {
  global times bus_times
  set bus [list [lindex $key 0] [base_name [lindex $key 1]]]
  if {[dict exists $bus_times $bus]} {
    return [dict get $bus_times $bus]
  }
  dict get $times $key
}

dict for {key port} $ports {
  foreach source [dict get $port peers] {
    if {[dict get $port direction] eq "input" && [dict exists $times $source]
        && [block_time $source] > [block_time $key]} {
      error "[join $key /] is due before its sender [join $source /]"
    }
  }
}

# TABLE
# A bus lists the times of its bits by index, 16 to a line, with "-" for a
# bit that has none. A port without an index has a single time.
proc bit_index {name} {
  if {[regexp {\[([0-9]+)\]$} $name -> index]} {
    return $index
  }
  return ""
}

set lines {}
foreach unit $units {
  set bits {}
  foreach key [dict keys $times [list $unit *]] {
    set name [lindex $key 1]
    dict lappend bits [base_name $name] [list [bit_index $name] [dict get $times $key]]
  }
  lappend lines "  [string range $unit 2 end] \{"
  foreach bus [lsort [dict keys $bits]] {
    set values [dict get $bits $bus]
    if {[lindex $values 0 0] eq ""} {
      lappend lines "    $bus [lindex $values 0 1]"
      continue
    }
    set values [lsort -integer -index 0 $values]
    set list [lrepeat [expr {[lindex $values end 0] + 1}] -]
    foreach value $values {
      lset list [lindex $value 0] [lindex $value 1]
    }
    set rows {}
    for {set index 0} {$index < [llength $list]} {incr index 16} {
      lappend rows [lrange $list $index [expr {$index + 15}]]
    }
    lappend lines "    $bus \{[join $rows "\n      "]\}"
  }
  lappend lines "  \}"
}
set bus_lines {}
foreach unit $bus_units {
  lappend bus_lines "  [string range $unit 2 end] \{"
  foreach key [lsort [dict keys $bus_times [list $unit *]]] {
    lappend bus_lines "    [lindex $key 1] [dict get $bus_times $key]"
  }
  lappend bus_lines "  \}"
}

proc replace_table {text table lines} {
  set first [lsearch -exact $text "set $table \{"]
  set last [lsearch -exact -start [expr {$first + 1}] $text "\}"]
  if {$first < 0 || $last < 0} {
    error "no table $table"
  }
  concat [lrange $text 0 $first] $lines [lrange $text $last end]
}

set in [open $sdc_file]
set text [split [read -nonewline $in] "\n"]
close $in
set text [replace_table $text budgets $lines]
set text [replace_table $text bus_budgets $bus_lines]
set out [open $sdc_file w]
puts $out [join $text "\n"]
close $out

set done [clock milliseconds]

# REPORT
# A block's share of a port bit is t for an output and the period less t
# for an input, with the bus time for the queues. Its need is its part of
# the bit's latest path in the netlist.
set out [open $report_file w]
puts $out [format "time %.1f s (reading and timing %.1f s)" \
  [expr {($done - $start) / 1000.0}] [expr {($timed - $start) / 1000.0}]]
puts $out "unit ports $unit_ports"
set buses {}
dict for {key port} $ports {
  dict set buses [list [lindex $key 0] [base_name [lindex $key 1]]] 1
}
puts $out "budgeted ports [dict size $times] in [dict size $buses] buses"
puts $out [format "scale of the netlist's delays %.4f" $scale]
set rows {}
dict for {key port} $ports {
  set time [block_time $key]
  if {[dict get $port direction] eq "output"} {
    set own $time
    set need [dict get $port arrival]
  } else {
    set own [expr {$period - $time}]
    set need [dict get $port rest]
  }
  lappend rows [list [expr {$own - $need}] $own $need {*}$key [dict get $port direction] $time \
    [dict get $port arrival] [dict get $port rest]]
}
set short 0
set short_buses {}
foreach row $rows {
  if {[lindex $row 0] < 0} {
    incr short
    dict set short_buses [list [lindex $row 3] [base_name [lindex $row 4]]] 1
  }
}
set short_queues 0
foreach row $rows {
  if {[lindex $row 0] < 0 && [lindex $row 3] in $bus_units} {
    incr short_queues
  }
}
set short_scaled 0
foreach row $rows {
  if {[lindex $row 1] < $scale * [lindex $row 2] - 1} {
    incr short_scaled
  }
}
puts $out "ports whose share is below their need $short in [dict size $short_buses] buses, $short_queues in the queues"
puts $out "ports whose share is below their need at that scale $short_scaled"
set feed_rows {}
set feed_short 0
set feed_short_scaled 0
set dropped_feeds {}
foreach pair $dropped {
  dict set dropped_feeds [list [lindex $pair 0 0] [lindex $pair 0 1] [lindex $pair 1 1]] 1
}
dict for {feed delay} $feeds {
  lassign $feed unit input output
  if {[dict exists $dropped_feeds $feed]} {
    continue
  }
  set budget [expr {[block_time [list $unit $output]] - [block_time [list $unit $input]]}]
  lappend feed_rows [list {*}$feed $budget $delay [expr {$budget - $delay}]]
  if {$delay > $budget} {
    incr feed_short
  }
  if {$scale * $delay > $budget + 2} {
    incr feed_short_scaled
  }
}
puts $out "feed-throughs [llength $feed_rows], below their need $feed_short, at that scale $feed_short_scaled"
puts $out "feed-throughs dropped from loops [llength $dropped]"
foreach pair $dropped {
  puts $out "dropped [join [lindex $pair 0] /] -> [join [lindex $pair 1] /]"
}
if {[llength $critical]} {
  set steps [lmap index $critical {
    set var [lindex $names $index]
    expr {$index == 0 ? "clock" : "[string range [lindex $var 0] 2 end]/[lindex $var 1]"}
  }]
  puts $out "limiting path [join $steps { -> }]"
}
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack own need unit name direction time arrival rest
  puts $out [format "port %-12s %-30s %-6s t %5d share %5.0f need %5.0f a %5.0f r %5.0f" \
    [string range $unit 2 end] $name $direction $time $own $need $arrival $rest]
}
foreach row [lsort -real -index 5 $feed_rows] {
  lassign $row unit input output budget delay
  puts $out [format "feed %-12s %-30s -> %-30s budget %5d need %5.0f" \
    [string range $unit 2 end] $input $output $budget $delay]
}
close $out
