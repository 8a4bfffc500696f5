source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(SYN_STAGE)
if { $stage == "synth" } {
  load_design 1_2_yosys.v 1_synth.sdc
} elseif { $stage == "place" } {
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
} else {
  load_design 6_final.odb 6_final.sdc
  if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -placement
  }
}

# cell census, leaving out fillers, decaps and taps
set cells 0
set flops 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP} } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } elseif { [string match "*DFF*" [$master getName]] } {
    incr flops
  }
  incr cells
}

# routing census, counting only nets with two or more pins
set routed 0
set unrouted 0
if { $stage == "final" } {
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in {POWER GROUND} || [$net isSpecial] } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    } else {
      incr routed
    }
  }
}

# leave rst_n out of the synthesis figures because it fans out unbuffered until placement
set inputs [all_inputs -no_clocks]
if { $stage == "synth" } {
  set inputs [lsearch -all -inline -not $inputs [get_ports -quiet rst_n]]
}
set starts [concat [all_registers -clock_pins] $inputs]
set ends [concat [all_registers -data_pins] [all_outputs]]

if { $stage == "synth" } {
  set setup [get_property [lindex [find_timing_paths -from $starts -to $ends -corner WC -path_delay max] 0] slack]
  set paths "all paths but rst_n"
} else {
  set setup [sta::worst_slack -max -corner WC]
  set paths "all paths"
}
set hold [sta::worst_slack -min -corner BC]
set fast_setup [sta::worst_slack -max -corner BC]
set slow_hold [sta::worst_slack -min -corner WC]
set registers [list -from [all_registers -clock_pins] -to [all_registers -data_pins]]
set internal [get_property [lindex [find_timing_paths {*}$registers -corner WC -path_delay max] 0] slack]

# port paths by kind, each within its own budget
set port_kinds [list \
  "input to register" $inputs [all_registers -data_pins] \
  "register to output" [all_registers -clock_pins] [all_outputs] \
  "input to output" $inputs [all_outputs]]
set port_lines {}
foreach {kind from to} $port_kinds {
  set path [lindex [find_timing_paths -from $from -to $to -corner WC -path_delay max] 0]
  if { $from == "" || $to == "" || $path == "" } {
    lappend port_lines "worst setup slack at WC, $kind: no timed path"
  } else {
    lappend port_lines "worst setup slack at WC, $kind: [format %.1f [get_property $path slack]]"
  }
}

# registers by the first unit instance (u_*) in their name; synthesis renames a few
set unit_ends [dict create]
foreach pin [all_registers -data_pins] {
  if { ![regexp {(?:^|[./])(u_[A-Za-z0-9_]+)} [get_full_name $pin] -> unit] } {
    set unit unnamed
  }
  dict lappend unit_ends $unit $pin
}

set filename $::env(REPORTS_DIR)/sta_$stage.txt
set report [open $filename w]
puts $report "cells $cells"
puts $report "flops $flops"
puts $report "macros $macros"
if { $stage == "final" } {
  puts $report "routed nets $routed"
  puts $report "unrouted nets $unrouted"
}
puts $report "worst setup slack at WC, $paths: [format %.1f $setup]"
puts $report "worst setup slack at WC, register to register: [format %.1f $internal]"
puts $report "worst hold slack at BC, all paths: [format %.1f $hold]"
puts $report "worst setup slack at BC, all paths: [format %.1f $fast_setup]"
puts $report "worst hold slack at WC, all paths: [format %.1f $slow_hold]"
foreach line $port_lines {
  puts $report $line
}
foreach unit [lsort [dict keys $unit_ends]] {
  set path [lindex [find_timing_paths -from [all_registers -clock_pins] \
    -to [dict get $unit_ends $unit] -corner WC -path_delay max] 0]
  if { $path == "" } {
    puts $report "unit $unit: no register-to-register path"
    continue
  }
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  puts $report "unit $unit: [format %.1f [get_property $path slack]] from $from to $to"
}
close $report

set fields [list -group_path_count 5 -fields {fanout cap slew} -digits 1]
report_checks -corner WC -path_delay max {*}$registers {*}$fields >> $filename
report_checks -corner WC -path_delay max -from $starts -to $ends {*}$fields >> $filename
report_checks -corner BC -path_delay min -from $starts -to $ends {*}$fields >> $filename
if { $stage != "synth" } {
  report_checks -corner BC -path_delay max -from $starts -to $ends {*}$fields >> $filename
  report_checks -corner WC -path_delay min -from $starts -to $ends {*}$fields >> $filename
}

puts [exec sed -n {/^Startpoint/q;p} $filename]
if { $stage == "final" && ($setup < 0 || $hold < 0 || $fast_setup < 0 || $slow_hold < 0 || $unrouted > 0) } {
  exit 1
}
exit 0
