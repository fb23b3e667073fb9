source $::env(SCRIPTS_DIR)/load.tcl

set design $::env(DESIGN_NAME)
set title "$::env(BDL_VARIANT) ($design[string trimright " $::env(VERILOG_TOP_PARAMS)"])"
set lines {}

proc fail {message} {
  puts stderr "Error: $message"
  exit 1
}

proc first_level {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return ""
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc worst_path {delay corner} {
  set paths [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    fail "no $delay path at $corner"
  }
  return [lindex $paths 0]
}

# SYNTHESIZED NETLIST
if {$::env(BDL_REPORT) eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Module names of the kept units, as elaborated under the top
  set modules {}
  set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v]
  foreach {match module path} [regexp -all -inline \
      "\\\\(\\w+)\\\$$design\\.(\\S+)" [read $netlist]] {
    dict set modules $path $module
  }
  close $netlist

  # Cells per unit
  set cells {}
  foreach inst [[ord::get_db_block] getInsts] {
    dict incr cells [first_level [$inst getName]]
  }
  if {[dict size $cells] == 0} {
    fail "netlist has no cells"
  }

  # Time register data pins and outputs only, and nothing through the nets
  # that reach asynchronous resets. Those nets are unbuffered until placement.
  set endpoints [all_outputs]
  set reset_pins {}
  foreach pin [all_registers -data_pins] {
    if {[lindex [split [get_full_name $pin] /] end] eq "D"} {
      lappend endpoints $pin
    } else {
      lappend reset_pins $pin
    }
  }
  if {[llength $reset_pins] > 0} {
    set_false_path -through [get_nets -of_objects $reset_pins]
  }
  set paths [find_timing_paths -path_delay max -corner WC -to $endpoints \
    -group_path_count [llength $endpoints] -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    fail "no setup path at WC"
  }

  set slack {}
  set failing {}
  foreach path $paths {
    set unit [first_level [get_full_name [get_property $path endpoint]]]
    set value [get_property $path slack]
    if {![dict exists $slack $unit] || $value < [dict get $slack $unit]} {
      dict set slack $unit $value
    }
    dict incr failing $unit [expr {$value < 0}]
  }

  set rows {}
  set total 0
  foreach unit [lsort -unique [concat [dict keys $cells] [dict keys $slack]]] {
    set count [expr {[dict exists $cells $unit] ? [dict get $cells $unit] : 0}]
    incr total $count
    if {$unit eq ""} {
      set module $design
      set instance "(top level)"
    } else {
      set module [expr {[dict exists $modules $unit] ? [dict get $modules $unit] : $unit}]
      set instance $unit
    }
    set wns [expr {[dict exists $slack $unit] ? [format %.0f [dict get $slack $unit]] : "-"}]
    set bad [expr {[dict exists $failing $unit] ? [dict get $failing $unit] : 0}]
    lappend rows [list $module $instance $count $wns $bad]
  }

  lappend lines "$title after synthesis, setup at WC"
  lappend lines [format "%-16s %-24s %8s %10s %8s" unit instance cells "wns (ps)" failing]
  foreach row [lsort -index 0 $rows] {
    lappend lines [format "%-16s %-24s %8d %10s %8d" {*}$row]
  }
  set worst [lindex $paths 0]
  lappend lines [format "%-16s %-24s %8d %10.0f %8d" total "" $total \
    [get_property $worst slack] [tcl::mathop::+ {*}[dict values $failing]]]
  lappend lines ""
  lappend lines [format "%10s  %-50s %s" "slack (ps)" startpoint endpoint]
  foreach path [lrange $paths 0 9] {
    lappend lines [format "%10.0f  %-50s %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

# ROUTED LAYOUT
if {$::env(BDL_REPORT) eq "route"} {
  load_design 6_final.odb 6_final.sdc
  if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
    fail "6_final.spef is missing"
  }
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]

  set errors 0
  lappend lines "$title routed layout"
  lappend lines [format "%-24s %10s  %s" check value "worst path"]

  foreach corner {WC BC} {
    foreach {delay check} {max setup min hold} {
      set path [worst_path $delay $corner]
      set value [get_property $path slack]
      if {$value < 0} {
        incr errors
      }
      lappend lines [format "%-24s %10.1f  %s -> %s" "$check slack $corner (ps)" $value \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }

  # Every data port must carry exactly one minimum and one maximum delay of
  # the SDC's budget, both from the one reference flop. A delay from the ideal
  # edge would leave out the unit's clock insertion. The budget is read from
  # the SDC itself, not from a copy here.
  set sdc [open $::env(SDC_FILE)]
  foreach line [split [read $sdc] \n] {
    if {[regexp {^set (clk_period|clock_skew|(input|output)_delay_(min|max)) } $line]} {
      eval $line
    }
  }
  close $sdc
  foreach name {input_delay_min input_delay_max output_delay_min output_delay_max} {
    if {![info exists $name]} {
      fail "$name is not set in $::env(SDC_FILE)"
    }
  }

  set delays {}
  set references {}
  set sdc [open $::env(RESULTS_DIR)/6_final.sdc]
  foreach line [split [read $sdc] \n] {
    if {![regexp {^set_(input|output)_delay (\S+) .*\[get_ports \{([^\}]+)\}\]$} $line \
        match direction value port]} {
      continue
    }
    set reference ""
    regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $line match reference
    lappend references $reference
    set kinds {}
    foreach kind {min max} {
      if {[string first " -$kind " $line] >= 0} {
        lappend kinds $kind
      }
    }
    if {[llength $kinds] == 0} {
      set kinds {min max}
    }
    foreach kind $kinds {
      dict lappend delays "$direction $kind $port" $value
    }
  }
  close $sdc
  set references [lsort -unique $references]
  if {[llength $references] != 1 || [lindex $references 0] eq ""} {
    fail "port delays of 6_final.sdc do not all name one reference flop: $references"
  }
  set reference [lindex $references 0]

  set ports {}
  foreach port [all_inputs -no_clocks] {
    lappend ports input [get_full_name $port]
  }
  foreach port [all_outputs] {
    lappend ports output [get_full_name $port]
  }
  set off_budget 0
  foreach {direction port} $ports {
    foreach kind {min max} {
      set key "$direction $kind $port"
      set expected [set ${direction}_delay_$kind]
      if {![dict exists $delays $key] || [llength [dict get $delays $key]] != 1
          || abs([dict get $delays $key] - $expected) > 0.01} {
        incr off_budget
      }
      dict unset delays $key
    }
  }
  incr off_budget [dict size $delays]
  incr errors $off_budget
  lappend lines [format "%-24s %10d  of %d ports, reference %s" "port delays off budget" \
    $off_budget [expr {[llength $ports] / 2}] $reference]

  set clock_pins [all_registers -clock_pins]
  if {[llength $clock_pins] == 0} {
    fail "no register clock pins"
  }
  set latency_min {}
  set latency_max {}
  foreach pin $clock_pins {
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if {$latency_min eq "" || $early < $latency_min} {
      set latency_min $early
    }
    if {$latency_max eq "" || $late > $latency_max} {
      set latency_max $late
    }
  }
  set reference_pin [get_pins $reference]
  lappend lines [format "%-24s %10.1f" "clock insertion min (ps)" $latency_min]
  lappend lines [format "%-24s %10.1f" "clock insertion max (ps)" $latency_max]
  lappend lines [format "%-24s %10.1f" "reference min (ps)" \
    [get_property $reference_pin arrival_min_rise]]
  lappend lines [format "%-24s %10.1f" "reference max (ps)" \
    [get_property $reference_pin arrival_max_rise]]

  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  lappend lines [format "%-24s %10d" "unrouted nets" $unrouted]

  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_file]} {
    fail "$drc_file is missing"
  }
  set report [open $drc_file]
  set violations [regexp -all {violation type} [read $report]]
  close $report
  lappend lines [format "%-24s %10d" "router DRC violations" $violations]

  incr errors [expr {$unrouted + $violations}]
}

if {[llength $lines] == 0} {
  fail "unknown report $::env(BDL_REPORT)"
}
set summary [open $::env(BDL_SUMMARY) w]
puts $summary [join $lines \n]
close $summary
if {$::env(BDL_REPORT) eq "route" && $errors > 0} {
  fail "$design fails sign-off, see $::env(BDL_SUMMARY)"
}
exit
