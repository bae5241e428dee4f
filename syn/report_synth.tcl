# Timing report of the synthesized netlist at the slow corner (make synth).
# Environment: EBT_LIBS (Liberty files of the slow corner, macros included), EBT_NETLIST,
# EBT_SDC, EBT_TOP (the synthesized top module). Prints the worst setup slack per clock, the
# five worst setup paths, the cell, macro and flop counts and the cell area.
# Run by OpenSTA as it is (the netlist as synthesized: high-fanout nets are single unbuffered
# nets). Run by OpenROAD with EBT_LEFS (technology, cell and macro LEFs) set, it first buffers
# high-fanout and high-load nets with repair_design (wire load models, no placement), which
# the flow does after placement; that figure is the one that says whether the logic depth fits.
# The kit's Liberty files warn on timing groups of output pins (1212), on fast-corner arcs
# missing at the slow corner (1111) and on a library read twice (1140): known and harmless.
suppress_msg 1212 1111 1140
foreach lib $::env(EBT_LIBS) {
  read_liberty $lib
}
set ebt_repair [info exists ::env(EBT_LEFS)]
if {$ebt_repair} {
  foreach lef $::env(EBT_LEFS) {
    read_lef $lef
  }
}
read_verilog $::env(EBT_NETLIST)
link_design $::env(EBT_TOP)
read_sdc $::env(EBT_SDC)
if {$ebt_repair} {
  # The kit's Liberty sets no fanout limit; 16 is what a buffer tree built after placement
  # keeps a net to, so a wide enable or address net is timed through its buffer tree.
  puts "=== repair_design (fanout and load buffering before placement, fanout 16)"
  set_max_fanout 16 [current_design]
  # -pre_placement: gain-based buffering of high-fanout nets, the mode meant for a netlist
  # without placement.
  repair_design -pre_placement
}

# Before placement the reset trees are unbuffered single nets, so their recovery and
# removal checks say nothing yet: only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

puts "=== constraint check (ports without delay, unclocked or unconstrained endpoints)"
check_setup -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -multiple_clock \
  -loops

puts "=== worst setup slack per endpoint clock (slow corner, ideal clocks, no wire load)"
# Slacks of path ends are in seconds; the report is in ps.
foreach clk [get_clocks *] {
  set ends [find_timing_paths -path_delay max -to $clk -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    puts [format "  %-10s no constrained path" [get_name $clk]]
  } else {
    puts [format "  %-10s WNS %9.1f ps" [get_name $clk] [expr {[[lindex $ends 0] slack] * 1e12}]]
  }
}
puts [format "  all        WNS %9.1f ps, TNS %.1f ps" [worst_slack -max] \
  [total_negative_slack -max]]

puts "=== five worst setup paths (startpoint, endpoint, slack ps)"
# The summary lists each path group in order; sort its lines by slack across groups.
set tmp_dir [expr {[info exists ::env(TMPDIR)] ? $::env(TMPDIR) : "/tmp"}]
set summary_file [file join $tmp_dir [format "ebt_sta_summary_%d.txt" [pid]]]
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -sort_by_slack \
  -format summary > $summary_file
set handle [open $summary_file r]
set rows {}
foreach line [split [read $handle] "\n"] {
  if {[llength $line] >= 3 && [string is double -strict [lindex $line end]]} {
    lappend rows $line
  }
}
close $handle
file delete $summary_file
foreach row [lrange [lsort -real -index end $rows] 0 4] {
  puts "  $row"
}
puts "=== worst path"
report_checks -path_delay max -group_path_count 1 -sort_by_slack -fields {fanout capacitance}
puts "=== worst crossing path (maximum delay between clocks)"
report_checks -path_delay max -path_group [list "path delay"] -group_path_count 1 -format end

puts "=== cells"
set num_cells 0
set num_macros 0
set num_flops 0
set area 0.0
set macro_area 0.0
foreach inst [get_cells *] {
  set cell [get_lib_cells -of_objects $inst]
  set cell_name [get_name $cell]
  set cell_area [get_property $cell area]
  incr num_cells
  set area [expr {$area + $cell_area}]
  if {[string match fake* $cell_name]} {
    incr num_macros
    set macro_area [expr {$macro_area + $cell_area}]
  } elseif {[string match DFF* $cell_name] || [string match ASYNC_DFF* $cell_name]} {
    incr num_flops
  }
}
puts "  cells $num_cells (macros $num_macros, flops $num_flops)"
puts [format "  area %.1f um2 (macros %.1f um2)" $area $macro_area]
