# Checks one layout of a block's top after detailed route: reads the flow's
# reports and the routed block with its extracted parasitics, and prints one
# line per figure, the block's high-fanout net (PNR_FANOUT) included. Exits 1,
# after "pnr: FAILED", on a missing report, an unparsed figure, negative setup
# or hold slack (WNS or TNS) at either corner, a DRC error or a latch.

set results_dir $::env(PNR_RESULTS_DIR)
set reports_dir $::env(PNR_REPORTS_DIR)
set log_dir $::env(PNR_LOG_DIR)
set top $::env(PNR_TOP)

set failures [list]
set figures [list]

proc fail { what } {
  global failures
  lappend failures $what
}

# finish: the figures, each failure and the verdict; the exit status.
proc finish { } {
  global figures failures
  puts "=== summary"
  foreach line $figures {
    puts $line
  }
  foreach what $failures {
    puts "FAIL: $what"
  }
  if { [llength $failures] > 0 } {
    puts "pnr: FAILED"
    exit 1
  }
  puts "pnr: passed"
  exit 0
}

# figure NAME TEXT: one line of the summary.
proc figure { name text } {
  global figures
  lappend figures "$name: $text"
}

# read_report PATH: the whole text of a report, or "" after a failure.
proc read_report { path } {
  if { ![file exists $path] } {
    fail "missing report $path"
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# metric TEXT KEY: a number from the flow's metrics (a flat JSON object), or "".
proc metric { text key } {
  set pattern "\"[string map {. \\.} $key]\": (-?\[0-9.eE+-\]+)"
  if { [regexp $pattern $text -> value] } {
    return $value
  }
  return ""
}

proc is_number { text } {
  return [string is double -strict $text]
}

# ---------------------------------------------------------------------------
# The routed block as the flow's final report timed it: both corners, the
# final netlist, its constraints and the parasitics extracted from the routes.
# ---------------------------------------------------------------------------
foreach needed [list 6_final.odb 6_final.sdc 6_final.spef] {
  if { ![file exists $results_dir/$needed] } {
    fail "missing result $results_dir/$needed"
  }
}
if { [llength $failures] > 0 } {
  finish
}

define_corners WC BC
foreach corner {WC BC} {
  foreach lib_file $::env(PNR_${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib_file
  }
}
read_db $results_dir/6_final.odb
read_sdc $results_dir/6_final.sdc
read_spef $results_dir/6_final.spef
set_propagated_clock [all_clocks]
if { [[ord::get_db_block] getName] ne $top } {
  fail "the routed block is [[ord::get_db_block] getName], not $top"
}

# The reports are in ps: the library's time unit.
if { [sta::unit_scale_abbrev_suffix time] ne "ps" } {
  fail "time unit is [sta::unit_scale_suffix time], not ps"
}

# ---------------------------------------------------------------------------
# Timing: setup and hold at both corners. Setup is repaired at the slow
# corner and hold at the fast one, but sign-off asks for neither negative
# setup nor negative hold slack at either corner.
# ---------------------------------------------------------------------------
set timed_checks 0
set no_path_slack 1e20
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    if { ![is_number $wns] || ![is_number $tns] } {
      fail "$check timing figure at $corner not a number: WNS $wns, TNS $tns"
      continue
    }
    # With no path to time, OpenSTA gives a slack of 1e30 s: a corner left
    # untimed (no clock, a false path over everything) is not a pass.
    if { abs($wns) >= $no_path_slack
      || [llength [find_timing_paths -path_delay $delay -corner $corner]] == 0 } {
      fail "no $check path timed at $corner (WNS $wns)"
      continue
    }
    set ${check}_wns_[string tolower $corner] $wns
    incr timed_checks
    figure "$check WNS at $corner" [format "%.1f ps (worst slack)" $wns]
    figure "$check TNS at $corner" [format "%.1f ps" $tns]
    if { $wns < 0 || $tns < 0 } {
      fail [format "negative %s slack at %s: WNS %.2f ps, TNS %.2f ps" $check $corner $wns $tns]
    }
  }
}

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts "=== worst $check path at $corner"
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded -digits 1
  }
}

