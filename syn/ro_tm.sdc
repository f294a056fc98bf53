# times in picoseconds and loads in femtofarads, the units of the ASAP7 cell libraries
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port budgets
set input_max [expr {0.3 * $clock_period}]
set input_min 50
set output_max [expr {0.3 * $clock_period}]
set output_min 0

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# reset synchronizer of the top
#
# At the top rst_n is asserted asynchronously and clears only the reset synchronizer, whose first
# flop may go metastable on the release by design, and whose second flop holds 0 across it. The
# paths from the port into the clears of those flops are therefore false, and no other path is.
# A unit laid out alone has no synchronizer, and its rst_n is the synchronized reset that clears
# every register, so it keeps the port budgets of any input and its recovery and removal checks.
set sync_registers [get_cells -quiet u_reset_sync.*]
if {[llength $sync_registers] == 0} {
  if {[current_design] eq "ro_tm"} {
    error "ro_tm.sdc: ro_tm has no cells u_reset_sync.*, so the false path of rst_n has no target"
  }
} else {
  set sync_clears {}
  set sync_owners {}
  foreach pin [all_registers -async_pins] {
    set name [get_full_name $pin]
    if {[string match u_reset_sync.* $name]} {
      lappend sync_clears $pin
      lappend sync_owners [regsub {/[^/]*$} $name {}]
    }
  }
  set sync_owners [lsort -unique $sync_owners]
  if {[llength $sync_owners] != [llength $sync_registers]} {
    error "ro_tm.sdc: [llength $sync_registers] cells u_reset_sync.*, of which\
      [llength $sync_owners] are registers with a clear"
  }
  set_false_path -from [get_ports rst_n] -to $sync_clears
}
