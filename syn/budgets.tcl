# period and reset allowances, in ps
# unit_tree stands for the reset tree inside a unit, which the unit's own
# layout builds, and only models the reset loads of the top.
set period 2500.0
set chip_input 750.0
set reset_gate 100.0
set reset_tree 600.0
set unit_tree 300.0
set reset_slew 50.0
set reset_ports {rst_n l2_rst_n}

# A unit's layout buffers every port, which the synthesized top does not.
# Each crossing is charged with the output buffer of the driver and the input
# buffer of the receiver, about what the unit layouts put there at WC.
set port_out 35.0
set port_in 25.0

proc fail {message} {
  puts stderr "budgets.tcl: $message"
  exit 1
}

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    fail "$name is not set"
  }
  return $::env($name)
}

proc unit_of {ref} {
  if {[regexp {^\$paramod(?:\$[0-9a-f]+)?\\+([A-Za-z_][A-Za-z0-9_]*)} $ref -> name]} {
    return $name
  }
  regsub {\$.*} $ref {} name
  return $name
}

proc port_of {pin_name} {
  set port [lindex [split $pin_name /] end]
  regsub {\[[0-9]+\]$} $port {} port
  return $port
}

proc is_reset {unit port} {
  if {$unit eq "spw_rst_sync"} {
    return [expr {$port eq "rst_in_n" || $port eq "rst_out_n"}]
  }
  return [expr {[lsearch -exact $::reset_ports $port] >= 0}]
}

# Worst arrival at the drivers and worst required time at the loads of a
# boundary net, moved to the boundary past the output buffer of the driver
# and ahead of the input buffer of the receiver. A chip pin counts with the
# delay of the top's SDC and no buffer.
proc net_timing {pin} {
  set arrival -Inf
  set required Inf
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    set chip_pin [$other is_top_level_port]
    if {![$other is_leaf] && !$chip_pin} {
      continue
    }
    set driver [$other is_driver]
    set buffer_out [expr {$chip_pin ? 0.0 : $::port_out}]
    set buffer_in [expr {$chip_pin ? 0.0 : $::port_in}]
    foreach edge {rise fall} {
      set a [get_property $other arrival_max_$edge]
      set s [get_property $other slack_max_$edge]
      if {![string is double -strict $a] || ![string is double -strict $s]
          || abs($a) > 1e20 || abs($s) > 1e20} {
        continue
      }
      if {$driver} {
        set arrival [expr {max($arrival, $a + $buffer_out)}]
      } else {
        set required [expr {min($required, $a + $s - $buffer_in)}]
      }
    }
  }
  $iterator finish
  if {$arrival == -Inf || $required == Inf} {
    return {}
  }
  return [list $arrival $required]
}

proc budget_point {arrival required} {
  set span [expr {$arrival + $::period - $required}]
  if {$span <= 0} {
    return $::period
  }
  return [expr {min($::period, max(0.0, $arrival * $::period / $span))}]
}

# instance names may hold brackets, so pins are found without patterns
proc instance_pins {cell} {
  set pins {}
  set iterator [$cell pin_iterator]
  while {[$iterator has_next]} {
    lappend pins [$iterator next]
  }
  $iterator finish
  return $pins
}

proc leaf_pins {pin} {
  set drivers {}
  set loads {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_leaf]} {
      if {[$other is_driver]} {
        lappend drivers $other
      } else {
        lappend loads $other
      }
    }
  }
  $iterator finish
  return [list $drivers $loads]
}

