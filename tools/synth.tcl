# Synthesis of one top with gatesyn: netlist, reports and a plain summary for the project's runner

proc fail {text} {
  puts stderr "synth.tcl: $text"
  exit 2
}

# Arguments
set top ""
set file_list ""
set lib_list ""
set sdc ""
set out ""
set threads 1
set params {}
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words flag value]
  switch -- $flag {
    -top {set top $value}
    -files {set file_list $value}
    -libs {set lib_list $value}
    -sdc {set sdc $value}
    -out {set out $value}
    -threads {set threads $value}
    -param {lappend params $value}
    default {fail "unknown argument $flag"}
  }
}
foreach {name value} [list -top $top -files $file_list -libs $lib_list -sdc $sdc -out $out] {
  if {$value eq ""} {fail "$name is required"}
}
file mkdir $out

proc read_lines {path} {
  if {![file readable $path]} {fail "cannot read $path"}
  set channel [open $path r]
  set lines {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} continue
    lappend lines $line
  }
  close $channel
  return $lines
}

# Libraries: Liberty in the order given, so the standard cells set the units
set liberty_files {}
set lef_files {}
set dont_use {}
foreach line [read_lines $lib_list] {
  lassign $line kind path
  switch -- $kind {
    liberty {lappend liberty_files $path}
    lef {lappend lef_files $path}
    dont_use {lappend dont_use $path}
    default {fail "unknown library line: $line"}
  }
}
if {[llength $liberty_files] == 0} {fail "no Liberty files in $lib_list"}
read_liberty -dont_use $dont_use $liberty_files
if {[llength $lef_files] > 0} {
  read_lef $lef_files
}

# Sources
set sources {}
set includes {}
foreach line [read_lines $file_list] {
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {lappend includes $dir}
    }
  } else {
    lappend sources $line
  }
}
set rtl_options [list -top $top]
foreach dir $includes {lappend rtl_options -include $dir}
foreach param $params {lappend rtl_options -parameter $param}
read_rtl {*}$rtl_options $sources

set_thread_count $threads
set_reset_inputs rst_n
read_sdc $sdc
synthesize -stages [file join $out stages]

# Reports
write_netlist [file join $out netlist.v]
report_results > [file join $out results.rpt]
report_cell_usage > [file join $out cells.rpt]
report_memories > [file join $out memories.rpt]
report_estimate -path_count 4 > [file join $out estimate.rpt]
report_checks -path_count 10 > [file join $out paths.rpt]
report_checks -format end -path_count 200 > [file join $out endpoints.rpt]

# Worst path by the layout estimate: the latest path of each kind, the worst of them counts
proc estimate_worst {path} {
  set best {}
  set current {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)} $line -> from to slack]} {
      if {$current ne ""} {lappend best $current}
      set current [list $slack $from $to 0]
    } elseif {$current ne "" && [regexp {^\s+-?[0-9.]+\s+\S+\s+\S+\s+\d+\s+\S+} $line]} {
      lset current 3 [expr {[lindex $current 3] + 1}]
    } elseif {$current ne "" && [string trim $line] eq ""} {
      lappend best $current
      set current {}
    }
  }
  if {$current ne ""} {lappend best $current}
  close $channel
  if {[llength $best] == 0} {return {}}
  set worst [lindex [lsort -real -index 0 $best] 0]
  # The first row is the launching register or the port's driver
  lset worst 3 [expr {[lindex $worst 3] - 1}]
  return $worst
}

# Worst path of the netlist with wires by fan-out and no repair
proc netlist_worst {path} {
  set startpoint ""
  set endpoint ""
  set depth 0
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Endpoint (\S+), slack} $line -> name]} {
      if {$endpoint ne ""} break
      set endpoint $name
    } elseif {$endpoint ne "" && [regexp {^Startpoint (\S+),} $line -> name]} {
      set startpoint $name
    } elseif {$endpoint ne "" && [regexp { (\S+) -> \S+ \(} $line -> pin]} {
      if {$pin ne $startpoint} {incr depth}
    }
  }
  close $channel
  return [list $startpoint $endpoint $depth]
}

set estimate [estimate_worst [file join $out estimate.rpt]]
if {[llength $estimate] != 4} {fail "no timed path of $top in estimate.rpt"}
lassign $estimate estimate_slack estimate_from estimate_to estimate_depth

set netlist_slack [worst_slack]
if {$netlist_slack >= 1e29} {fail "no timed path in $top"}
lassign [netlist_worst [file join $out paths.rpt]] netlist_from netlist_to netlist_depth
if {$netlist_from eq "" || $netlist_to eq ""} {fail "worst path of $top not found in paths.rpt"}

set cells [get_cells *]
set macros 0
foreach cell $cells {
  if {[get_property $cell is_macro]} {incr macros}
}

set channel [open [file join $out summary.txt] w]
puts $channel "top $top"
puts $channel "cells [llength $cells]"
puts $channel "macros $macros"
puts $channel "estimate_slack_ps [format %.1f $estimate_slack]"
puts $channel "estimate_startpoint $estimate_from"
puts $channel "estimate_endpoint $estimate_to"
puts $channel "estimate_depth $estimate_depth"
puts $channel "netlist_slack_ps [format %.1f $netlist_slack]"
puts $channel "netlist_startpoint $netlist_from"
puts $channel "netlist_endpoint $netlist_to"
puts $channel "netlist_depth $netlist_depth"
close $channel
