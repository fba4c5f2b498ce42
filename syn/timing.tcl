# Static timing report of ib_top at the slow (WC) and fast (BC) corners, run with OpenROAD
# through the flow's `run` target (make synth: stage 1_synth; make pnr: stage 6_final).
# 1_synth: synthesized netlist, ideal clocks, no wire parasitics. Asynchronous reset pins are
#   not timed there (recovery and removal off): reset nets are unbuffered until placement.
# 6_final: routed design with the extracted parasitics, propagated clocks, all checks.
# Writes $REPORTS_DIR/ib_timing_<stage>.rpt (summary, the worst setup paths at WC, the worst
# hold paths at BC, every failing endpoint) and fails when a constraint check finds a port
# without delay or an unclocked register; at 6_final also on any negative slack.
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(IB_TIMING_STAGE)
load_design $stage.odb $stage.sdc
set rpt $::env(REPORTS_DIR)/ib_timing_$stage.rpt
set npaths 10

if { $stage eq "1_synth" } {
  set sta_recovery_removal_checks_enabled 0
} else {
  set_propagated_clock [all_clocks]
  if { [file exists $::env(RESULTS_DIR)/$stage.spef] } {
    read_spef $::env(RESULTS_DIR)/$stage.spef
  } else {
    estimate_parasitics -global_routing
  }
}

# Every port has a delay and every register a clock.
sta::redirect_string_begin
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock
set check_text [string trim [sta::redirect_string_end]]

# Path groups for the report: paths from input ports, paths to output ports, and the rest
# (register or macro to register or macro) in the clock groups.
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk_i dbg_pclk_i pclk_i wdt_clk_i}]]
group_path -name in2x -from $data_inputs
group_path -name x2out -to [all_outputs]
set groups {core_clk in2x x2out}

proc ib_count_violations { text } {
  set n 0
  foreach line [split $text "\n"] {
    if { [string match "*VIOLATED*" $line] } {
      incr n
    }
  }
  return $n
}

# Cell count and area (LEF footprints), standard cells and macros apart.
set area(std) 0
set area(macro) 0
set count(std) 0
set count(macro) 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set kind [expr { [$master isBlock] ? "macro" : "std" }]
  set area($kind) [expr { $area($kind) + [$master getWidth] * [$master getHeight] }]
  incr count($kind)
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

# Routed design: signal nets with two or more pins and no wire (make pnr; pnr_report.py reads
# the line). Counted on the design itself: the global router's net count is taken before the
# repair after global routing, which may remove a buffer and its net.
set nets_multi 0
set nets_unrouted 0
if { $stage eq "6_final" } {
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    incr nets_multi
    if { [$net getWire] eq "NULL" } {
      incr nets_unrouted
    }
  }
}

set out [open $rpt w]
puts $out "$::env(DESIGN_NAME) timing, stage $stage, clocks in ps"
puts $out [format "cells: %d standard cells, %.1f um2; %d macros, %.1f um2" $count(std) \
  [expr { $area(std) / double($dbu * $dbu) }] $count(macro) \
  [expr { $area(macro) / double($dbu * $dbu) }]]
if { $stage eq "6_final" } {
  puts $out "unrouted nets: $nets_unrouted of $nets_multi signal nets"
}
puts $out [format "%-6s %-6s %12s %12s %10s" corner check worst_slack tns failing]
set negative 0
foreach scene {WC BC} {
  foreach {check mm} {setup max hold min} {
    set ws [sta::worst_slack -$mm -scene $scene]
    if { $ws < 0 } {
      set negative 1
    }
    set tns [sta::total_negative_slack -$mm -scene $scene]
    sta::redirect_string_begin
    report_checks -path_delay $mm -scenes $scene -group_path_count 100000 \
      -endpoint_path_count 1 -slack_max 0 -format end
    set ends [sta::redirect_string_end]
    puts $out [format "%-6s %-6s %12.1f %12.1f %10d" $scene $check $ws $tns \
      [ib_count_violations $ends]]
  }
}
puts $out "\nworst setup slack at WC by path group"
puts $out "(core_clk: register or macro to register or macro; in2x: from inputs; x2out: to outputs)"
foreach grp $groups {
  sta::redirect_string_begin
  report_checks -path_delay max -scenes WC -path_group $grp -format slack_only -digits 1
  set lines [split [string trim [sta::redirect_string_end]] "\n"]
  puts $out [lindex $lines end]
}
if { $check_text eq "" } {
  puts $out "\nconstraint check (check_setup): no port without delay, no unclocked register,"
  puts $out "no unconstrained endpoint"
} else {
  puts $out "\nconstraint check (check_setup):\n$check_text"
}
close $out

report_clock_min_period -include_port_paths >> $rpt
foreach grp $groups {
  report_checks -path_delay max -scenes WC -path_group $grp -group_path_count $npaths \
    -endpoint_path_count 1 -fields {fanout net} -digits 1 -format full >> $rpt
}
report_checks -path_delay min -scenes BC -group_path_count $npaths -endpoint_path_count 1 \
  -fields {fanout net} -digits 1 -format full >> $rpt
report_checks -path_delay max -scenes WC -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -digits 1 -format summary >> $rpt
report_checks -path_delay min -scenes BC -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -digits 1 -format summary >> $rpt

puts "ib_timing: report in $rpt"
if { $check_text ne "" } {
  puts "ib_timing: constraint check failed:\n$check_text"
  exit 1
}
if { $stage ne "1_synth" && $negative } {
  puts "ib_timing: negative slack at $stage"
  exit 1
}
