# Synthesis of one top at one corner
#
# Run as: gatesyn tools/synth.tcl top=T files="a.f b.sv" sdc=S out=DIR libs="L.." \
#           [blackbox="M.."] [params="NAME=VALUE.."] [threads=N] [effort=E] [goal=G]
#           [aim=A] [stages=DIR]
# Writes into DIR: netlist.v, removed.txt, results.txt, estimate.txt,
# paths.txt, cells.txt and timing.txt. Exits 1 on negative setup slack
# by the estimate of the layout.

# Parse the words of the command line
array set opt {blackbox {} params {} threads 4 effort medium goal balanced aim 0.8 stages {}}
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    puts stderr "synth.tcl: expected NAME=VALUE, got '$word'"
    exit 2
  }
  set opt([string range $word 0 [expr {$split_at - 1}]]) [string range $word [expr {$split_at + 1}] end]
}
foreach required {top files sdc out libs} {
  if {![info exists opt($required)]} {
    puts stderr "synth.tcl: missing $required="
    exit 2
  }
}
file mkdir $opt(out)

# Expand file lists into source files, following nested -f lists
proc source_files {words} {
  set files {}
  foreach word $words {
    if {[string match *.f $word]} {
      set channel [open $word r]
      foreach line [split [read $channel] \n] {
        set line [string trim [regsub {//.*$|#.*$} $line {}]]
        if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
          lappend files {*}[source_files [list $nested]]
        } elseif {$line ne {}} {
          lappend files $line
        }
      }
      close $channel
    } else {
      lappend files $word
    }
  }
  return $files
}

# Read libraries and sources
set_thread_count $opt(threads)
foreach lib $opt(libs) {
  read_liberty $lib
}
set rtl_options [list -top $opt(top) -ignore_assertions]
foreach module $opt(blackbox) {
  lappend rtl_options -blackbox $module
}
foreach param $opt(params) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}[source_files $opt(files)]

# Keep register polarity so that register names and values match the RTL
set_design_rules -same_polarity

read_sdc $opt(sdc)

# Build for a share of the period only. With the whole period, synthesis
# trades every spare picosecond for area by the estimate, and the wide nets
# that layout buffers later leave paths short of the clock with ideal clocks.
# Build the buffer trees of nets to register and macro pins here, and keep
# them, for the same reason.
set_layout_estimate -figures [list aim $opt(aim) pin_trees 4 hand_over 0]
# Keep the inner stages, where asked, as hints for the equivalence checker
set stage_options {}
if {$opt(stages) ne {}} {
  set stage_options [list -stages $opt(stages)]
}
synthesize -effort $opt(effort) -goal $opt(goal) -removed $opt(out)/removed.txt {*}$stage_options

# Write the netlist and reports
write_netlist $opt(out)/netlist.v
report_results > $opt(out)/results.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_checks -path_count 20 > $opt(out)/paths.txt
report_cell_usage > $opt(out)/cells.txt

# Summarize setup timing; hold is left to layout. The estimate times the
# layout (wires, clock tree, buffering) and decides; the ideal-clock figure
# of the results has no repair of wide nets and is kept for reference.
set estimate_slack 1e30
set period_reached {}
set aim_unused 0
set channel [open $opt(out)/estimate.txt r]
foreach line [split [read $channel] \n] {
  if {$period_reached eq {} && [regexp {^Module \S+: period ([0-9.]+)} $line -> period]} {
    set period_reached $period
    regexp {the aim leaves ([0-9.]+) unused} $line -> aim_unused
  }
  if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)} $line -> from to slack]} {
    if {$slack < $estimate_slack} {
      set estimate_slack $slack
      set worst_path "$from -> $to"
    }
  }
}
close $channel

# The estimate times paths against the share aimed at, so add back the rest
# to give the slack at the period of the constraints
set estimate_slack [expr {$estimate_slack + $aim_unused}]
set ideal_slack [worst_slack -max]
set total [total_negative_slack -max]
set summary [open $opt(out)/timing.txt w]
puts $summary "top $opt(top)"
puts $summary "cells [llength [get_cells *]]"
puts $summary "period_estimate $period_reached"
puts $summary "aim $opt(aim)"
puts $summary "setup_slack_estimate $estimate_slack"
if {[info exists worst_path]} {
  puts $summary "worst_path_estimate $worst_path"
}
puts $summary "setup_slack_ideal_clock $ideal_slack"
puts $summary "total_negative_slack_ideal_clock $total"
close $summary
puts "synth.tcl: $opt(top) setup slack $estimate_slack ps by the layout estimate, $ideal_slack ps with ideal clocks"

if {$estimate_slack < 0} {
  puts stderr "synth.tcl: $opt(top) misses the clock by [expr {-$estimate_slack}] ps"
  exit 1
}