proc extract {} {
  set top [need BUDGET_TOP]
  set netlist [need BUDGET_NETLIST]
  set sdc [need BUDGET_SDC]
  set table [need BUDGET_TABLE]
  set units [need BUDGET_UNITS]
  foreach file [concat [need BUDGET_LIBS] [list $netlist $sdc]] {
    if {![file readable $file]} {
      fail "cannot read $file"
    }
  }

  foreach lib [need BUDGET_LIBS] {
    read_liberty $lib
  }
  if {[catch {read_verilog $netlist} message] || [catch {link_design $top} message]} {
    fail "cannot link $top from $netlist: $message"
  }
  if {[catch {read_sdc $sdc} message]} {
    fail "cannot apply $sdc: $message"
  }
  set ::sta_recovery_removal_checks_enabled 1

  # unit instances
  array set unit_of_instance {}
  array set cell_of {}
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      set unit [unit_of [get_property $cell ref_name]]
      if {[lsearch -exact $units $unit] >= 0} {
        set unit_of_instance([get_full_name $cell]) $unit
        set cell_of([get_full_name $cell]) $cell
      }
    }
  }
  # reset tree of the top
  # Each synchronizer output drives the reset pins of the units unbuffered,
  # so its gate and the tree get their allowances in place of the computed
  # delays.
  array set reset_driver {}
  foreach instance [array names unit_of_instance] {
    foreach pin [instance_pins $cell_of($instance)] {
      set port [port_of [get_full_name $pin]]
      if {$unit_of_instance($instance) eq "spw_rst_sync"
          || ![is_reset $unit_of_instance($instance) $port]
          || [get_property $pin direction] ne "input"} {
        continue
      }
      lassign [leaf_pins $pin] drivers loads
      if {[llength $drivers] != 1} {
        fail "[get_full_name $pin] has [llength $drivers] leaf drivers"
      }
      set driver [lindex $drivers 0]
      set reset_driver([get_full_name $driver]) [list $driver $loads]
    }
  }
  if {[array size reset_driver] == 0} {
    fail "$top has no reset pin on a unit"
  }
  foreach name [array names reset_driver] {
    lassign $reset_driver($name) driver loads
    set gate [$driver instance]
    set inputs [get_pins -of_objects $gate -filter "direction == input"]
    set_assigned_delay -cell -from $inputs -to $driver $::reset_gate
    set_assigned_transition $::reset_slew $driver
    set_assigned_delay -net -from $driver -to $loads [expr {$::reset_tree + $::unit_tree}]
    puts "budgets.tcl: reset net of $name, [llength $loads] loads"
  }

  # port buffers
  set crossings 0
  foreach instance [array names unit_of_instance] {
    foreach pin [instance_pins $cell_of($instance)] {
      set port [port_of [get_full_name $pin]]
      if {$port eq "clk" || [is_reset $unit_of_instance($instance) $port]
          || [get_property $pin direction] ne "output"} {
        continue
      }
      lassign [leaf_pins $pin] drivers loads
      set outside {}
      foreach load $loads {
        if {[string first "$instance/" [get_full_name $load]] != 0} {
          lappend outside $load
        }
      }
      if {[llength $drivers] == 1 && [llength $outside] > 0} {
        set_assigned_delay -net -from [lindex $drivers 0] -to $outside \
          [expr {$::port_out + $::port_in}]
        incr crossings
      }
    }
  }
  puts "budgets.tcl: $crossings boundary nets charged with port buffers"

  set out [open $table w]
  with_output_to_variable summary {
    report_wns
    report_tns
  }
  foreach line [split [string trim $summary] \n] {
    puts $out "top $top $line"
  }

  # boundary pins
  set pairs {}
  foreach instance [lsort [array names unit_of_instance]] {
    set unit $unit_of_instance($instance)
    puts $out "instance $unit $instance"
    foreach pin [instance_pins $cell_of($instance)] {
      set name [get_full_name $pin]
      set port [port_of $name]
      set direction [get_property $pin direction]
      if {$port eq "clk"} {
        continue
      }

      if {[is_reset $unit $port]} {
        if {$direction eq "input" && $unit ne "spw_rst_sync"} {
          lappend pairs "spw_rst_sync rst_out_n $unit $port"
        }
        puts $out "reset $unit $port $direction"
        continue
      }

      set timing [net_timing $pin]
      if {$timing eq {}} {
        puts $out "port $unit $port $direction untimed"
      } else {
        lassign $timing arrival required
        puts $out [format "port %s %s %s %.2f %.2f %.2f" $unit $port $direction \
          [budget_point $arrival $required] $arrival $required]
      }

      # receivers in other units
      if {$direction ne "output" || $timing eq {}} {
        continue
      }
      set iterator [$pin connected_pin_iterator]
      while {[$iterator has_next]} {
        set other [$iterator next]
        if {[$other is_leaf] || [$other is_top_level_port]} {
          continue
        }
        set other_name [get_full_name $other]
        set other_instance [join [lrange [split $other_name /] 0 end-1] /]
        if {![info exists unit_of_instance($other_instance)]
            || [get_property $other direction] ne "input"
            || [string first "$instance/" "$other_instance/"] == 0
            || [string first "$other_instance/" "$instance/"] == 0} {
          continue
        }
        lappend pairs "$unit $port $unit_of_instance($other_instance) [port_of $other_name]"
      }
      $iterator finish
    }
  }
  foreach pair [lsort -unique $pairs] {
    puts $out "pair $pair"
  }
  close $out
}

