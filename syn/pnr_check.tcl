# Sign-off check of one unit after the flow's finish step (make pnr). Run by OpenROAD inside
# the flow's environment (make -f $FLOW_HOME/Makefile run RUN_SCRIPT=syn/pnr_check.tcl), so
# RESULTS_DIR, REPORTS_DIR, LOG_DIR, CORNERS and the Liberty lists are the flow's own.
# Reads the final database, SDC and extracted parasitics and fails (exit status 1) unless:
#   - every signal net is routed (no net of two or more pins without a wire);
#   - the detailed router left zero DRC violations (its report and its log agree);
#   - setup WNS >= 0 at the slow corner (WC) and hold WNS >= 0 at the fast corner (BC), per
#     clock and over all path groups, with no port lacking a delay and no unconstrained
#     endpoint.
# A missing file, section or clock, or a line that cannot be read, fails the check. The last
# line is one table row: "ebt-pnr-row <fields>", read by syn/Makefile.inc.

source $::env(SCRIPTS_DIR)/load.tcl
# The kit's Liberty files warn on output-pin timing groups (1212), on fast-corner arcs
# missing at the slow corner (1111) and on a library read twice (1140): known and harmless.
suppress_msg 1212 1111 1140

set ebt_fail {}
proc ebt_fail {msg} {
  global ebt_fail
  lappend ebt_fail $msg
  puts "CHECK FAILED: $msg"
}

foreach f [list $::env(RESULTS_DIR)/6_final.odb $::env(RESULTS_DIR)/6_final.sdc \
  $::env(RESULTS_DIR)/6_final.spef $::env(REPORTS_DIR)/5_route_drc.rpt \
  $::env(LOG_DIR)/5_2_route.log] {
  if {![file exists $f]} {
    puts "CHECK FAILED: missing [file tail $f]"
    puts "ebt-pnr-row $::env(DESIGN_NAME) - - - - - - - - - - - FAIL"
    exit 1
  }
}

load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# ------------------------------------------------------------------ routing
puts "=== routing"
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "  unrouted: [$net getName]"
    }
  }
}
puts "  signal nets of two or more pins without a wire: $unrouted"
if {$unrouted != 0} {
  ebt_fail "$unrouted unrouted nets"
}
if {![design_is_routed]} {
  ebt_fail "design_is_routed reports unrouted nets"
}

# ------------------------------------------------------------------ detailed-route DRC
# The router's final report holds one "violation type:" entry per violation; its log ends
# with the count after the last iteration. Both must be found and agree.
puts "=== detailed-route DRC"
set handle [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
set drc_report 0
foreach line [split [read $handle] "\n"] {
  if {[string match "*violation type:*" $line]} {
    incr drc_report
  }
}
close $handle
set handle [open $::env(LOG_DIR)/5_2_route.log r]
set drc_log ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {Number of violations = ([0-9]+)} $line -> n]} {
    set drc_log $n
  }
}
close $handle
puts "  violations in the route DRC report: $drc_report"
puts "  violations at the router's last iteration (route log): $drc_log"
if {$drc_log eq ""} {
  ebt_fail "no violation count in the route log"
  set drc_log -
} elseif {$drc_log != $drc_report} {
  ebt_fail "route DRC report ($drc_report) and route log ($drc_log) disagree"
}
if {$drc_report != 0} {
  ebt_fail "$drc_report detailed-route DRC violations"
}

# ------------------------------------------------------------------ constraints
puts "=== constraint check (ports without delay, unclocked or unconstrained endpoints)"
set sta_recovery_removal_checks_enabled 1
# check_setup returns 1 when it found nothing.
if {![check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -multiple_clock -loops]} {
  ebt_fail "constraint check found ports without delay or unconstrained endpoints"
}

# ------------------------------------------------------------------ timing
# Worst slack of the paths captured by each clock: setup (max) at WC, hold (min) at BC.
# Slacks of path ends are in seconds; the report is in ps.
proc ebt_wns {clk corner delay} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -to $clk \
    -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return ""
  }
  return [format "%.1f" [expr {[[lindex $ends 0] slack] * 1e12}]]
}

set row_timing {}
foreach {corner delay kind} {WC max setup BC min hold} {
  puts "=== $kind, corner $corner"
  foreach clk_name {core_clk port_clk0} {
    set clk [get_clocks -quiet $clk_name]
    if {[llength $clk] == 0} {
      if {$clk_name eq "core_clk"} {
        ebt_fail "no clock core_clk"
      }
      lappend row_timing -
      continue
    }
    set wns [ebt_wns $clk $corner $delay]
    if {$wns eq ""} {
      ebt_fail "no constrained $kind path to $clk_name at $corner"
      lappend row_timing -
      continue
    }
    puts [format "  %-10s WNS %9s ps" $clk_name $wns]
    lappend row_timing $wns
    if {$wns < 0} {
      ebt_fail "$kind WNS $wns ps on $clk_name at $corner"
    }
  }
  # worst_slack and total_negative_slack answer in the library's unit (ps).
  set all_wns [format "%.1f" [worst_slack -$delay -corner $corner]]
  set all_tns [format "%.1f" [total_negative_slack -$delay -corner $corner]]
  puts "  all groups WNS $all_wns ps, TNS $all_tns ps"
  if {$all_wns < 0} {
    ebt_fail "$kind WNS $all_wns ps over all path groups at $corner"
  }
  report_checks -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack \
    -fields {fanout capacitance slew}
}

# ------------------------------------------------------------------ size
puts "=== size"
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy]}]
set util [format "%.1f" [expr {100.0 * $cell_area / $core_area}]]
set cell_um2 [format "%.1f" [expr {$cell_area / $dbu / $dbu}]]
set die_um2 [format "%.1f" [expr {$die_area / $dbu / $dbu}]]
puts "  cells $cells (macros $macros), cell area $cell_um2 um2, die $die_um2 um2,\
  utilisation of the core $util %"

set result [expr {[llength $ebt_fail] == 0 ? "PASS" : "FAIL"}]
puts "=== result: $result"
puts "ebt-pnr-row $::env(DESIGN_NAME) $cells $macros $cell_um2 $die_um2 $util\
  [join $row_timing { }] $drc_report $unrouted $result"
if {$result ne "PASS"} {
  exit 1
}
