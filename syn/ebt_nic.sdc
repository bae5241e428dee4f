# Timing constraints of ebt_nic for the reference flow on ASAP7. Units are the standard-cell
# library's: ps and fF. Works for both configurations: the number of Ethernet ports and the
# stream width are read from the netlist (port_clk and mac_tx_tdata bits). The same file
# constrains one unit synthesized alone (make synth SYN_UNIT=<unit>): every port of the unit
# then gets the share of a period of its clock domain as input or output delay (the port unit
# has MAC-side ports on its port clock), see the end of this file.

# Bit idx of a per-port vector. With one port the netlist may hold the vector as a scalar
# (Yosys writes a one-bit vector as a plain port).
proc ebt_port_bit {name idx} {
  set bit [get_ports -quiet "$name\[$idx\]"]
  if {[llength $bit] == 0 && $idx == 0} {
    set bit [get_ports $name]
  }
  return $bit
}

# Core clock 500 MHz: AXI manager, AXI4-Lite registers and all core logic.
set core_period 2000
# Ethernet port clocks 312.5 MHz, one per port.
set port_period 3200
# Share of a period taken by the logic outside the block (or outside the unit) on every
# input and output.
set io_share 0.2

# The whole block is the only netlist with both the AXI4-Lite subordinate and MAC streams.
set ebt_whole [expr {[llength [get_ports -quiet s_axil_*]] > 0 && \
  [llength [get_ports -quiet mac_tx_tdata*]] > 0}]