# The flow's final report times both corners at once; its worst setup and
# hold slack must be those found here, or the block was not read as the flow
# read it.
set final_metrics [read_report $log_dir/6_report.json]
set flow_setup_ws [metric $final_metrics finish__timing__setup__ws]
set flow_hold_ws [metric $final_metrics finish__timing__hold__ws]
if { ![is_number $flow_setup_ws] || ![is_number $flow_hold_ws] } {
  fail "no worst setup or hold slack in $log_dir/6_report.json"
} elseif { $timed_checks != 4 } {
  fail "not every corner was timed, so the flow's worst slack was not compared"
} else {
  set own_setup_ws [expr { min($setup_wns_wc, $setup_wns_bc) }]
  set own_hold_ws [expr { min($hold_wns_wc, $hold_wns_bc) }]
  if { abs($flow_setup_ws - $own_setup_ws) > 1.0 || abs($flow_hold_ws - $own_hold_ws) > 1.0 } {
    fail [format "the flow's worst slack (setup %.1f ps, hold %.1f ps) differs from this one's\
      (setup %.1f ps, hold %.1f ps)" $flow_setup_ws $flow_hold_ws $own_setup_ws $own_hold_ws]
  }
}

# ---------------------------------------------------------------------------
# Area, utilization and cells.
# ---------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
set die [$block getDieArea]
figure "core area" [format "%.1f um^2 (%.1f x %.1f um; die %.1f x %.1f um)" $core_area \
  [expr { double([$core dx]) / $dbu }] [expr { double([$core dy]) / $dbu }] \
  [expr { double([$die dx]) / $dbu }] [expr { double([$die dy]) / $dbu }]]

# The flow's own figure, from its final log: "Design area A um^2 U% utilization."
set final_log [read_report $log_dir/6_report.log]
if { [regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $final_log -> cell_area util] } {
  figure "utilization" [format "%s %% (%s um^2 of standard cells)" $util $cell_area]
} else {
  fail "no design area and utilization in $log_dir/6_report.log"
}

# Cells by kind: logic (timed) cells, and the physical-only ones the flow adds.
set counts [dict create logic 0 tap 0 filler 0 other 0]
foreach inst [$block getInsts] {
  switch -glob -- [[$inst getMaster] getType] {
    CORE_SPACER { dict incr counts filler }
    CORE_WELLTAP -
    ENDCAP* { dict incr counts tap }
    CORE* { dict incr counts logic }
    default { dict incr counts other }
  }
}
set register_count [llength [all_registers -cells]]
if { [dict get $counts logic] == 0 } {
  fail "no standard cells in the routed block"
}
# The flow only warns about a latch; the block has none by design.
set latch_count [llength [all_registers -level_sensitive -cells]]
if { $latch_count != 0 } {
  fail "$latch_count latches in the routed block"
}
figure "cells" [format "%d logic cells (%d registers, %d latches); %d tap, %d filler and\
  decap, %d other" [dict get $counts logic] $register_count $latch_count [dict get $counts tap] \
  [dict get $counts filler] [dict get $counts other]]

# ---------------------------------------------------------------------------
# Detailed route: DRC errors and antenna violations.
# ---------------------------------------------------------------------------
set route_metrics [read_report $log_dir/5_2_route.json]
set drc_errors [metric $route_metrics detailedroute__route__drc_errors]
# The router's own list of the violations left: one "violation type" each.
set drc_report [read_report $reports_dir/5_route_drc.rpt]
set drc_listed [regexp -all -line {^\s*violation type:} $drc_report]
if { ![is_number $drc_errors] } {
  fail "no DRC error count in $log_dir/5_2_route.json"
} else {
  figure "DRC violations after detailed route" \
    [format "%d (%d listed in 5_route_drc.rpt)" $drc_errors $drc_listed]
  if { $drc_errors != 0 || $drc_listed != 0 } {
    fail "DRC violations after detailed route: $drc_errors counted, $drc_listed listed"
  }
}

