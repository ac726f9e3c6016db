# After detailed route: opens, dead ends and loose joints of the wiring, for syn/run_pnr.py
set faults [check_wiring]
set channel [open [file join $::env(REPORTS_DIR) 5_route_wiring.txt] w]
puts $channel "wiring_faults $faults"
close $channel