if {$ebt_whole} {
  # ------------------------------------------------------------------ clocks

  create_clock -name core_clk -period $core_period [get_ports core_clk]

  set num_ports [llength [get_ports port_clk*]]
  set data_w [expr {[llength [get_ports mac_tx_tdata*]] / $num_ports}]
  set strb_w [expr {$data_w / 8}]

  set port_clks {}
  for {set p 0} {$p < $num_ports} {incr p} {
    create_clock -name port_clk$p -period $port_period [ebt_port_bit port_clk $p]
    lappend port_clks port_clk$p
  }

  # ------------------------------------------------------------------ clock crossings
  # The only core/port crossings are the Gray-pointer asynchronous FIFOs, the bit
  # synchronizers and the reset synchronizers of the common cells. An asynchronous clock
  # group would drop these paths entirely (a set_max_delay on them is then ignored too), so
  # each direction instead gets a maximum delay of one destination period, clock skew left
  # out (the equivalent of a data-path-only maximum delay): it bounds the Gray-pointer skew
  # and the FIFO storage read after its pointer crossed. Hold is not checked on them: the
  # two clocks have no phase relation and the synchronizers resolve any arrival time.
  foreach pclk $port_clks {
    # core -> port: write pointer, storage and resets of the TX FIFO, level synchronizers.
    set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks $pclk] \
      $port_period
    # port -> core: write pointer and storage of the RX FIFO, drop pulses, level synchronizers.
    set_max_delay -ignore_clock_latency -from [get_clocks $pclk] -to [get_clocks core_clk] \
      $core_period
    # No phase relation between the clocks: a hold check across them has no meaning.
    set_false_path -hold -from [get_clocks core_clk] -to [get_clocks $pclk]
    set_false_path -hold -from [get_clocks $pclk] -to [get_clocks core_clk]
  }
  # Two port clocks (Dual-100G Server) share no logic; any path between them would be a
  # design error, so none is excluded.

  # ------------------------------------------------------------------ inputs and outputs
  # Core-domain interfaces: AXI4 manager and AXI4-Lite subordinate.
  set core_in_ports {}
  set core_out_ports {}
  foreach port [all_inputs] {
    set name [get_name $port]
    if {[string match m_axi_* $name] || [string match s_axil_* $name]} {
      lappend core_in_ports $port
    }
  }
  foreach port [all_outputs] {
    set name [get_name $port]
    if {[string match m_axi_* $name] || [string match s_axil_* $name]} {
      lappend core_out_ports $port
    }
  }
  set core_io_delay [expr {$io_share * $core_period}]
  set_input_delay -clock core_clk $core_io_delay $core_in_ports
  set_output_delay -clock core_clk $core_io_delay $core_out_ports

  # Port-domain interfaces: the MAC streams of port p, bits of port p only.
  set port_io_delay [expr {$io_share * $port_period}]
  for {set p 0} {$p < $num_ports} {incr p} {
    set in_ports {}
    set out_ports {}
    foreach sig {mac_rx_tvalid mac_rx_tlast mac_rx_tuser mac_tx_tready} {
      lappend in_ports [ebt_port_bit $sig $p]
    }
    foreach sig {mac_tx_tvalid mac_tx_tlast mac_tx_tuser} {
      lappend out_ports [ebt_port_bit $sig $p]
    }
    for {set i [expr {$p * $data_w}]} {$i < [expr {($p + 1) * $data_w}]} {incr i} {
      lappend in_ports [get_ports "mac_rx_tdata\[$i\]"]
      lappend out_ports [get_ports "mac_tx_tdata\[$i\]"]
    }
    for {set i [expr {$p * $strb_w}]} {$i < [expr {($p + 1) * $strb_w}]} {incr i} {
      lappend in_ports [get_ports "mac_rx_tkeep\[$i\]"]
      lappend out_ports [get_ports "mac_tx_tkeep\[$i\]"]
    }
    set_input_delay -clock port_clk$p $port_io_delay $in_ports
    set_output_delay -clock port_clk$p $port_io_delay $out_ports
    # Port reset: timed like any input of its domain, then excluded below.
    set_input_delay -clock port_clk$p $port_io_delay [ebt_port_bit port_rst_n $p]
  }
  set_input_delay -clock core_clk $core_io_delay [get_ports core_rst_n]

  # Resets are asynchronous: they only reach ebt_rst_sync cells, which assert at once and
  # release on their own clock, so the path from the reset pin is not a timing path.
  set_false_path -from [get_ports core_rst_n]
  set_false_path -from [get_ports port_rst_n*]

  # Drive and load of the ports: a small buffer in, a few gate inputs out.
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
  set_load 4 [all_outputs]
} else {
  # ---------------------------------------------------------------- one unit alone
  set core_io_delay [expr {$io_share * $core_period}]
  set port_io_delay [expr {$io_share * $port_period}]
  create_clock -name core_clk -period $core_period [get_ports core_clk]
  set unit_port_clk [get_ports -quiet port_clk]
  if {[llength $unit_port_clk] > 0} {
    create_clock -name port_clk0 -period $port_period $unit_port_clk
    set_max_delay -ignore_clock_latency -from [get_clocks core_clk] \
      -to [get_clocks port_clk0] $port_period
    set_max_delay -ignore_clock_latency -from [get_clocks port_clk0] \
      -to [get_clocks core_clk] $core_period
    set_false_path -hold -from [get_clocks core_clk] -to [get_clocks port_clk0]
    set_false_path -hold -from [get_clocks port_clk0] -to [get_clocks core_clk]
  }
  # Inputs and outputs: MAC-side ports of the port unit on its port clock, all others on
  # the core clock. Clock pins are excluded, reset pins are constrained below.
  foreach port [all_inputs] {
    set name [get_name $port]
    if {$name eq "core_clk" || $name eq "port_clk" || [string match *rst_n* $name]} {
      continue
    }
    if {[string match mac_* $name]} {
      set_input_delay -clock port_clk0 $port_io_delay $port
    } else {
      set_input_delay -clock core_clk $core_io_delay $port
    }
  }
  foreach port [all_outputs] {
    if {[string match mac_* [get_name $port]]} {
      set_output_delay -clock port_clk0 $port_io_delay $port
    } else {
      set_output_delay -clock core_clk $core_io_delay $port
    }
  }
  # Resets: timed like any input of their domain (port_rst_n of the port unit on the port
  # clock), then excluded, as for the whole block: they are asynchronous and only reach
  # ebt_rst_sync cells or reset pins.
  foreach port [get_ports -quiet *rst_n*] {
    if {[string match port_* [get_name $port]]} {
      set_input_delay -clock port_clk0 $port_io_delay $port
    } else {
      set_input_delay -clock core_clk $core_io_delay $port
    }
    set_false_path -from $port
  }
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
  set_load 4 [all_outputs]
}