proc write_budgets {} {
  set tables [need BUDGET_TABLES]
  set units [need BUDGET_UNITS]
  set folder [need BUDGET_DIR]
  set source [need BUDGET_SOURCE]
  set period $::period

  # merge the tops
  # Within a top, a port takes one point from the latest arrival and the
  # earliest required time over its bits and instances, so that one file
  # serves all instances. A point per bit, with the latest input point and
  # the earliest output point over the bits, would pair the late point of one
  # bit with the long path of another. A port takes its point from the first
  # top that times it. Mixing the tops port by port would pair an input of
  # one top with an output of the other, and a path between them could get
  # less than no time.
  array set point_of {}
  array set arrival_all {}
  array set required_all {}
  array set ports {}
  array set found {}
  array set home {}
  set pairs {}
  set tops {}
  foreach table $tables {
    array unset top_arrival
    array unset top_required
    array set top_arrival {}
    array set top_required {}
    if {![file readable $table]} {
      fail "cannot read $table"
    }
    set file [open $table]
    while {[gets $file line] >= 0} {
      set kind [lindex $line 0]
      switch -- $kind {
        top {
          lappend tops [lindex $line 1]
        }
        instance {
          set found([lindex $line 1]) 1
        }
        port -
        reset {
          lassign $line kind unit port direction point arrival required
          set ports($unit,$port) [list $direction $kind]
          if {$kind eq "port" && $point ne "untimed"} {
            if {![string is double -strict $arrival] || ![string is double -strict $required]} {
              fail "$table: unparsed line: $line"
            }
            set key $unit,$port
            set top_arrival($key) [expr {[info exists top_arrival($key)] \
              ? max($top_arrival($key), $arrival) : $arrival}]
            set top_required($key) [expr {[info exists top_required($key)] \
              ? min($top_required($key), $required) : $required}]
          }
        }
        pair {
          lappend pairs [lrange $line 1 end]
        }
        default {
          fail "$table: unparsed line: $line"
        }
      }
    }
    close $file
    set top [lindex $tops end]
    foreach key [array names top_arrival] {
      set arrival_all($key) [expr {[info exists arrival_all($key)] \
        ? max($arrival_all($key), $top_arrival($key)) : $top_arrival($key)}]
      set required_all($key) [expr {[info exists required_all($key)] \
        ? min($required_all($key), $top_required($key)) : $top_required($key)}]
      if {![info exists home($key)]} {
        set point_of($key) [budget_point $top_arrival($key) $top_required($key)]
        set home($key) $top
      }
    }
  }
  set tops [lsort -unique $tops]

  # delays per port
  set reset_point [expr {$::chip_input + $::reset_gate}]
  array set delay {}
  foreach key [array names ports] {
    lassign [split $key ,] unit port
    lassign $ports($key) direction kind
    if {$kind eq "reset"} {
      if {$port eq "rst_in_n"} {
        set value $::chip_input
      } elseif {$port eq "rst_out_n"} {
        set value [expr {$period - $reset_point}]
      } else {
        set value [expr {$reset_point + $::reset_tree}]
      }
    } elseif {$direction eq "input"} {
      set value [expr {[info exists point_of($key)] ? $point_of($key) : $period / 2}]
    } else {
      set value [expr {$period - ([info exists point_of($key)] ? $point_of($key) : $period / 2)}]
    }
    # round up, so that rounding never breaks the sum of a pair
    set delay($key) [expr {ceil($value * 10.0) / 10.0}]
  }

  foreach unit $units {
    foreach port $::reset_ports {
      if {[info exists ports($unit,$port)] && [lindex $ports($unit,$port) 1] ne "reset"} {
        fail "$unit.$port is not budgeted as a reset"
      }
    }
  }

  # A pair that misses the period is closed on both sides, the shortfall
  # split in proportion to the room each side keeps over the worst path at
  # its port in any top: the driver's budget less its latest arrival, the
  # receiver's budget less its longest path to a flop. Raising one side only
  # would take the whole shortfall from a unit that a path runs through, as
  # the hold unit's epoch inputs in the write-through unit. Every output is
  # raised first, by the most any of its pairs asks, so that the result does
  # not depend on the order of the pairs.
  array set raised {}
  set closed {}
  foreach pair $pairs {
    lassign $pair driver output receiver input
    foreach key [list $driver,$output $receiver,$input] {
      if {![info exists delay($key)]} {
        fail "no delay for [split $key ,]"
      }
    }
    set short [expr {$period - $delay($driver,$output) - $delay($receiver,$input)}]
    if {$short <= 0} {
      continue
    }
    set room_out 0.0
    if {[info exists arrival_all($driver,$output)]} {
      set room_out [expr {max(0.0, $period - $delay($driver,$output) - $arrival_all($driver,$output))}]
    }
    set room_in 0.0
    if {[info exists required_all($receiver,$input)]} {
      set room_in [expr {max(0.0, $required_all($receiver,$input) - $delay($receiver,$input))}]
    }
    lappend closed $pair
    set share [expr {$room_out + $room_in > 0 ? $room_out / ($room_out + $room_in) : 0.5}]
    set value [expr {ceil(($delay($driver,$output) + $short * $share) * 10.0) / 10.0}]
    set key $driver,$output
    set raised($key) [expr {[info exists raised($key)] ? max($raised($key), $value) : $value}]
  }
  foreach key [array names raised] {
    set delay($key) $raised($key)
  }
  foreach pair $pairs {
    lassign $pair driver output receiver input
    set short [expr {$period - $delay($driver,$output) - $delay($receiver,$input)}]
    if {$short > 0} {
      set delay($receiver,$input) [expr {ceil(($period - $delay($driver,$output)) * 10.0) / 10.0}]
    }
  }
  set closed [lsort -unique $closed]
  foreach pair $closed {
    lassign $pair driver output receiver input
    puts [format "budgets.tcl: pair %s.%s to %s.%s closed: output %.1f, input %.1f" \
      $driver $output $receiver $input $delay($driver,$output) $delay($receiver,$input)]
  }
  puts "budgets.tcl: [llength $closed] pairs closed"

  # composition check
  set checked 0
  foreach pair $pairs {
    lassign $pair driver output receiver input
    set sum [expr {$delay($driver,$output) + $delay($receiver,$input)}]
    if {$sum < $period} {
      fail [format "%s.%s to %s.%s sums to %.1f ps" $driver $output $receiver $input $sum]
    }
    incr checked
  }
  puts "budgets.tcl: $checked unit-to-unit port pairs sum to at least $period ps"

  # one file per unit
  foreach unit $units {
    if {![info exists found($unit)]} {
      fail "no top given ([join $tops {, }]) keeps $unit as a module"
    }
  }
  foreach unit $units {
    set path [file join $folder $unit.sdc]
    set file [open $path w]
    puts $file "# generated by syn/budgets.tcl from [join $tops {, }] at $source"
    set inputs {}
    set outputs {}
    foreach key [lsort [array names ports $unit,*]] {
      set port [lindex [split $key ,] 1]
      if {[lindex $ports($key) 0] eq "input"} {
        set command set_input_delay
        lappend inputs $delay($key)
      } else {
        set command set_output_delay
        lappend outputs $delay($key)
      }
      puts $file [format "%s -clock clk -max %.1f {*}\$reference \[get_ports %s\]" \
        $command $delay($key) $port]
    }
    close $file
    set inputs [lsort -real $inputs]
    set outputs [lsort -real $outputs]
    puts [format "budgets.tcl: %-16s %3d inputs %7.1f %7.1f %7.1f  %3d outputs %7.1f %7.1f %7.1f" \
      $unit [llength $inputs] [lindex $inputs 0] [lindex $inputs [expr {[llength $inputs] / 2}]] \
      [lindex $inputs end] [llength $outputs] [lindex $outputs 0] \
      [lindex $outputs [expr {[llength $outputs] / 2}]] [lindex $outputs end]]
  }
}

switch -- [need BUDGET_STEP] {
  extract {
    extract
  }
  write {
    write_budgets
  }
  default {
    fail "unknown BUDGET_STEP $::env(BUDGET_STEP)"
  }
}
