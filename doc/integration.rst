Integration guide
=================

Top level
---------

``ebt_nic #(parameter int unsigned CfgSel = 0)``: ``CfgSel`` 0 selects Dual-100G Server, 1
selects Single-25G Compact (``ebt_cfg_pkg::ebt_cfg_sel_e``). Derived figures below:
``NumPorts`` (2 / 1), ``DataW`` (512 / 128), ``RegAddrW`` = 12 + log2(functions) (18 / 14).

Ports
-----

=================================== ====== ================== ==============================
port                                dir    width              meaning
=================================== ====== ================== ==============================
core_clk                            in     1                  core clock, 500 MHz
core_rst_n                          in     1                  core reset, active low, async
port_clk                            in     NumPorts           Ethernet port clocks, 312.5 MHz
port_rst_n                          in     NumPorts           port resets, active low, async
m_axi_aw{valid,ready}               out/in 1                  AXI4 manager write address
m_axi_awid / awaddr / awlen         out    8 / 64 / 8
m_axi_awsize / awburst              out    3 / 2              full beat / INCR
m_axi_awcache / awprot              out    4 / 3              0011 (modifiable, bufferable) / 000
m_axi_awuser                        out    16                 stream ID of the function
m_axi_w{valid,ready}                out/in 1
m_axi_wdata / wstrb / wlast         out    DataW / DataW/8 / 1
m_axi_b{valid,ready}                in/out 1
m_axi_bid / bresp                   in     8 / 2
m_axi_ar{valid,ready}               out/in 1                  AXI4 manager read address
m_axi_arid / araddr / arlen         out    8 / 64 / 8
m_axi_arsize / arburst              out    3 / 2
m_axi_arcache / arprot              out    4 / 3
m_axi_aruser                        out    16
m_axi_r{valid,ready}                in/out 1
m_axi_rid / rdata / rresp / rlast   in     8 / DataW / 2 / 1
s_axil_aw{valid,ready}              in/out 1                  AXI4-Lite subordinate
s_axil_awaddr / awprot              in     RegAddrW / 3
s_axil_w{valid,ready}               in/out 1
s_axil_wdata / wstrb                in     32 / 4
s_axil_b{valid,ready}               out/in 1
s_axil_bresp                        out    2
s_axil_ar{valid,ready}              in/out 1
s_axil_araddr / arprot              in     RegAddrW / 3
s_axil_r{valid,ready}               out/in 1
s_axil_rdata / rresp                out    32 / 2
mac_tx_tvalid / tready              out/in NumPorts           per port, port_clk[p]
mac_tx_tdata / tkeep                out    [NumPorts][DataW] / [NumPorts][DataW/8]
mac_tx_tlast / tuser                out    NumPorts           tuser = abort (never set)
mac_rx_tvalid                       in     NumPorts           per port, port_clk[p], no tready
mac_rx_tdata / tkeep                in     [NumPorts][DataW] / [NumPorts][DataW/8]
mac_rx_tlast / tuser                in     NumPorts           tuser = frame error, with tlast
=================================== ====== ================== ==============================

``m_axi_*`` and ``s_axil_*`` are in the ``core_clk`` domain; ``mac_tx_*`` and ``mac_rx_*`` of
port ``p`` are in the ``port_clk[p]`` domain. The MAC adds the FCS on transmit and checks and
strips it on receive; frames on both streams have no FCS. ``tkeep`` is contiguous from lane 0
and all ones on every beat but the last. The MAC delivers RX frames at no more than the line
rate (preamble and inter-frame gap included); the core side drains the port FIFO faster.

Resets
------

Assert ``core_rst_n`` and every ``port_rst_n`` together at power-up; each is synchronized inside.
A port reset alone drops frames in flight on that port only.

File lists
----------

``rtl/ebt_nic.f`` lists every RTL file in compile order (packages, common cells, units, top).
``rtl/ebt_nic_dual.f`` and ``rtl/ebt_nic_compact.f`` add the configuration parameter for
Verilator-style tools.
