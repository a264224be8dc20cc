# laypnr sign-off checks on a finished layout, one corner a run

# Check the settings
foreach name {PNR_ODB PNR_SDC PNR_OUT PNR_CORNER PNR_LIBS SET_RC_TCL RCX_RULES} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "pnr: $name is not set"
    exit 2
  }
}
set out $::env(PNR_OUT)
set corner $::env(PNR_CORNER)
puts "pnr: sign-off of $::env(PNR_ODB) at $corner"

# Read one corner and the routed design
# The virtual port clock has one latency, so each corner is timed in a run of
# its own to give it that corner's tree.
foreach lib $::env(PNR_LIBS) {
  read_liberty $lib
}
read_db $::env(PNR_ODB)

# Read the routed constraints without library names
# The flow writes each driving cell with the slow corner's library, which
# the fast corner does not load, so the cell is looked up by name alone.
set routed_sdc [open $::env(PNR_SDC) r]
set corner_sdc [open $out/signoff_$corner.sdc w]
foreach line [split [read $routed_sdc] \n] {
  if {[string match set_driving_cell* $line]} {
    regsub { -library \S+} $line {} line
  }
  puts $corner_sdc $line
}
close $routed_sdc
close $corner_sdc
read_sdc $out/signoff_$corner.sdc
set_propagated_clock [get_clocks clk]
source $::env(SET_RC_TCL)

# Check the wires by metal alone
set faults [check_wiring]

# Time the extracted wires
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
align_virtual_clocks -follow
report_checks -path_delay max -group_path_count 10 -digits 1 > $out/signoff_setup_$corner.rpt
report_checks -path_delay min -group_path_count 10 -digits 1 > $out/signoff_hold_$corner.rpt

# Find the reset release
# The second reset stage must be the only source of every asynchronous pin
# that is not tied, and the raw reset port reaches the stage alone. Every
# other register output and input port is walked forward to find any pin that
# the release does not own.
set release_stage {}
foreach cell [all_registers -cells] {
  if {[string match u_rst_release.rst_release_q* [get_full_name $cell]]} {
    lappend release_stage $cell
  }
}
set async_pins [all_registers -async_pins]
set release_reached {}
set release_foreign {}
if {[llength $release_stage] == 1} {
  set stage_name [get_full_name $release_stage]
  set stage_output [get_pins -of_objects $release_stage -filter "direction == output"]
  foreach pin [get_fanout -from $stage_output -endpoints_only] {
    dict set release_reached [get_full_name $pin] 1
  }

  set other_sources {}
  foreach pin [all_registers -output_pins] {
    if {[get_full_name [get_cells -of_objects $pin]] ne $stage_name} {
      lappend other_sources $pin
    }
  }
  foreach port [all_inputs -no_clocks] {
    if {[get_full_name $port] ne "rst_async_n"} {
      lappend other_sources $port
    }
  }
  set other_reached {}
  foreach pin [get_fanout -from $other_sources -endpoints_only] {
    dict set other_reached [get_full_name $pin] 1
  }
  foreach pin $async_pins {
    set name [get_full_name $pin]
    if {[dict exists $other_reached $name]} {
      lappend release_foreign $name
    }
  }
}

# Time recovery and removal from the release stage
proc release_slack {stage pins delay} {
  if {[llength $stage] != 1} {
    return none
  }
  set ends [find_timing_paths -from $stage -to $pins -path_delay $delay -group_path_count 1]
  if {[llength $ends] == 0} {
    return none
  }
  return [get_property [lindex $ends 0] slack]
}
set recovery [release_slack $release_stage $async_pins max]
set removal [release_slack $release_stage $async_pins min]
if {[llength $release_stage] == 1} {
  report_checks -from $release_stage -to $async_pins -path_delay max -digits 1 > $out/signoff_recovery_$corner.rpt
  report_checks -from $release_stage -to $async_pins -path_delay min -digits 1 > $out/signoff_removal_$corner.rpt
}
set foreign_file [open $out/signoff_release_foreign_$corner.txt w]
foreach name $release_foreign {
  puts $foreign_file $name
}
close $foreign_file

# Time the ports with their loads
proc port_slack {delay args} {
  set ends [find_timing_paths {*}$args -path_delay $delay -group_path_count 1]
  if {[llength $ends] == 0} {
    return none
  }
  return [get_property [lindex $ends 0] slack]
}
set data_inputs [all_inputs -no_clocks]
set input_setup [port_slack max -from $data_inputs]
set input_hold [port_slack min -from $data_inputs]
set output_setup [port_slack max -to [all_outputs]]
set output_hold [port_slack min -to [all_outputs]]
report_checks -to [all_outputs] -path_delay max -digits 1 -fields {capacitance slew} > $out/signoff_outputs_$corner.rpt
report_checks -from $data_inputs -path_delay max -digits 1 -fields {capacitance slew} > $out/signoff_inputs_$corner.rpt

set summary [open $out/signoff_$corner.rpt w]
puts $summary "wiring_faults $faults"
puts $summary "setup_slack $corner [worst_slack -max]"
puts $summary "hold_slack $corner [worst_slack -min]"
puts $summary "release_stages $corner [llength $release_stage]"
puts $summary "release_reached $corner [dict size $release_reached]"
puts $summary "release_foreign $corner [llength $release_foreign]"
puts $summary "release_recovery_slack $corner $recovery"
puts $summary "release_removal_slack $corner $removal"
puts $summary "input_setup_slack $corner $input_setup"
puts $summary "input_hold_slack $corner $input_hold"
puts $summary "output_setup_slack $corner $output_setup"
puts $summary "output_hold_slack $corner $output_hold"
close $summary
puts "pnr: sign-off at $corner done"
