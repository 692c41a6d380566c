source $::env(SCRIPTS_DIR)/load.tcl

set stage 1_synth
if {[info exists ::env(LBN_STAGE)] && $::env(LBN_STAGE) ne ""} {
  set stage $::env(LBN_STAGE)
}
load_design $stage.odb $stage.sdc

# Recovery and removal are left out before placement, because the reset nets
# are still unbuffered and would hide the data paths.
if {$stage eq "1_synth"} {
  set sta_recovery_removal_checks_enabled 0
}

set report $::env(REPORTS_DIR)/lbn_timing_$stage.rpt
set out [open $report w]

# cell count
set block [ord::get_db_block]
set cells 0
set macros 0
array set macro_count {}
foreach inst [$block getInsts] {
  incr cells
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    incr macro_count([$master getName])
  }
}
puts $out "design $::env(DESIGN_NAME) stage $stage cells $cells macros $macros"
foreach name [lsort [array names macro_count]] {
  puts $out "macro $name $macro_count($name)"
}

# routed nets
# A signal net with two or more pins and no wire is counted as unrouted.
# Before detailed routing every such net is unrouted, so the line is written
# for the final stage only.
if {$stage eq "6_final"} {
  set nets 0
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $out "nets $nets unrouted $unrouted"
}

# worst slack per corner, clock and path kind
# Port paths carry the port budgets of the constraints, so they are kept apart
# from the paths between registers and macros.
group_path -name ports -from [all_inputs -no_clocks]
group_path -name ports -to [all_outputs]

# Crossings carry the bound of the constraints instead of a clock relation, so
# they are kept apart as well, setup only.
set clock_names [lmap clock [all_clocks] {get_name $clock}]
foreach from $clock_names {
  foreach to $clock_names {
    if {$from ne $to} {
      group_path -name crossing -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}
set crossings [expr {[llength $clock_names] > 1}]

proc worst_path {out corner clock check group} {
  set delay [expr {$check eq "setup" ? "max" : "min"}]
  set paths [find_timing_paths -path_delay $delay -corner $corner -path_group $group \
               -to [get_clocks $clock] -group_path_count 1]
  set kind [expr {$group in {ports crossing} ? [string trimright $group s] : "internal"}]
  if {[llength $paths] == 0} {
    puts $out [format "%-3s %-9s %-5s %-8s %10s" $corner $clock $check $kind "none"]
    return
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $out [format "%-3s %-9s %-5s %-8s %10.1f  %s -> %s" $corner $clock $check $kind $slack \
               $start $end]
}

foreach corner {WC BC} {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach check {setup hold} {
      worst_path $out $corner $name $check $name
      worst_path $out $corner $name $check ports
    }
    if {$crossings} {
      worst_path $out $corner $name setup crossing
    }
  }
}
close $out

# worst setup paths at the slow corner
set detail $::env(REPORTS_DIR)/lbn_paths_$stage.rpt
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $detail

# worst setup path per pair of start and end instance
# The ten worst endpoints of a group usually share one bus, so the pairs of
# top-level instances among its 2,000 worst endpoints are listed as well.
proc instance_of {pin} {
  set parts [split [get_full_name $pin] /]
  switch [llength $parts] {
    1 { return port }
    2 { return $::env(DESIGN_NAME) }
    default { return [lindex $parts 0] }
  }
}

set out [open $detail a]
puts $out "\nWorst setup path per start and end instance (WC)"
foreach group [concat $clock_names ports [expr {$crossings ? "crossing" : ""}]] {
  set paths [find_timing_paths -path_delay max -corner WC -path_group $group \
               -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack]
  array unset seen
  set listed 0
  foreach path $paths {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    set pair "[instance_of $start] -> [instance_of $end]"
    if {[info exists seen($pair)] || $listed >= 10} {
      continue
    }
    set seen($pair) 1
    incr listed
    puts $out [format "%-9s %8.1f  %s  (%s -> %s)" $group [get_property $path slack] $pair \
                 [get_full_name $start] [get_full_name $end]]
  }
}
close $out

puts [exec cat $report]
