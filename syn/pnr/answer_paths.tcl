# Worst setup paths of the answer checks at WC on the finished layout of the slice

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set corner WC
set out_file [file join $::env(REPORTS_DIR) 6_answer_paths.txt]
set channel [open $out_file w]

# A reload that times differently from 6_signoff.txt would make every row below meaningless, so we
# stop on any worst slack that differs from it by more than 0.01 ps.
set signoff [open [file join $::env(REPORTS_DIR) 6_signoff.txt] r]
set compared 0
foreach line [split [read $signoff] "\n"] {
  if {![regexp {^slack (\S+) (\S+) (\S+)$} $line -> name setup hold]} continue
  set now_setup [worst_slack -corner $name -max]
  set now_hold [worst_slack -corner $name -min]
  puts $channel "reload $name [format %.2f $now_setup] [format %.2f $now_hold] signoff $setup $hold"
  if {abs($now_setup - $setup) > 0.01 || abs($now_hold - $hold) > 0.01} {
    close $channel
    error "the reloaded layout times $name at $now_setup/$now_hold ps, the sign-off at $setup/$hold ps"
  }
  incr compared
}
close $signoff
if {$compared == 0} {
  close $channel
  error "no slack line in 6_signoff.txt"
}

# Register groups. Synthesis merges the trackers' copy of the RSP flit register into the
# mirror's (ing_mout_rsp_flit), which holds the same value.
set groups {
  dat_head       {u_ingress.u_dat_fifo.head*}
  wb_event       {u_ingress.u_dat.ing_wb_*}
  rsp_reg        {u_ingress.ing_trk_rsp_* u_ingress.ing_mout_rsp_flit*}
  trk_wb_owed    {u_trk.g_trk[*].u_entry.wb_owed*}
  trk_pending    {u_trk.g_trk[*].u_entry.pending*}
  evict_wb_owed  {u_evict.wb_owed*}
  evict_pending  {u_evict.pending*}
  err_logger     {u_trk.u_err.rsp_bad_*}
  wb_owed        {u_trk.g_trk[*].u_entry.wb_owed* u_evict.wb_owed*}
}
# Tie cells of a register's set or reset carry its name, so only registers are kept
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
foreach {name patterns} $groups {
  set cells {}
  foreach cell [get_cells -quiet $patterns] {
    if {[dict exists $registers [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  if {[llength $cells] == 0} {
    close $channel
    error "no register matches $patterns ($name)"
  }
  set pins($name) $cells
  puts $channel "group $name [llength $cells] registers"
}

# Pairs of groups, "any" for every endpoint. The ack check lies between the RSP register and the
# entries, and the DAT queue head and the event register reach it through the ingress flag, so
# every pair has a path.
set pairs {
  dat_head  wb_event
  dat_head  trk_wb_owed
  dat_head  trk_pending
  dat_head  evict_wb_owed
  dat_head  evict_pending
  dat_head  err_logger
  wb_event  trk_wb_owed
  wb_event  trk_pending
  wb_event  evict_wb_owed
  wb_event  evict_pending
  wb_event  err_logger
  wb_event  any
  rsp_reg   trk_wb_owed
  rsp_reg   trk_pending
  rsp_reg   evict_wb_owed
  rsp_reg   evict_pending
  rsp_reg   err_logger
  wb_owed   any
}
set failed 0
foreach {from to} $pairs {
  set ends [list -from $pins($from)]
  if {$to ne "any"} {
    lappend ends -to $pins($to)
  }
  set path_end [lindex [find_timing_paths {*}$ends -path_delay max -scenes $corner -group_path_count 1 \
    -sort_by_slack] 0]
  if {$path_end eq ""} {
    puts $channel "path $from $to none"
    incr failed
    continue
  }
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $channel "path $from $to [format %.1f $slack] $start $end"
  report_checks {*}$ends -path_delay max -scenes $corner -fields {fanout} \
    > [file join $::env(REPORTS_DIR) 6_answer_path_${from}_${to}.rpt]
}
close $channel

set channel [open $out_file r]
puts [read $channel]
close $channel
if {$failed} {
  error "$failed pairs have no timed path"
}
