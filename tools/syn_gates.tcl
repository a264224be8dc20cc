# gatesyn synthesis and slow-corner timing

# Parse the words
set settings [dict create params {} defines {} lefs {} dont_use {} rc {} threads 1 effort medium]
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    puts stderr "syn: word without key=value: $word"
    exit 2
  }
  dict set settings [string range $word 0 [expr {$split_at - 1}]] [string range $word [expr {$split_at + 1}] end]
}
foreach key {top out lists libs sdc resets} {
  if {![dict exists $settings $key] || [string trim [dict get $settings $key]] eq ""} {
    puts stderr "syn: $key= is missing"
    exit 2
  }
}
set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out
puts "syn: $top into $out"

# Read file lists
# Lists hold +incdir+, +define+, comments and one source a line.
set sources {}
set include_dirs {}
set list_defines {}
foreach list_file [dict get $settings lists] {
  set channel [open $list_file r]
  foreach line [split [read $channel] \n] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    } elseif {[string match +incdir+* $line]} {
      foreach dir [lrange [split $line +] 2 end] {
        if {$dir ne "" && [lsearch -exact $include_dirs $dir] < 0} {
          lappend include_dirs $dir
        }
      }
    } elseif {[string match +define+* $line]} {
      foreach name [lrange [split $line +] 2 end] {
        if {$name ne ""} {
          lappend list_defines $name
        }
      }
    } elseif {[string index $line 0] in {+ -}} {
      close $channel
      puts stderr "syn: $list_file: option not understood: $line"
      exit 2
    } elseif {[lsearch -exact $sources $line] < 0} {
      lappend sources $line
    }
  }
  close $channel
}

# Read libraries and layout views
# The standard cells come first, because the first library sets the time unit.
set_thread_count [dict get $settings threads]
foreach lib [dict get $settings libs] {
  read_liberty $lib
}
if {[llength [dict get $settings dont_use]] > 0} {
  set_dont_use [dict get $settings dont_use]
}
foreach lef [dict get $settings lefs] {
  read_lef $lef
}
foreach rc_script [dict get $settings rc] {
  flow_source $rc_script
}
if {[dict exists $settings figures] && [dict get $settings figures] ne ""} {
  set_layout_estimate -figures [dict get $settings figures]
}

# Read the design
set read_words [list -top $top]
foreach dir $include_dirs {
  lappend read_words -include $dir
}
foreach name [concat $list_defines [dict get $settings defines]] {
  lappend read_words -define $name
}
foreach assignment [dict get $settings params] {
  lappend read_words -parameter $assignment
}
read_rtl {*}$read_words {*}$sources
set_design_rules -no_loops -same_polarity
set_reset_inputs {*}[dict get $settings resets]
foreach sdc_file [dict get $settings sdc] {
  read_sdc $sdc_file
}

# Synthesize, keeping the inner stages for an equivalence check if asked
set synth_words [list -effort [dict get $settings effort]]
if {[dict exists $settings stages] && [dict get $settings stages] ne ""} {
  lappend synth_words -stages [dict get $settings stages]
}
synthesize {*}$synth_words

# Write the netlist and reports
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types > $out/limits.rpt
report_checks -path_count 20 -digits 1 > $out/setup_paths.rpt
report_checks -path_count 500 -format end -digits 1 > $out/setup_ends.rpt

# Count latches and cells
set latches [all_registers -level_sensitive -cells]
set registers [all_registers -edge_triggered -cells]
set checks [open $out/checks.rpt w]
puts $checks "top $top"
puts $checks "parameters [dict get $settings params]"
puts $checks "cells [llength [get_cells *]]"
puts $checks "registers [llength $registers]"
puts $checks "latches [llength $latches]"
foreach latch [lrange $latches 0 19] {
  puts $checks "latch [get_full_name $latch]"
}
puts $checks "worst_setup_slack [worst_slack -max]"
puts $checks "total_negative_slack [total_negative_slack -max]"
close $checks
puts "syn: $top done"
