# laypnr timing of a synthesized netlist at the slow and fast corners

# Check the settings
foreach name {SYN_TOP SYN_NETLIST SYN_SDC SYN_WC_LIBS SYN_BC_LIBS SYN_OUT} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "syn: $name is not set"
    exit 2
  }
}
set out $::env(SYN_OUT)
puts "syn: timing $::env(SYN_TOP) at corners WC and BC"

# Read both corners
define_corners WC BC
foreach lib $::env(SYN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SYN_BC_LIBS) {
  read_liberty -corner BC $lib
}

# Link from Liberty alone, refusing cells that no library has
read_verilog $::env(SYN_NETLIST)
if {![link_design -no_black_boxes $::env(SYN_TOP)]} {
  puts stderr "syn: $::env(SYN_TOP) holds cells that no library describes"
  exit 1
}
foreach sdc_file $::env(SYN_SDC) {
  read_sdc $sdc_file
}

# Report setup and hold at each corner
# No wires exist before placement, so these times hold cells and pins alone.
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -group_path_count 10 -digits 1 > $out/setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 10 -digits 1 > $out/hold_$corner.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/limits_corners.rpt

# Time the first reset stage into every second stage
# Only a design that holds the first stage has these paths.
set reset_meta {}
foreach cell [all_registers -cells] {
  if {[string match u_rst_meta.rst_meta_q* [get_full_name $cell]]} {
    lappend reset_meta $cell
  }
}
set reset_stage_lines {}
if {[llength $reset_meta] == 1} {
  set meta_output [get_pins -of_objects $reset_meta -filter "direction == output"]
  set stage_ends [get_fanout -from $meta_output -endpoints_only]
  lappend reset_stage_lines "reset_stage_ends [llength $stage_ends]"
  foreach corner {WC BC} {
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -from $reset_meta -path_delay $delay -scenes $corner -group_path_count 1]
      set slack none
      if {[llength $ends] > 0} {
        set slack [get_property [lindex $ends 0] slack]
      }
      lappend reset_stage_lines "reset_stage_${check}_slack $corner $slack"
    }
    report_checks -from $reset_meta -path_delay min_max -scenes $corner -digits 1 > $out/reset_stage_$corner.rpt
  }
}

set summary [open $out/corners.rpt w]
foreach corner {WC BC} {
  puts $summary "setup_slack $corner [worst_slack -max -scene $corner]"
  puts $summary "hold_slack $corner [worst_slack -min -scene $corner]"
}
foreach line $reset_stage_lines {
  puts $summary $line
}
close $summary
puts "syn: corners done"
