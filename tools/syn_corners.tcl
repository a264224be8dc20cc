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

# Keep the worst slack of the data paths
set slack_lines {}
foreach corner {WC BC} {
  lappend slack_lines "setup_slack $corner [worst_slack -max -scene $corner]"
  lappend slack_lines "hold_slack $corner [worst_slack -min -scene $corner]"
}

# Time the reset release of every second stage
# Before placement each release net is one cell driving every reset pin of
# its unit, and the false path of the constraints hides these pins. Recovery
# and removal are timed here on an ideal release net: the cells between the
# stage and the reset pins get no delay and the pins no slew, because the
# buffer tree is built by the layout of the top. laypnr passes over
# set_ideal_network, so the net is made ideal by assigned delays.
set release_stages {}
foreach cell [all_registers -cells] {
  if {[string match *u_rst_release.rst_release_q* [get_full_name $cell]]} {
    lappend release_stages $cell
  }
}
set release_lines [list "release_stages [llength $release_stages]"]
if {[llength $release_stages] > 0} {
  set async_pins {}
  foreach pin [all_registers -async_pins] {
    dict set async_pins [get_full_name $pin] 1
  }
  set stage_outputs [get_pins -of_objects $release_stages -filter "direction == output"]
  set release_ends {}
  foreach pin [get_fanout -from $stage_outputs -endpoints_only] {
    if {[dict exists $async_pins [get_full_name $pin]]} {
      lappend release_ends $pin
    }
  }
  lappend release_lines "release_ends [llength $release_ends]"

  # Make the release nets ideal
  set tree_cells [get_fanout -from $stage_outputs -only_cells]
  set stage_names {}
  foreach cell $release_stages {
    dict set stage_names [get_full_name $cell] 1
  }
  foreach cell $tree_cells {
    if {[dict exists $stage_names [get_full_name $cell]] || [get_property $cell is_sequential]} {
      continue
    }
    set cell_inputs [get_pins -of_objects $cell -filter "direction == input"]
    set cell_outputs [get_pins -of_objects $cell -filter "direction == output"]
    foreach corner {WC BC} {
      set_assigned_delay -cell -from $cell_inputs -to $cell_outputs -scene $corner 0
      set_assigned_transition -scene $corner 0 $cell_outputs
    }
  }
  foreach corner {WC BC} {
    set_assigned_transition -scene $corner 0 $release_ends
  }

  # Take the release paths out of the false path and time them
  if {[llength $release_ends] > 0} {
    unset_path_exceptions -to $release_ends
  }
  foreach corner {WC BC} {
    foreach {check delay} {recovery max removal min} {
      set ends [find_timing_paths -from $release_stages -to $release_ends -path_delay $delay -scenes $corner -group_path_count 1]
      set slack none
      if {[llength $ends] > 0} {
        set slack [get_property [lindex $ends 0] slack]
      }
      lappend release_lines "release_${check}_slack $corner $slack"
    }
    report_checks -from $release_stages -to $release_ends -path_delay min_max -scenes $corner -digits 1 > $out/release_$corner.rpt
  }
}

set summary [open $out/corners.rpt w]
foreach line [concat $slack_lines $reset_stage_lines $release_lines] {
  puts $summary $line
}
close $summary
puts "syn: corners done"
