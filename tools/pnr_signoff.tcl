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
read_sdc $::env(PNR_SDC)
set_propagated_clock [get_clocks clk]
source $::env(SET_RC_TCL)

# Check the wires by metal alone
set faults [check_wiring]

# Time the extracted wires
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
align_virtual_clocks -follow
report_checks -path_delay max -group_path_count 10 -digits 1 > $out/signoff_setup_$corner.rpt
report_checks -path_delay min -group_path_count 10 -digits 1 > $out/signoff_hold_$corner.rpt

set summary [open $out/signoff_$corner.rpt w]
puts $summary "wiring_faults $faults"
puts $summary "setup_slack $corner [worst_slack -max]"
puts $summary "hold_slack $corner [worst_slack -min]"
close $summary
puts "pnr: sign-off at $corner done"