# check_antennas after the last router pass: its counts go to the step's log
# (the last of them), the violating nets to drt_antennas.log.
read_report $reports_dir/drt_antennas.log
set route_log [read_report $log_dir/5_2_route.log]
set antenna_nets [lindex [regexp -all -inline {Found (\d+) net violations} $route_log] end]
set antenna_pins [lindex [regexp -all -inline {Found (\d+) pin violations} $route_log] end]
if { [is_number $antenna_nets] && [is_number $antenna_pins] } {
  set diodes [metric $route_metrics detailedroute__antenna_diodes_count]
  figure "antenna violations" [format "%d nets, %d pins (diodes inserted: %s)" $antenna_nets \
    $antenna_pins [expr { [is_number $diodes] && $diodes >= 0 ? $diodes : "none" }]]
} else {
  fail "no antenna violation counts in $log_dir/5_2_route.log"
}

# ---------------------------------------------------------------------------
# Clock tree and power: the flow's final report.
# ---------------------------------------------------------------------------
set final_report [read_report $reports_dir/6_finish.rpt]
set setup_skew [metric $final_metrics finish__clock__skew__setup]
set hold_skew [metric $final_metrics finish__clock__skew__hold]
if { [is_number $setup_skew] && [is_number $hold_skew] } {
  figure "clock skew" [format "%.1f ps setup, %.1f ps hold (worst over both corners)" \
    $setup_skew $hold_skew]
} else {
  fail "no clock skew in $log_dir/6_report.json"
}

# The section "finish report_power": per corner "Corner: NAME", then a table
# whose "Total" row is internal, switching, leakage and total power in W.
proc corner_power { text corner } {
  if { ![regexp -indices -line {^\S+ report_power$} $text section] } {
    return ""
  }
  set start [string first "Corner: $corner\n" $text [lindex $section 1]]
  if { $start < 0 } {
    return ""
  }
  foreach line [split [string range $text $start end] "\n"] {
    if { [regexp {^Total\s} $line] } {
      set values [lrange $line 1 4]
      foreach value $values {
        if { ![is_number $value] } {
          return ""
        }
      }
      return $values
    }
  }
  return ""
}

set power_text ""
foreach corner {WC BC} {
  set values [corner_power $final_report $corner]
  if { [llength $values] == 4 } {
    lassign $values internal switching leakage total
    append power_text [format "%s%s %.3f mW (internal %.3f, switching %.3f, leakage %.4f)" \
      [expr { $power_text eq "" ? "" : "; " }] $corner [expr { $total * 1e3 }] \
      [expr { $internal * 1e3 }] [expr { $switching * 1e3 }] [expr { $leakage * 1e3 }]]
  } else {
    fail "no $corner power in $reports_dir/6_finish.rpt"
  }
}
if { $power_text ne "" } {
  figure "power (flow's estimate, default activity)" $power_text
}

# ---------------------------------------------------------------------------
# The block's high-fanout net, PNR_FANOUT (a Tcl list: a kind and its
# arguments), chosen per block and named in the report:
#   input_port PORT: the tree from an input port; snap_select's sample_tick,
#     to the enables of R1 and of crossfade control.
#   strobe LABEL NET...: the widest tree that the drivers of the nets reach
#     within one clock, through logic and no register; tdm_port's strobes of
#     the BCLK edge detector.
#   register_output PORT: the tree from the register that drives an output
#     port; wclk_lock's tick register, whose only load is its port.
#   none REASON: no tree; the report says so and why.
# For the tree: its depth and the worst setup slack at WC through the pins
# and output ports that it drives.
# ---------------------------------------------------------------------------
proc is_repeater { inst } {
  set lib_cell [get_lib_cells -quiet -of_objects $inst]
  if { $lib_cell eq "" } {
    return 0
  }
  return [expr { [get_property $lib_cell is_buffer] || [get_property $lib_cell is_inverter] }]
}

