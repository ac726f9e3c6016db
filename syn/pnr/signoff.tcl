# Sign-off figures of the finished layout, read by syn/run_pnr.py. Runs after the flow's final report,
# with the routed design, its extracted parasitics and every corner loaded.

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.txt]
set channel [open $signoff_file w]

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $channel "slack $corner [format %.2f $setup] [format %.2f $hold]"
}

# Worst path of each kind, its ends here and the ten worst in full beside it
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack] 0]
    if {$path_end eq ""} {
      puts $channel "path $corner $check none none"
      continue
    }
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $channel "path $corner $check $start $end"
    report_checks -path_delay $delay -scenes $corner -group_path_count 10 -fields {fanout} \
      > [file join $::env(REPORTS_DIR) 6_worst_${corner}_${check}.rpt]
  }
}

# Signal nets with two or more pins and no routed wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  incr signal_nets
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "nets $signal_nets $unrouted"

# Ports and endpoints without a delay or check
set check_file [file join $::env(REPORTS_DIR) 6_check_setup.rpt]
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints > $check_file
set check_channel [open $check_file r]
foreach line [split [read $check_channel] "\n"] {
  if {[regexp {There (?:is|are) (\d+) (.+?)\.?$} $line -> count what]} {
    puts $channel "unchecked [string map {" " _} $what] $count"
  }
}
close $check_channel

close $channel
