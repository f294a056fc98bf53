set out_dir [lindex $argv 0]
if {$out_dir eq ""} {
  error "usage: gatesyn tools/synth.tcl OUT_DIR"
}
file mkdir $out_dir

if {[info exists env(PLATFORM_DIR)]} {
  set platform_dir $env(PLATFORM_DIR)
} else {
  set platform_dir $env(FLOW_HOME)/platforms/asap7
}
set lib_dir $platform_dir/lib/NLDM
set macros {fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 fakeregfile_128x64}

# slow corner, RVT, then the macros: the first library sets the time unit (ps)
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# the platform's DONT_USE_CELLS
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef -library $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform_dir/lef/$macro.lef
}

# design files from the RTL list, without the simulation models of the macros
set sources {}
set list_file [open rtl/ro_tm.f r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "rtl/mem/model/*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

# SYNTH_DEFINES picks the size, RO_PROOF_SIZE for the proof size
set define_args {}
if {[info exists env(SYNTH_DEFINES)]} {
  foreach name $env(SYNTH_DEFINES) {
    lappend define_args -define $name
  }
}

read_rtl -top ro_tm {*}$define_args {*}$sources
set_reset_inputs rst_n

# registers keep their polarity so that equivalence checks can pair them
set_design_rules -same_polarity

read_sdc syn/ro_tm.sdc

set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 4}]
# inner stages guide the equivalence check of the layout's netlist
set stage_args {}
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  lappend stage_args -stages $env(SYNTH_STAGES)
}
# SYNTH_SEED draws the cells in another order, to see how far the slack moves between builds
set seed_args {}
if {[info exists env(SYNTH_SEED)] && $env(SYNTH_SEED) ne ""} {
  lappend seed_args -seed $env(SYNTH_SEED)
}
synthesize -effort medium {*}$stage_args {*}$seed_args

write_netlist $out_dir/ro_tm.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 10 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
report_check_types -max_slew -max_capacitance -violators > $out_dir/drv.txt
report_wns -digits 1 > $out_dir/wns.txt
report_tns -digits 1 > $out_dir/tns.txt
report_checks -path_count 100 -group_path_count 100 -digits 1 > $out_dir/paths.txt
report_checks -path_count 5000 -group_path_count 5000 -format end -digits 1 > $out_dir/ends.txt

# worst path into each unit, and the same as one line each
set units {u_reset_sync u_ingress u_fbuf u_ebrr u_flowtab u_alist u_egress u_guard u_csr}
set unit_file $out_dir/units.txt
set summary_file $out_dir/unit_summary.txt
file delete $unit_file $summary_file
foreach unit $units {
  report_checks -to $unit.* -path_count 1 -digits 1 >> $unit_file
  report_checks -to $unit.* -path_count 1 -format end -digits 1 >> $summary_file
}