# output_pin_net INST: the net on the output pin of a one-output cell, or "".
proc output_pin_net { inst } {
  set pin [get_pins -quiet -of_objects $inst -filter "direction == output"]
  if { [llength $pin] != 1 } {
    return ""
  }
  return [get_nets -quiet -of_objects $pin]
}

# port_net NAME: the net on a top-level port, or "".
proc port_net { name } {
  set bterm [[ord::get_db_block] findBTerm $name]
  if { $bterm eq "NULL" || [$bterm getNet] eq "NULL" } {
    return ""
  }
  return [get_nets -quiet [[$bterm getNet] getName]]
}

# buffer_tree NET: breadth first from the net, each level one buffer or
# inverter more (the input buffer and the inverters of synthesis count as
# well). The pins driven are the first ones that are not a buffer's or an
# inverter's, and the output ports; returns a dict of depth, repeaters, sinks
# (those pins and ports) and level_sinks (their number per level).
proc buffer_tree { net } {
  set frontier [list $net]
  set depth 0
  set repeaters 0
  set sinks [list]
  set level_sinks [list]
  while { [llength $frontier] > 0 } {
    set next [list]
    set this_level_sinks 0
    foreach level_net $frontier {
      foreach pin [get_pins -quiet -of_objects $level_net -filter "direction == input"] {
        set inst [get_cells -of_objects $pin]
        if { [is_repeater $inst] } {
          incr repeaters
          set repeater_net [output_pin_net $inst]
          if { $repeater_net ne "" } {
            lappend next $repeater_net
          }
        } else {
          lappend sinks $pin
          incr this_level_sinks
        }
      }
      foreach port [get_ports -quiet -of_objects $level_net -filter "direction == output"] {
        lappend sinks $port
        incr this_level_sinks
      }
    }
    lappend level_sinks $this_level_sinks
    if { [llength $next] > 0 } {
      incr depth
    }
    set frontier $next
  }
  return [dict create depth $depth repeaters $repeaters sinks $sinks level_sinks $level_sinks]
}

# register_names: a dict whose keys are the full names of the registers.
proc register_names { } {
  set names [dict create]
  foreach register [all_registers -cells] {
    dict set names [get_full_name $register] 1
  }
  return $names
}

