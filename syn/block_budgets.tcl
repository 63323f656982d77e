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
# of other units at the far ends of its net. Ports that the synthesis added
# across a border (_port0_ ..) are not ports of the block and are left out.
set ports {}
set entries {}
set unit_ports 0
foreach unit $units {
  foreach pin [get_pins $unit/*] {
    set name [get_property $pin lib_pin_name]
    if {$name eq "clk" || [string match _port*_ $name] || [$pin net] eq "NULL"} {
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
  }
}

# BORDER TIMES
# A path between two units passes their border without a flop, so the
# period is split there in proportion to the path's delay on each side: a
# port bit with a latest arrival a and a longest rest r gets t = a * period /
# (a + r). The sender has t and the receiver the rest of the period. A path
# through several units has the same total at each of its borders, so the
# parts add up to the period there too.
set times {}
dict for {key port} $ports {
  set arrival [dict get $port arrival]
  dict set times $key [expr {$arrival * $period / ($arrival + [dict get $port rest])}]
}

# BUS TIMES OF THE QUEUES
# The load and store queues are laid out at a reduced build, whose buses are
# narrower and whose bit i need not carry the signal of bit i here, so their
# blocks take one time per bus, from the latest arrival and the longest rest
# of its bits. The peers follow the bus instead: a sender into a queue is
# lowered to the bus time and a receiver from a queue is raised to it.
set bus_units {u_lq u_sq}
set bus_ports {}
dict for {key port} $ports {
  lassign $key unit name
  if {$unit ni $bus_units} {
    continue
  }
  set bus [list $unit [base_name $name]]
  set arrival [dict get $port arrival]
  set rest [dict get $port rest]
  set top [dict get $port top]
  if {[dict exists $bus_ports $bus]} {
    lassign [dict get $bus_ports $bus] other_arrival other_rest other_top
    set arrival [expr {max($arrival, $other_arrival)}]
    set rest [expr {max($rest, $other_rest)}]
    set top [expr {$top || $other_top}]
  }
  dict set bus_ports $bus [list $arrival $rest $top]
}

# bus of a queue port bit, or "" for the port bit of any other unit
proc queue_bus {key} {
  global bus_ports
  set bus [list [lindex $key 0] [base_name [lindex $key 1]]]
  if {[dict exists $bus_ports $bus]} {
    return $bus
  }
  return ""
}

# sets the time of a port bit, or of every bit of a queue bus
proc set_time {key time} {
  global times
  set bus [queue_bus $key]
  if {$bus eq ""} {
    dict set times $key $time
    return
  }
  foreach bit [dict keys $times [list [lindex $bus 0] *]] {
    if {[base_name [lindex $bit 1]] eq [lindex $bus 1]} {
      dict set times $bit $time
    }
  }
}

dict for {bus values} $bus_ports {
  lassign $values arrival rest
  set_time [list {*}$bus] [expr {$arrival * $period / ($arrival + $rest)}]
}
set raised {}
foreach key [dict keys $times] {
  set port [dict get $ports $key]
  if {[queue_bus $key] eq "" || [dict get $port direction] ne "output"} {
    continue
  }
  foreach load [dict get $port peers] {
    if {[dict exists $times $load] && [dict get $times $load] < [dict get $times $key]} {
      set_time $load [dict get $times $key]
      dict set raised $load 1
    }
  }
}

# EARLIEST RECEIVER
# An output bit then takes the earliest time of the input bits that it
# drives, so that no block counts on an input earlier than its sender gives
# it. A queue bus takes the earliest over all of its bits. A port that also
# reaches a port of the top level keeps at least the top level's delay.
set lowered {}
set changed 1
while {$changed} {
  set changed 0
  dict for {key port} $ports {
    if {[dict get $port direction] ne "input"} {
      continue
    }
    foreach source [dict get $port peers] {
      if {[dict exists $times $source] && [dict get $times $source] > [dict get $times $key]} {
        set_time $source [dict get $times $key]
        dict set lowered $source 1
        set changed 1
      }
    }
  }
}
dict for {key port} $ports {
  set time [dict get $times $key]
  set top [dict get $port top]
  set bus [queue_bus $key]
  if {$bus ne ""} {
    set top [lindex [dict get $bus_ports $bus] 2]
  }
  if {[dict get $port direction] eq "output"} {
    if {$top} {
      set time [expr {min($time, $period - $top_output_delay)}]
    }
    set time [expr {int(floor($time))}]
  } else {
    if {$top} {
      set time [expr {max($time, $top_input_delay)}]
    }
    set time [expr {int(ceil($time))}]
  }
  dict set times $key $time
}
set bus_times {}
dict for {key time} $times {
  set bus [queue_bus $key]
  if {$bus eq ""} {
    continue
  }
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

# FEED-THROUGHS
# The latest path to each output of a unit is followed back to where it
# entered the unit. If it came in by a budgeted input, the unit has the
# difference of the two times for its part of the path, port margins
# included.
set feeds {}
foreach unit $units {
  foreach pin [get_pins $unit/*] {
    set key [list $unit [get_property $pin lib_pin_name]]
    if {[get_property $pin direction] ne "output" || ![dict exists $times $key]} {
      continue
    }
    set driver [lindex [net_pins $pin] 0]
    if {$driver eq "" || [region $driver] ne $unit} {
      continue
    }
    set path [sta::vertex_worst_arrival_path [lindex [$driver vertices] 0] max]
    if {$path eq "NULL"} {
      continue
    }
    set entry ""
    foreach step [$path pins] {
      if {[region $step] ne $unit} {
        break
      }
      set entry $step
    }
    if {$entry eq "" || ![dict exists $entries [get_full_name $entry]]} {
      continue
    }
    set source [dict get $entries [get_full_name $entry]]
    set entry_path [sta::vertex_worst_arrival_path [lindex [$entry vertices] 0] max]
    set delay [expr {[sta::time_sta_ui [$path arrival]] - [sta::time_sta_ui [$entry_path arrival]] \
      + 2 * $margin}]
    set feed [list $unit [lindex $source 1] [lindex $key 1]]
    set budget [expr {[block_time $key] - [block_time $source]}]
    if {![dict exists $feeds $feed] || $delay > [lindex [dict get $feeds $feed] 1]} {
      dict set feeds $feed [list $budget $delay]
    }
  }
}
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
puts $out "outputs lowered to a receiver's time [dict size $lowered]"
puts $out "inputs raised to a queue's bus time [dict size $raised]"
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
puts $out "ports whose share is below their need $short in [dict size $short_buses] buses, $short_queues in the queues"
set feed_rows {}
set feed_short 0
dict for {feed values} $feeds {
  lappend feed_rows [list {*}$feed {*}$values]
  if {[lindex $values 1] > [lindex $values 0]} {
    incr feed_short
  }
}
puts $out "feed-throughs [llength $feed_rows], below their need $feed_short"
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack own need unit name direction time arrival rest
  puts $out [format "port %-12s %-30s %-6s t %5d share %5.0f need %5.0f a %5.0f r %5.0f" \
    [string range $unit 2 end] $name $direction $time $own $need $arrival $rest]
}
foreach row [lsort -real -index 3 $feed_rows] {
  lassign $row unit input output budget delay
  puts $out [format "feed %-12s %-30s -> %-30s budget %5d need %5.0f" \
    [string range $unit 2 end] $input $output $budget $delay]
}
close $out
