# sign-off figures of the routed design, one line each, for check_layout.py
set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# asynchronous pins of registers, and those not tied to a constant
#
# The timer puts recovery and removal checks into the same late and early searches as setup and
# hold, in a path group of their own, so every path is sorted by its endpoint below.
set block [ord::get_db_block]
set async_pins [dict create]
set async_driven 0
foreach pin [all_registers -async_pins] {
  set name [get_full_name $pin]
  dict set async_pins $name 1
  set net [[$block findITerm $name] getNet]
  if {$net eq "NULL"} {
    continue
  }
  set driver [$net getFirstOutput]
  if {$driver eq "NULL"} {
    if {[llength [$net getBTerms]] > 0} {
      incr async_driven
    }
  } elseif {[[[$driver getInst] getMaster] getType] ni {CORE_TIEHIGH CORE_TIELOW}} {
    incr async_driven
  }
}
puts $report_file "asynchronous pins [dict size $async_pins] driven $async_driven"

proc check_of {path async_pins data_check async_check} {
  if {[dict exists $async_pins [get_full_name [get_property $path endpoint]]]} {
    return $async_check
  }
  return $data_check
}

# setup, recovery, hold and removal per corner
foreach corner $::env(CORNERS) {
  foreach {delay data_check async_check} {max setup recovery min hold removal} {
    foreach check [list $data_check $async_check] {
      dict set worst $check none
      dict set total $check 0.0
      dict set count $check 0
    }

    # each path group holds one kind of check, so the worst of each group is enough
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set check [check_of $path $async_pins $data_check $async_check]
      set slack [get_property $path slack]
      if {[dict get $worst $check] eq "none" || $slack < [dict get $worst $check]} {
        dict set worst $check $slack
      }
    }

    foreach path [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set check [check_of $path $async_pins $data_check $async_check]
      dict set total $check [expr {[dict get $total $check] + [get_property $path slack]}]
      dict incr count $check
    }

    foreach check [list $data_check $async_check] {
      puts $report_file [format "slack %s %s worst %s total %.1f failing %d" $corner $check \
                           [dict get $worst $check] [dict get $total $check] [dict get $count $check]]
    }
  }
}

# clock periods as timed
foreach clock [all_clocks] {
  puts $report_file "clock [get_name $clock] period [get_property $clock period]"
}

# ports without a minimum or maximum delay, one line each in the check's own report
set port_report $::env(REPORTS_DIR)/6_port_delays.rpt
check_setup -verbose -no_input_delay -no_output_delay > $port_report
set port_file [open $port_report r]
set port_lines [split [read $port_file] "\n"]
close $port_file
puts $report_file "ports without delay [llength [lsearch -all -inline -regexp $port_lines {\S}]]"

# nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report_file "nets signal $signal_nets unrouted $unrouted"

# cells and area without fill, taps and macros
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ni {ENDCAP WELLTAP CORE_WELLTAP CORE_SPACER}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [[ord::get_db_block] getDieArea]
set core [[ord::get_db_block] getCoreArea]
puts $report_file [format "cells %d area %.1f macros %d macro_area %.1f die %.1f %.1f core %.1f %.1f" \
                     $cells $cell_area $macros $macro_area \
                     [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}] \
                     [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]
close $report_file

# failing endpoints, up to 100 per corner and path group, in a report of their own
set failing_file [open $::env(REPORTS_DIR)/6_failing_endpoints.rpt w]
foreach corner $::env(CORNERS) {
  foreach {delay data_check async_check} {max setup recovery min hold removal} {
    foreach path [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
                    -group_path_count 100 -endpoint_path_count 1] {
      set check [check_of $path $async_pins $data_check $async_check]
      puts $failing_file [format "%s %s %.1f %s from %s" $corner $check [get_property $path slack] \
                            [get_full_name [get_property $path endpoint]] \
                            [get_full_name [get_property $path startpoint]]]
    }
  }
}
close $failing_file
