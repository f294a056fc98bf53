# sign-off figures of the routed design, one line each, for check_layout.py
set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# setup and hold per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set total 0.0
    set count 0
    foreach path [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set total [expr {$total + [get_property $path slack]}]
      incr count
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $report_file [format "slack %s %s worst %s total %.1f failing %d" \
                         $corner $check $worst $total $count]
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

# failing endpoints, up to 100 per corner and check, in a report of their own
set failing_file [open $::env(REPORTS_DIR)/6_failing_endpoints.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach path [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
                    -group_path_count 100 -endpoint_path_count 1] {
      puts $failing_file [format "%s %s %.1f %s from %s" $corner $check [get_property $path slack] \
                            [get_full_name [get_property $path endpoint]] \
                            [get_full_name [get_property $path startpoint]]]
    }
  }
}
close $failing_file