# fanout_source: sets fanout_label, fanout_from (the port or pin that drives
# the tree) and fanout_net, and returns the text that names the choice; ""
# after a failure, "none" for no tree.
proc fanout_source { } {
  global fanout_label fanout_from fanout_net
  if { ![info exists ::env(PNR_FANOUT)] } {
    fail "PNR_FANOUT is not set"
    return ""
  }
  set spec $::env(PNR_FANOUT)
  set args [lrange $spec 1 end]
  switch -- [lindex $spec 0] {
    input_port {
      set fanout_label [lindex $args 0]
      set fanout_from [get_ports -quiet $fanout_label -filter "direction == input"]
      if { $fanout_from eq "" } {
        fail "no $fanout_label input port"
        return ""
      }
      set fanout_net [port_net $fanout_label]
      return "the input port $fanout_label"
    }
    strobe {
      set fanout_label [lindex $args 0]
      set from_pins [list]
      foreach name [lrange $args 1 end] {
        set net [get_nets -quiet $name]
        if { $net eq "" } {
          fail "no net $name for the $fanout_label"
          return ""
        }
        lappend from_pins {*}[get_pins -quiet -of_objects $net -filter "direction == output"]
      }
      set registers [register_names]
      # The gates that the drivers reach within one clock, each output with
      # its tree; the widest (the first of equals) is the strobe.
      set widest -1
      foreach inst [get_fanout -from $from_pins -flat -only_cells -trace_arcs timing] {
        if { [dict exists $registers [get_full_name $inst]] || [is_repeater $inst] } {
          continue
        }
        set net [output_pin_net $inst]
        if { $net eq "" } {
          continue
        }
        set width [llength [dict get [buffer_tree $net] sinks]]
        if { $width > $widest } {
          set widest $width
          set fanout_net $net
        }
      }
      if { $widest < 0 } {
        fail "[join [lrange $args 1 end] {, }] drive no gate within one clock"
        return ""
      }
      set fanout_from [get_pins -of_objects $fanout_net -filter "direction == output"]
      return [format "the %s: of the nets that %s drive within one clock, the one with the\
        widest tree, %s (from %s, %s)" $fanout_label [join [lrange $args 1 end] ", "] \
        [get_full_name $fanout_net] [get_full_name $fanout_from] \
        [get_property [get_lib_cells -of_objects [get_cells -of_objects $fanout_from]] name]]
    }
    register_output {
      set port_name [lindex $args 0]
      set fanout_label "$port_name register"
      set port [get_ports -quiet $port_name -filter "direction == output"]
      if { $port eq "" } {
        fail "no $port_name output port"
        return ""
      }
      # Back from the port through the flow's output buffer and any other
      # repeater to the register.
      set driver [get_pins -quiet -of_objects [port_net $port_name] -filter "direction == output"]
      while { $driver ne "" && [is_repeater [get_cells -of_objects $driver]] } {
        set driver [get_pins -quiet -of_objects [get_nets -quiet -of_objects \
          [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction == input"]] \
          -filter "direction == output"]
      }
      if { [llength $driver] != 1
        || ![dict exists [register_names] [get_full_name [get_cells -of_objects $driver]]] } {
        fail "$port_name is not driven by a register through repeaters"
        return ""
      }
      set fanout_from $driver
      set fanout_net [get_nets -of_objects $driver]
      return [format "the output of %s's register, %s" $port_name [get_full_name $driver]]
    }
    none {
      return "none"
    }
  }
  fail "PNR_FANOUT: no kind [lindex $spec 0] (input_port, strobe, register_output, none)"
  return ""
}

set fanout_choice [fanout_source]
if { $fanout_choice eq "none" } {
  figure "high-fanout net" "none traced ([join [lrange $::env(PNR_FANOUT) 1 end]])"
} elseif { $fanout_choice ne "" } {
  figure "high-fanout net" $fanout_choice
  set tree [buffer_tree $fanout_net]
  set sinks [dict get $tree sinks]
  # Timing endpoints, register inputs and output ports, in the source's
  # combinational fanout.
  set fanout_registers [llength [get_fanout -from $fanout_from -endpoints_only -flat]]
  if { [llength $sinks] == 0 } {
    fail "$fanout_label drives no pins"
  } else {
    set path_ends [find_timing_paths -path_delay max -corner WC -through $sinks]
    if { [llength $path_ends] == 0 } {
      fail "no timing path through the pins that $fanout_label drives"
    } else {
      set path_end [lindex $path_ends 0]
      set fanout_slack [get_property $path_end slack]
      set fanout_end [get_full_name [get_property $path_end endpoint]]
      figure "$fanout_label buffer tree" [format "depth %d (%d buffers and inverters), %d pins\
        driven (per level: %s), %d register endpoints" [dict get $tree depth] \
        [dict get $tree repeaters] [llength $sinks] [join [dict get $tree level_sinks] /] \
        $fanout_registers]
      figure "$fanout_label worst setup slack at WC through the pins it drives" \
        [format "%.1f ps (to %s)" $fanout_slack $fanout_end]
      puts "=== worst setup path at WC through the pins that $fanout_label drives"
      report_checks -path_delay max -corner WC -through $sinks -format full_clock_expanded \
        -digits 1
    }
  }
}

# ---------------------------------------------------------------------------
# Verdict.
# ---------------------------------------------------------------------------
# The timing verdict is given with the figures above.

finish
