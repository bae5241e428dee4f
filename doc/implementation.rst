Implementation on ASAP7
=======================

This page describes how the design is taken through the stock OpenROAD flow on the ASAP7
kit: the flow settings, the timing constraints and their reasons, the mapping of the RAM
wrappers to the kit's macros, and the results measured so far. Layout runs on Single-25G
Compact (``CfgSel = 1``); Dual-100G Server is synthesized and timed only.

Files
-----

================================ ============================================================
file                             content
================================ ============================================================
``syn/config.mk``                flow settings (design configuration of the stock flow)
``syn/ebt_nic.sdc``              timing constraints, both configurations
``syn/Makefile.inc``             targets ``synth``, ``pnr`` and ``test-ram-asap7``
``syn/report_synth.tcl``         OpenSTA report of the synthesized netlist
``syn/pnr_check.tcl``            sign-off check of one laid-out unit (``make pnr``)
``syn/ram_asap7.f``              synthesis versions of ``ebt_ram_1rw``, ``ebt_ram_1r1w``,
                                 ``ebt_ram_1r1w_2c``
``syn/ram_asap7_models.f``       simulation models of the kit's macros
``dv/unit/ram_asap7/``           random test of the mapping (a unit test of ``make test``)
``dv/gates/``                    gate-level checks of the Compact netlist (``make gates``)
``rtl/common/asap7/``            mapping package, the three wrappers, ``models/`` per macro
================================ ============================================================

Simulation and lint keep the behavioural RAM models of ``rtl/common``; only synthesis reads
``syn/ram_asap7.f`` in their place. Netlists, reports and logs stay in the build folder.

Flow
----

``make synth`` runs the flow's synthesis step (``synth``: Yosys with the slang front end,
``SYNTH_ARGS = -noabc``, flattened) in ``$(BUILD)/syn/<cfg>``, then OpenSTA on the netlist at
the slow corner (``syn/report_synth.tcl``): worst setup slack per clock, the five worst
setup paths, cell, flop and macro counts and area, written to ``synth_report.txt``.
``make pnr`` lays the units out one by one, floorplan to ``finish``, and checks each
(Layout, below); it is not part of CI.

``SYN_CFG`` selects the configuration (``compact``, the default, or ``dual``),
``SYN_THREADS`` the flow's thread count (default 4) and ``SYN_FLOW_ARGS`` extra flow
variables for an experiment. ``FLOW_HOME`` must name the flow scripts; the flow is called
with ``make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk``, and every output of it
goes to the work folder, never into the flow's own folders.

Settings in ``syn/config.mk``:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - setting
     - reason
   * - ``VERILOG_FILES``
     - ``syn/flist.py rtl/ebt_nic.f --no-sva`` (no checkers, no bind files) with
       ``rtl/common/ebt_ram_1rw.sv``, ``ebt_ram_1r1w.sv`` and ``ebt_ram_1r1w_2c.sv`` replaced by
       ``syn/ram_asap7.f``
   * - ``SYNTH_HDL_FRONTEND = slang``
     - the front end that reads the SystemVerilog of the design
   * - ``SYNTH_ARGS = -noabc``
     - Yosys maps to cells once, at the end; without it adders become slow ripple chains
   * - ``VERILOG_TOP_PARAMS``
     - ``CfgSel 1`` (Compact) or ``CfgSel 0`` (Dual): the flow passes each key and value to the
       slang front end as ``-G key=value``
   * - ``ADDER_MAP_FILE`` (empty)
     - the flow's full-adder map is not used
   * - ``ABC_CLOCK_PERIOD_IN_PS = 2000``
     - the core period for the cell mapper (the SDC sets its periods by variables, which the flow's
       own extraction does not read)
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the macros the RAM mapping instantiates (table below); the slang front end treats every cell
       of these Liberty files as a black box
   * - ``GDS_ALLOW_EMPTY``
     - ``fakeram.* fakeregfile.*``: the macros are abstracts
   * - ``CORNER = WC``, ``CORNERS = WC BC``
     - setup at the slow corner, hold at the fast one; the macros have one Liberty view, listed in
       both ``WC_LIB_FILES`` and ``BC_LIB_FILES`` after the standard cells
   * - ``MACRO_PLACE_HALO = 2 2``
     - 2 um around each macro (also the halo the mapping's cost uses)
   * - ``CORE_UTILIZATION = 35``, ``PLACE_DENSITY = 0.55``
     - layout settings, see Layout below
   * - ``TMPDIR = /tmp``
     - Yosys's cell mapper stalls with a long temporary folder name
   * - ``SYNTH_MEMORY_MAX_BITS``
     - left at the flow's 4,096 bits, the project's limit for flop arrays

Timing constraints
------------------

``syn/ebt_nic.sdc`` reads the number of ports and the stream width from the netlist, so one
file serves both configurations. Units are ps. The same file constrains one unit synthesized
alone (``SYN_UNIT``, Layout below); rows marked "unit" apply there only, rows marked
"block" to the whole block only.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - constraint
     - reason
   * - ``core_clk`` 2,000 ps
     - core clock, 500 MHz
   * - ``port_clk<p>`` 3,200 ps, one per port (unit: ``port_clk0``, port unit only)
     - Ethernet port clock, 312.5 MHz
   * - input and output delay of 20 % of the period on every port, relative to its clock
     - the logic outside the block: 400 ps on ``m_axi_*`` and ``s_axil_*`` (``core_clk``), 640 ps on
       the ``mac_tx_*`` and ``mac_rx_*`` bits of port ``p`` (``port_clk<p>``); a unit alone: every
       data port, the MAC-side ports of the port unit on ``port_clk0``, all others on ``core_clk``
   * - ``set_max_delay -ignore_clock_latency`` of the smaller of the two periods, 2,000 ps, core
       to each port clock and each port clock to core (block, and the port unit alone)
     - the only core/port crossings are the common cells' Gray-pointer asynchronous FIFOs and
       synchronizers. A Gray count may step once per period of its source clock, every 2,000 ps
       in the core domain, and every bit of one step must arrive before any bit of the next, so
       the bound is the smaller period in both directions. The FIFO storage, read one
       destination period after its pointer crossed, is held to the same bound
   * - ``set_false_path -hold`` between core and each port clock (block, and the port unit
       alone)
     - the clocks have no phase relation; the synchronizers resolve any arrival time
   * - block: ``core_rst_n`` an input of ``core_clk``, each ``port_rst_n[p]`` an input of
       ``port_clk<p>``, then ``set_false_path -from`` both
     - asynchronous assert; each reset input only reaches ``ebt_rst_sync`` cells, which release
       on their own clock. The reset trees start at the flops of these synchronizers, so they
       are timed paths of the synchronizer's clock (recovery and removal, text below)
   * - unit: ``core_rst_n`` an input of ``core_clk`` (400 ps), not excluded (the port unit's
       paths from it to ``port_clk0`` aside, next row)
     - in the block every unit takes ``core_rst_n`` from the top level's reset synchronizer, a
       flop on ``core_clk`` whose release must reach every reset pin of the unit within the
       cycle: the recovery and removal checks of the unit's reset tree are timed
   * - unit, port only: ``port_rst_n`` an input of ``port_clk0`` (640 ps), then
       ``set_false_path -from`` it; ``set_false_path`` from ``core_rst_n`` to ``port_clk0``
     - the port's own reset, and the core reset's paths into the port clock's synchronizers,
       reach ``ebt_rst_sync`` cells alone (asynchronous assert, release on the port clock). A
       reset input of a unit other than these stops the constraints with an error
   * - driving cell ``BUFx2``, load 4 fF
     - a small driver and a few gate inputs outside the block

OpenSTA has no ``-datapath_only`` option; ``-ignore_clock_latency`` is its equivalent once the
clocks are propagated. The constraints do not declare the clocks an asynchronous clock
group: OpenSTA then drops every path between the groups, and a ``set_max_delay`` on such a
path is ignored as well (checked on a two-flop example: "No paths found"), and a
``set_false_path`` between the clocks overrides a narrower ``set_max_delay`` in the same way.
The maximum delay therefore covers every path between the two clocks; since the only
crossings are the common cells, these are the Gray pointers, the FIFO storage read, the
level and pulse synchronizers and the reset synchronizer inputs. The two port clocks of
Dual-100G Server share no logic; no exception is declared between them, so a path between
them would show up as a violation.

Recovery and removal are checked on a laid-out unit only. Before placement
``syn/report_synth.tcl`` switches those checks off, since the reset trees are single
unbuffered nets until the flow buffers them, so the whole block, which is synthesized and
not laid out, has none checked. The sign-off check of a laid-out unit
(``syn/pnr_check.tcl``, Layout below) switches them on: there the tree of ``core_rst_n``
from the unit's input to every reset pin it reaches is checked against ``core_clk``, and in
the port unit also the trees driven by its own reset synchronizers, each against its clock.

RAM mapping
-----------

The kit's RAMs are abstracts (Liberty and LEF): single-port ``fakeram`` macros without a
write mask, and small 1R1W ``fakeregfile`` macros (separate read and write clocks, both
tied to ``clk`` by ``ebt_ram_1r1w``, to ``wr_clk`` and ``rd_clk`` by ``ebt_ram_1r1w_2c``;
write mask tied to all ones). ``rtl/common/asap7/ebt_asap7_ram_pkg.sv``
holds the table of all 18 macros with their word width, depth and LEF size. For a wrapper
of ``Width`` x ``Depth``:

- one macro kind is chosen at elaboration, the one whose tile (columns x banks) has the
  smallest footprint with the 2 um halo on every side: ``ebt_ram_1rw`` from the 15
  single-port macros, ``ebt_ram_1r1w`` and ``ebt_ram_1r1w_2c`` from the 3 register files;
- the array is that tile when it has more than 4,096 bits (``FlopMaxBits``, the flow's
  limit), or when it has at least 1,024 bits (``MacroMinBits``) and the tile's footprint is
  at most two thirds of the area of the same bits in flops; otherwise it stays in flops (the
  behavioural body). A bit of a flop array is taken as 0.70 um2 (``FlopBitNm2``): measured on
  ``ebt_fm`` of Single-25G Compact synthesized alone, whose 4,096-bit mailbox RAM took 2,942
  um2 of standard cells more in flops (22,670 cells, 4,782 flops, 3,500 um2) than in one
  ``fakeram7_128x64`` (4,171 cells, 654 flops, 902 um2 of which 344 um2 the macro), that is
  0.72 um2 per bit for the flop, its enable multiplexer and its share of the read
  multiplexer. The margin of a third keeps in flops the arrays whose tile saves little:
  a macro output arrives 218 ps after the clock (a flop's about 50 ps) and each macro is
  one more block to place. Arrays under 1,024 bits stay next to their logic;
- width is covered by concatenation (unused top bits written 0, read bits dropped); depth by
  banks on the upper address bits, only the addressed bank enabled; read data is selected by
  the bank index registered with the read, which holds with the data until the next read.

The rule is fixed by the shape alone, so the same wrapper instance maps the same way in every
run; a wrapper behaves the same in flops and in macros (``make test-ram-asap7`` checks both).

A 1R1W wrapper deeper or wider than any register file is tiled from register files in the
same way. Each bank has its own read and write port, so a read and a write in the same cycle
never conflict, in the same bank or in different banks; no single-port banking with a
conflict rule is needed.

The two-clock wrapper ``ebt_ram_1r1w_2c`` (the storage of ``ebt_async_fifo`` over 4,096
bits) is tiled in the same way, with each macro's ``wclk`` on ``wr_clk`` and ``rclk`` on
``rd_clk``; the bank index of the read is registered on ``rd_clk``. Where the rule keeps it in
flops it is an array of flops written on ``wr_clk`` with an output register on ``rd_clk``. The macro has no
timing arc from its write clock to its read clock, so STA does not time the storage crossing
through a macro; it relies on the FIFO protocol: a word is written at the write edge that steps
the write pointer, and the reader reads it no earlier than the third read edge after that
(two synchronizer stages, then the RAM read), more than two read periods later. The flop
version's crossing (array to output register) is bounded by the ``set_max_delay`` of the
constraints.

The mapping relies on this macro behaviour, stated in the models of
``rtl/common/asap7/models``: a single-port read returns the word one cycle later and the
output holds while ``ce_in`` is low and during a write; a register-file read returns the old
word when the same address is written on the same edge, and its output holds while
``ren_in`` is low. The kit gives no behavioural statement of its own (its Verilog files
drive X when not enabled); the memory compiler's data sheet must confirm this before
tape-out. If it does not, the wrappers need an output hold register.

RAM shapes of Single-25G Compact (``CfgSel = 1``), found by elaborating the top level; every
wrapper instance maps.

==================================================== ==== ========= ======================= ======
instance (``ebt_nic.`` omitted)                      type W x D     mapping                 macros
==================================================== ==== ========= ======================= ======
``u_rxbuf.u_cells``                                  1rw  512x256   fakeram7_256x256 2x1    2
``g_port[0].u_txoff.u_txbuf.u_ram``                  1rw  512x128   fakeram7_128x64 8x1     8
``u_cmpl.u_msi.u_vec_ram``                           1rw  94x64     fakeram7_64x25 4x1      4
``u_qm.u_ctx.u_miss.u_ctx_sram``                     1rw  207x16    fakeram_32x46 5x1       5
``u_fm.u_mbox.u_ram``                                1rw  32x128    fakeram7_128x64 1x1     1
``u_txdma.g_port[0].u_drain.u_rob``                  1r1w 128x512   fakeregfile_128x64 2x4  8
``u_rxbuf.u_q.u_rec``                                1r1w 112x256   fakeregfile_128x64 2x2  4
``u_dfetch.u_tx_stream.g_bank[0].u_bank``            1r1w 128x128   fakeregfile_128x64 2x1  2
``u_rxbuf.u_q.u_link``                               1r1w 31x288    fakeregfile_128x64 1x3  3
``u_rxbuf.u_free`` (``u_ram``), ``u_rxbuf.u_next``   1r1w 8x256     fakeregfile_128x64 1x2  2 each
``u_dfetch.u_rx_stream.g_bank[0..1].u_bank``         1r1w 64x64     fakeregfile_64x64 1x1   1 each
``u_qm.u_ctx.u_line_ram``                            1r1w 207x32    fakeregfile_32x46 5x1   5
``g_port[0].u_rxparse.u_hdr_fifo`` (``u_ram``)       1r1w 410x16    fakeregfile_32x46 9x1   9
``g_port[0].u_rxparse.u_dat_fifo`` (``u_ram``)       1r1w 146x32    fakeregfile_32x46 4x1   4
``g_port[0].u_rxparse.u_res_fifo`` (``u_ram``)       1r1w 103x16    fakeregfile_32x46 3x1   3
``u_rxbuf.g_wr[0].u_wr.u_stage`` (``u_ram``)         1r1w 134x32    fakeregfile_32x46 3x1   3
``u_dfetch.u_engine.u_state``                        1r1w 160x16    fakeregfile_32x46 4x1   4
``g_port[0].u_txoff.u_tpl``                          1r1w 128x16    fakeregfile_32x46 3x1   3
``g_port[0].u_txoff.u_fin.g_bank[0..1].u_bank``      1r1w 128x16    fakeregfile_32x46 3x1   3 each
``u_cmpl.u_qstate.u_state_ram``                      1r1w 127x16    fakeregfile_32x46 3x1   3
``u_txdma.u_jobs.u_ctx.u_rows``                      1r1w 80x32     fakeregfile_32x46 2x1   2
``g_port[0].u_port.u_rx_fifo`` (``u_ram``)           2c   147x128   fakeregfile_128x64 3x1  3
further instances, 8 to 2,116 bits                   both           flops                   0
==================================================== ==== ========= ======================= ======

Type ``2c`` is ``ebt_ram_1r1w_2c``.
Total: 82 macros (20 single-port, 62 register files) of seven kinds: fakeram7_256x256,
fakeram7_128x64, fakeram7_64x25, fakeram_32x46, fakeregfile_128x64, fakeregfile_64x64,
fakeregfile_32x46 (``syn/config.mk`` lists them for Compact). The wrappers left in flops are
under 1,024 bits (``u_rxclass`` indirection 20x32 and key RAMs 32x4, ``u_cmpl.u_qstate``
timers 33x16, ``u_rxbuf.u_q`` 26x8 and 9x32, ``u_qm.u_notify.u_prod_ram`` 16x16,
``u_rxdma.u_sel.u_state`` 20x8, the small ``u_stats`` banks) or have no tile two thirds
smaller than their flops, all of them shallow: ``u_rxclass.u_filt.u_cmd_set_ram`` and the
lookup set RAM (500x4), ``u_rxdma.u_wr.u_w.u_rows`` (525x4), the SAV copies (250x4), the
``u_stats`` queue and function banks of 8 or 4 entries (up to 192x8). A shallow array fills
a 32-row register file only partly, so its tile is as large as its flops.

No wrapper shape of the Compact configuration is impossible with the kit's macros. The
port RX FIFO (``ebt_async_fifo``, 147x128) is now a two-clock wrapper (row ``2c``); its TX
FIFO (146x16, 2,336 bits, the asynchronous FIFO's own flop storage) and the RX FIFO's output
stage (147x2) stay in flops. With the mapping, the whole block elaborated in Yosys
(``read_slang`` with the flow's file list, the macros as black boxes, ``proc``, ``memory
-nomap``) has no memory over 4,096 bits in Compact (largest 2,784, a flop FIFO of txdma).

Dual-100G Server needs 54 wrapper instances over 4,096 bits, the four port FIFOs included; all can be tiled (its macro
list in ``syn/config.mk`` is every macro of the kit). The deep 1R1W ones become many
register files (for example 128x4096 in ``u_dfetch.u_tx_stream``: 64 per bank), which is
legal but heavy for placement; there, a single-port bank mapping with a conflict rule would
need fewer macros. The port FIFOs of ``ebt_async_fifo`` are two-clock wrappers: per port RX
579x64 (10 ``fakeregfile_64x64``) and TX 578x16 (13 ``fakeregfile_32x46``), with output
stages of 579x2 and 578x2 in flops. Dual still has one array over 4,096 bits outside the
wrappers, which the flow refuses: the two-entry output stage of the RAM-based ``ebt_fifo``
holding ``u_rxdma.u_wr.u_w.u_rows`` (``ob_data``, 2065x2 = 4,130 bits,
``rtl/common/ebt_fifo.sv`` line 92).

The mapping is checked by ``make test-ram-asap7`` (``dv/unit/ram_asap7``, also run by ``make test``): one random checker per
Compact macro shape, some flop shapes and a 40x300 single-port RAM over three banks, each
against its own reference model written from the wrapper specification (read latency 1,
output held until the next read, a write leaves the output unchanged, the old word on a
same-address 1R1W read); 4,000 cycles each. A planted fault (bank select not registered)
was caught. The two-clock wrapper is checked at the port FIFO shapes (147x128, 579x64,
578x16, and 146x16 in flops), 40x300 over three banks and 8x4, each with the write clock
faster and then slower than the read clock (rising edges never at the same instant), 4,000
read cycles each, against a model of the word held at the read edge. Planted faults (bank
index registered on the write clock; macro read clock on the write clock) were caught.

Results
-------

Size by unit
~~~~~~~~~~~~

``make size`` (``syn/Makefile.inc``; not part of CI) elaborates both configurations with the
synthesis file list (RAM wrappers from ``syn/ram_asap7.f``, the macros as black boxes from
their Liberty files) in Yosys: ``read_slang``, ``proc``, ``opt -fast``, ``memory -nomap``,
``opt -fast``, ``wreduce``; ``syn/size_report.py`` then counts, per unit (the first instance
level, a per-port unit summed over its ports), the flop bits of registers and of the flop
arrays left to the flow, and the RAM macros, and lists every flop array and every wide
register. It counts before the flow's full optimisation; on the units that the flow has
synthesized alone the counts agree within 3 % with the flow's flop count (Compact fm 4,746
against 4,782, qm 7,545 against 7,801, dfetch 14,705 against 14,886, txdma 10,806 against
10,772). The figures below come from the commands of ``make size`` run one configuration at
a time; ``make size SIZE_CFGS=compact`` reproduces the Compact figures after exactly, the
Dual run of the target was not taken to its end (on a shared, loaded machine a Dual run
takes 20 to 40 minutes and about 2.5 GB).

Before is the design without the two changes below; after is with both. Totals: Dual
383,717 flop bits and 1,161 macros before, 311,139 and 1,191 after (-19 %); Compact 138,885
and 55 before, 103,016 and 82 after (-26 %).

- RAM mapping: wrappers of 1,024 to 4,096 bits go into a macro tile where the tile takes at
  most two thirds of the area of their flops (RAM mapping above). Compact: 11 wrapper
  instances leave flops for 27 more macros; Dual: 26 wrapper instances leave flops for 30
  more macros (the 20 RSS key RAMs of the two lookup copies, 32 x 64 each; four statistics
  function banks, 64 x 64; the two parse result FIFOs, 103 x 16).
- rxparse: the s1 copy of the header window is gone (s1 reads the beat store, which now
  keeps the completing beat too), the L3 window is not carried past s3 (the ports and UDP
  checksum field at IHL x 4 and the extension header words are extracted there), and the
  pending FIFO is 8 entries deep, derived from the checksum latency (see the receive parser
  page). The rxparse unit tests pass unchanged on both configurations (seeds 1 to 4); the
  top-level receive tests were not run on this state.

.. list-table::
   :header-rows: 1
   :widths: 12 11 11 11 11 11 11 11 11

   * - unit
     - Dual flops before
     - Dual flops after
     - Dual macros before
     - Dual macros after
     - Compact flops before
     - Compact flops after
     - Compact macros before
     - Compact macros after
   * - txsched
     - 65,633
     - 65,633
     - 0
     - 0
     - 1,238
     - 1,238
     - 0
     - 0
   * - txoff
     - 53,930
     - 53,930
     - 32
     - 32
     - 22,164
     - 20,116
     - 8
     - 11
   * - rxclass
     - 52,248
     - 11,288
     - 98
     - 118
     - 11,059
     - 11,059
     - 0
     - 0
   * - rxparse
     - 44,010
     - 28,776
     - 44
     - 50
     - 17,274
     - 10,299
     - 13
     - 16
   * - txdma
     - 39,874
     - 39,874
     - 72
     - 72
     - 10,806
     - 8,246
     - 8
     - 10
   * - stats
     - 28,701
     - 12,317
     - 77
     - 81
     - 13,421
     - 13,421
     - 0
     - 0
   * - rxbuf
     - 21,540
     - 21,540
     - 180
     - 180
     - 8,242
     - 4,148
     - 12
     - 16
   * - cmpl
     - 19,539
     - 19,539
     - 68
     - 68
     - 11,992
     - 9,960
     - 4
     - 7
   * - rxdma
     - 17,244
     - 17,244
     - 56
     - 56
     - 7,814
     - 7,814
     - 0
     - 0
   * - dfetch
     - 11,601
     - 11,601
     - 448
     - 448
     - 14,705
     - 3,953
     - 2
     - 8
   * - qm
     - 8,685
     - 8,685
     - 27
     - 27
     - 7,545
     - 4,233
     - 5
     - 10
   * - fm
     - 7,874
     - 7,874
     - 1
     - 1
     - 4,746
     - 650
     - 0
     - 1
   * - axi
     - 6,364
     - 6,364
     - 0
     - 0
     - 1,980
     - 1,980
     - 0
     - 0
   * - port
     - 5,014
     - 5,014
     - 46
     - 46
     - 2,803
     - 2,803
     - 3
     - 3
   * - sav
     - 909
     - 909
     - 12
     - 12
     - 2,589
     - 2,589
     - 0
     - 0
   * - regs
     - 549
     - 549
     - 0
     - 0
     - 505
     - 505
     - 0
     - 0
   * - total
     - 383,717
     - 311,139
     - 1,161
     - 1,191
     - 138,885
     - 103,016
     - 55
     - 82

Cells of Single-25G Compact units synthesized alone with the flow (``make synth
SYN_CFG=compact SYN_UNIT=<unit>``, slow corner, before placement); the before figures are
from the same target on the design before the changes:

.. list-table::
   :header-rows: 1
   :widths: 12 11 11 11 11 11 11 11 11

   * - unit
     - cells before
     - cells after
     - flops before
     - flops after
     - area before
     - area after
     - WNS before
     - WNS after
   * - fm
     - 22,670
     - 4,171
     - 4,782
     - 654
     - 3,500
     - 902
     - +1,036
     - +1,037
   * - rxparse
     - 67,236
     - 46,070
     - 14,592
     - 10,042
     - 11,126
     - 8,257
     - +854
     - +838

Area in um2, worst setup slack (WNS) in ps as synthesized (OpenSTA, ideal clocks). After
fanout buffering fm gives +959 before and +1,069 after, rxparse +757 before and +774
after. Neither unit's worst path is in the changed logic
(fm: an input to a ready output; rxparse: the header FIFO count from
rxparse_rxclass_hdr_ready, before and after).

The fm figure after includes its one macro (344 um2 of the 902 um2), the rxparse figures
both include their macros (13 before, 1,071 um2; 16 after). The other units whose flops
changed (qm, dfetch, txdma, txoff, cmpl, rxbuf) were not synthesized again; their cells
before are: qm 43,525, dfetch 84,154, txdma 59,770, txoff 162,237 (flow, unit alone). No
Dual unit was synthesized on either state for this table.

At about 103,000 flop bits Compact is still far over a whole-block layout (about 30,000
cells route in an hour); the largest remaining flop structures are listed by ``make size``.
Those of Compact: txoff (20,116 bits: the 4,096-bit ring of the parser and the 8-entry
scan FIFOs of 304 to 336 bits; 11,915 since the streaming parser, see "Size of Single-25G
Compact" below), the statistics banks and their source FIFOs (13,421: banks
of 4 or 8 entries, too shallow for a register file), rxclass (11,059: the two 500 x 4
copies of the filter set and the CAM), rxparse (10,299), cmpl (9,960: the 594 x 4 burst
queue, the 230 x 8 skid FIFO and the combining banks), txdma (8,246) and rxdma (7,814:
the 525 x 4 W-row buffer).

Size of Single-25G Compact
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each Compact unit must lay out alone on a machine of 24 GB: at most 60,000 cells as the flow
counts them with the project's synthesis settings. Flop bits from ``make size
SIZE_CFGS=compact`` (per unit, before the flow's optimisation); cells, flops, macros, area
and WNS after fanout buffering from ``nice -n 10 make synth SYN_CFG=compact SYN_UNIT=<unit>
SYN_THREADS=2`` (the unit alone, as in "Units of Single-25G Compact alone" below). For
txoff, before is the design before the streaming parser, after the design with it, tunnel
the same with the tunnel offload of packets (commit ``2fd726a``), and now this version
(per-frame records in register-file RAMs; flop bits not measured with ``make size`` on it,
flops as the flow counts them); WNS of txoff before and after is after buffering only. For dfetch, cmpl and
stats, before is the design at commit ``e62def8`` (measured on it, not taken from the older
figures of the table further down) and after is this version; WNS is given as synthesized
and after fanout buffering.

========= ====== ======= ========= ======== ======= ====== ========= ========== ==========
unit      state  commit  flop bits cells    flops   macros area um2  WNS ps     WNS ps
                                                                     synth.     buffered
========= ====== ======= ========= ======== ======= ====== ========= ========== ==========
txoff     before         20,116    152,217  15,801  11     21,095               +282.3
txoff     after          11,915    57,787   10,525  17     11,686               +707.8
txoff     tunnel 2fd726a           76,888   13,784  17     14,365    +712.0     +669.6
txoff     now                      58,238   9,259   32     12,778    +745.7     +681.1
dfetch    before e62def8 3,953     24,210   3,846   8      4,604     +389.0     +210.6
cmpl      before e62def8 10,228    54,006   10,649  7      8,250     +708.8     +594.4
stats     before e62def8 14,127    85,912   15,251  0      11,941    +432.7     +346.6
stats     after  651a205 5,905     40,383   5,939   38     9,307     +523.7     +443.3
========= ====== ======= ========= ======== ======= ====== ========= ========== ==========

Whole Compact block by ``make size SIZE_CFGS=compact``: 102,170 flop bits and 90 macros on
``e62def8``, 93,948 and 128 on ``651a205`` (only stats changed).

- dfetch and cmpl are under the 60,000 cells on ``e62def8`` (dfetch: the RAM mapping's area
  rule put its caches and state into register files since the older 84,154; cmpl: 54,006,
  59,611 after buffering), so they are not changed here. Their largest flop structures left
  (``make size``): cmpl's burst queue (594 x 4) and skid FIFO (230 x 8), the combining banks
  (128 x 4 each) and the timer RAM (33 x 16); dfetch's read request FIFO (79 x 8).
- stats: the counter banks of Single-25G Compact (8 queues, 4 functions) were ``ebt_ram_1r1w``
  instances of 8 or 4 entries, which the RAM mapping keeps in flops (a 32-row register file
  tile is as large as their flops with its halo); each bank now has at least the 32 rows of
  the smallest register file (rows above its entries unused), so its counters are in
  ``fakeregfile_32x46`` tiles (28 macros). Each source buffer's 8-entry flop FIFO is now a
  two-entry flop head with a 32-entry overflow FIFO in an ``ebt_ram_1r1w`` behind it (10
  macros), which keeps the one-cycle path of an idle buffer (statistics unit page, "Source
  buffer"). The port counters take their carries between 16-bit segments from registered
  flags. Flops fall from 15,251 to 5,939 and cells by 53 % (46,472 after buffering); the area
  falls by 22 %, of which the 38 tiles now take 3,866 um2, since the flops go with
  their enable and read multiplexers. Worst path after buffering: an RX completion source's accumulator key compare through
  the lost-event count into ``STATS_LOST`` (before: the
  no-destination counter's carry from its low into its high half).
- stats on Dual-100G Server, the same changes (``nice -n 10 make synth SYN_CFG=dual
  SYN_UNIT=stats SYN_THREADS=2``; its banks were already register files): before, on the
  version before the change, +158.6 ps as synthesized and +18.4 ps after buffering, 90,275
  cells, 12,519 flops, 135 macros, 48,402 um2, worst path the port drop counter's carry
  select from its low into its high half; after (``651a205``), +476.1 ps as synthesized and
  +450.9 ps after buffering (TNS 0), 81,510 cells (94,932 buffered), 10,222 flops, 149
  macros (14 more: the overflow FIFOs), 49,187.5 um2; worst path after buffering a TX error
  queue bank's RAM output through the forwarding multiplexer and the 32-bit low add into its
  s2 word, then the register target's function table path into the high-half latches
  (+453.6 ps). The 100 ps margin is met by 350.9 ps; the port counters are no longer among
  the five worst paths. Flop bits of the unit alone (the commands of ``make size`` with ``ebt_stats`` as top,
  Dual parameters): 13,200 before, 10,292 after. ``make size SIZE_CFGS=dual`` on
  ``651a205`` (the whole block): 289,485 flop bits and 1,356 macros in all, stats 10,290 bits
  and 149 macros (the about 311,000 bits of the table above are of an earlier state; the
  whole block was not measured on ``e62def8``, where by the unit's count it held 2,908 bits
  more, about 292,400).

- txoff: the parser and the window sums take the header fields from the beats as they stream
  (an offset compare per beat and field, a lane multiplexer per field) instead of reading
  16-bit words at computed offsets out of a 4,096-bit ring of flops (a 256:1 multiplexer per
  read, in the parser, the scan and the finalize stage); the ring is two ``ebt_ram_1r1w``
  banks of 16 x 128 bits (register-file tiles, six macros) read only by the finalize stage,
  which writes each rewritten field into the header row at its beat and lane; the parse
  result FIFO and the scan's pending FIFO are gone (the parse result is delayed to the sums
  by fixed latency) and the window result record is 205 bits instead of 336. Remaining flop
  structures (``make size``): the window result FIFO (205 x 8), the frame end FIFO
  (146 x 8), the parser's beat chain (seven beats with their state and window record), the
  TX buffer reader's two-row output buffer and the source check answers (250 x 4).
- txoff with the tunnel offload of packets (commit ``2fd726a``): 76,888 cells, over the
  limit. This version keeps the decision, window sums and frame end records in per-frame
  FIFOs of ``ebt_fifo_ram`` (each an ``ebt_ram_1r1w`` of 32 rows, one register-file tile per
  46 bits, the read data as the output word), sends the parser's decision into its FIFO at the
  window's last beat (only the segment values and fix sums travel down the later stages), and
  keeps what only the decision reads (the window record, the IPv4 IHL, length and
  identification, the TCP/UDP words) in three record queues instead of every stage's
  registers: 58,238 cells, 9,259 flops, 32 macros (15 more), 12,778 um2 (transmit offload
  page, "Size", with the steps and where the cells were). The source check answers
  (250 x 4) and the completion FIFO remain the largest flop FIFOs.

Units of Dual-100G Server alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-units SYN_CFG=dual`` (or ``make synth SYN_CFG=dual SYN_UNIT=<unit>`` for one)
synthesizes each unit as its own top with the Dual parameter set (``Cfg =
ebt_cfg_pkg::CFG_DUAL``, a per-port unit as port 0) from the same ``syn/config.mk`` and
``syn/ebt_nic.sdc`` (in unit mode every port of the unit has 20% of its clock's period as
input or output delay). Two figures per unit, both at the slow corner with ideal clocks: the
netlist as synthesized (OpenSTA; a net that drives hundreds of pins is still one unbuffered
net there, for example a write address shared by every RAM tile of a cache), and the same
netlist after ``repair_design -pre_placement`` with a fanout limit of 16 (OpenROAD, wire load
models, no placement), which builds the buffer trees the flow builds after placement; the
second figure is the one that says whether the logic depth fits the 2.0 ns period.

The column "state" says which design a row was measured on: "now" is this version's RTL of
the unit (the unit unchanged since its run), "earlier" an earlier state whose changes to the
unit are listed below the table; those rows are to be measured again.

========= ========= ========== ======= ====== ======= =========== ======= ====================
unit      WNS ps    WNS ps     cells   flops  macros  area um2    state   worst path after
          synth.    buffered                                              buffering
========= ========= ========== ======= ====== ======= =========== ======= ====================
regs      +1,106.8  +1,106.8     4,606    536       0        580  earlier register read mux
fm        +963.0    +874.6      60,351  8,482       1     11,022  now     MSI error arbiter to
                                                                          error event register
qm        +586.7    +586.7      56,805  8,601      27     32,593  earlier
dfetch    -11,484.0 +250.9      94,740 10,791     448    135,458  earlier state read to desc
                                                                          ready
txsched   +300.7    +168.2     214,523 19,639      14     29,339  now     charge's function
                                                                          through the deficit
                                                                          read and subtract to
                                                                          the deficits
txdma     -552.9    +271.9     275,856 43,002      72     56,447  now     reset-walked input
                                                                          through the read's
                                                                          drop and buffer take
                                                                          to ``w0_addr``
txoff     +375.3    +343.3     177,831 28,262      31     49,554  now     keep input through
                                                                          the beat's byte count
                                                                          and its adds to
                                                                          ``fb_nb``
rxparse   +513.9    +570.8      68,938 14,356      25     12,357  now     L4 stage s4 to s5:
                                                                          two extension header
                                                                          steps (``s4_ext`` to
                                                                          ``s5_ext``)
rxclass   -2,177.6  +204.1     260,893 33,048      98     56,671  earlier
rxbuf     -613.1    +129.7     201,989 26,391     180    229,970  now     admission release
                                                                          stage to its fit
                                                                          compares
rxdma     -848.5    +55.0      174,199 21,752      59     29,695  now     search stage 2
                                                                          (``s2_v_start``) to
                                                                          the last-queue
                                                                          pointers
cmpl      -477.7    +192.8     161,953 24,448      68     41,051  now     state RAM's read
                                                                          bank through its
                                                                          read multiplexer
                                                                          and the update to
                                                                          its write data
stats     +476.1    +450.9      81,510 10,222     149     49,188  now     TX error bank RAM to
                                                                          its s2 sum
axi       +817.3    +817.3      39,964  6,376       0      5,330  earlier
port      +534.4    +1,113.6    14,689  3,089      23      5,509  now     ready input from the
                                                                          parser to the RX
                                                                          FIFO's read enable
========= ========= ========== ======= ====== ======= =========== ======= ====================

The cmpl, rxparse, port, txoff and txdma rows are this version's RTL of those units (commit
4417462), each by ``nice -n 10 make synth SYN_CFG=dual SYN_UNIT=<unit> SYN_THREADS=1`` on
the shared host (load average 14 to 21 on 8 cores); all five meet 2.0 ns with the 100 ps
margin after buffering (TNS 0), cmpl and txdma only after it.

- cmpl, 44 minutes (Yosys 38.6 minutes, 29 of them in abc, a peak of 0.8 GB): -477.7 ps as
  synthesized (TNS -7,643.8 ps), +192.8 ps after buffering; 161,953 cells (180,464
  buffered), 24,448 flops, 68 macros, area 41,051.1 um2 (macros 19,171.4 um2). Both
  figures are on one path: the state RAM wrapper's registered read bank (``rd_bank_q``)
  through the read multiplexer of its 16 banks and the p1 state update into the write
  data of all 16 banks; as synthesized the select and the last two gates are unbuffered
  nets of 17 and 16 loads (80 fF each), after buffering 1.3 ns of the path is the select's
  buffer tree.
- rxparse, 8 minutes (a peak of 0.5 GB): +513.9 ps as synthesized (the ready input from the
  RX buffer into the data FIFO's count), +570.8 ps after buffering; 68,938 cells (77,053
  buffered), 14,356 flops, 25 macros, area 12,356.7 um2.
- port, 1.5 minutes: ``core_clk`` +534.4 ps as synthesized (the TX FIFO's binary write
  pointer into itself), +1,113.6 ps after buffering (the parser's ready input, 400 ps input
  delay, to the RX FIFO's read enable); ``port_clk0`` +1,434.9 and +1,838.3 ps; the worst
  core/port crossing (2,000 ps maximum delay) +1,434.9 ps as synthesized (into the RX
  writer's reset synchronizer) and +1,826.1 ps after buffering (a Gray write pointer into
  its synchronizer); 14,689 cells (15,825 buffered), 3,089 flops, 23 macros, area 5,508.9
  um2.
- txoff, 22 minutes (Yosys 17.7 minutes, 9.5 of them in abc, a peak of 1.4 GB): +375.3 ps
  as synthesized, +343.3 ps after buffering, both from the keep input (400 ps input delay)
  through the beat's byte count (``in_nb``) and the adds of the tag insert and the template
  merge into the registered byte count ``fb_nb`` of ``ebt_txoff_in``; the next after
  buffering (+411.4 ps) is the streaming parser's stage state (``bt_st``) into the source
  check state (``sc_st``);
  177,831 cells (198,332 buffered), 28,262 flops, 31 macros, area 49,553.7 um2 (macros
  25,085.9 um2).
- txdma, 27 minutes (Yosys 22.5 minutes, 16 of them in abc, a peak of 1.2 GB): -552.9 ps
  as synthesized (TNS -462,142.4 ps; port 1's drain read pointer into the reader's
  reorder-buffer free bitmap ``rob_free``), +271.9 ps after buffering (the reset-walked
  flags input, 400 ps input delay, selected by the read's function, through the read's
  drop and the buffer take into the read address ``w0_addr`` of ``ebt_txdma_rd``);
  275,856 cells (303,071 buffered), 43,002 flops, 72 macros, area 56,447.0 um2 (macros
  19,813.5 um2). Before this version's changes: -281.5 / +326.8 ps, 255,939 cells, 39,815
  flops, worst path after buffering the cutter state to the context RAM address.

Every row: ``make synth-units SYN_CFG=dual SYN_UNITS=<unit>`` (txsched: ``make synth
SYN_CFG=dual SYN_UNIT=txsched``, below). Before its earlier versions txsched was the exception: its
flattened mapping did not finish in two hours (six read ports over three 1,024-entry flop
tables, 172,000 multiplexers), and even with those tables in RAMs the figure
came from ``SYN_FLOW_ARGS="SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 ABC_AREA=1"``
(module-by-module mapping, the same clock and port delays), whose netlist the target's own
report cannot read (cells, flops and area from the flow's ``synth_stat.txt``); its two fix
attempts took it from -384.6 to -221.1 ps after buffering, and the remaining path ran from
the function table and the context credit count through the DWRR decision and the 64-way
range and last-queue multiplexers into stage A (scheduler page, "Timing and size"). The
third attempt registers the function table's flags and splits the decision from the
range stage (that path is now two cycles) and adds the large-send flag ring (4 more
``fakeregfile_128x64`` macros, 14 in all). Its flattened run with the flow's own
mapping, ``nice -n 10 make synth SYN_CFG=dual SYN_UNIT=txsched SYN_THREADS=2`` (the design
before: -195.7 / -221.1 ps, 236,965 cells, 19,600 flops, 10 macros, 30,500 um2, from the
module-by-module mapping): it finished, the unit's first flattened Dual figure: +172.1 ps as
synthesized (TNS 0), -21.4 ps after buffering (TNS -105.4 ps), 218,379 cells (234,802
buffered), 19,651 flops, 14 ``fakeregfile_128x64`` macros, area 30,122.9 um2 (macros 3,852.6
um2), in 1 hour 27 minutes wall clock with a Yosys peak of 1.3 GB (the host shared with
other builds and a layout run, load average 13 to 30 on 8 cores: the cell mapping had about
a third of a processor). The decision's path is gone from the worst paths; the five worst
after buffering (-21.4 to -21.0 ps) are stage A alone: the search record's start (``a_s``)
through the decode of the start and edge words, the 32:1 word reads of the grantable bitmap
and their masks, the candidate flags and the word priority encoders, then the compare of the
chosen word with the start and end words that gives its bit range (``a_lo``, ``a_hi``) into
``b_lo`` and ``b_hi``. Not met: 21.4 ps short of the period, 121.4 ps short of the 100 ps
margin. The next step, not built: take the bit range off the encoder's output, by
registering the chosen words' pass and the search's edge words and bits and computing the
range in stage B beside its word read, or by deriving "the first candidate is the start
(end) word" from the candidate flags beside the encoder (the first candidate of pass 1 is
the start word exactly when the start word is a candidate). The fourth attempt takes the
first way (scheduler page, "Queue search"): the range stage also computes the range's last queue,
the queue before the start and whether each pass is empty; stage A registers, beside each
candidate's word and pass, the search's four edge words and their bit masks, decoded from
the search record alone; stage B compares the candidate word with its pass's edge words
beside its word read and applies the masks (about 150 flops more per instance, the same
grants). Its Dual run, ``nice -n 10 make synth SYN_CFG=dual SYN_UNIT=txsched
SYN_THREADS=2``, was started on that version and was still in the flow's cell mapping
(abc) after 2 hours 18 minutes wall clock (abc itself had about 24 minutes of processor
time in 1 hour 50 minutes; load average 14 to 47 on 8 cores), when it was stopped: its best figure was then still -21.4 ps after buffering, on the path
the change takes apart; the Dual figure of that version was not measured. Compact with it, ``nice -n 10 make synth SYN_CFG=compact
SYN_UNIT=txsched SYN_THREADS=2``: +505.6 ps as synthesized, +401.5 ps after buffering (TNS
0), 19,621 cells (21,094 buffered), 2,074 flops, no macro, area 2,468.1 um2, worst path the
per-function work-count update as before (+514.9 ps on the design before this change).

This version of txsched (the fifth attempt) reduces the multiplexers of the flattened Dual
netlist, which the flow's cell mapping takes as one network (scheduler page, "Size of the
flattened netlist"): every per-queue bitmap and per-function array is written entry by entry
from one-hot decodes of the events' queues and functions, the availability's and the
configuration's work-count changes share one source, and the deficit flag refreshes take
the written deficits from registers. Yosys's generic synthesis of the Dual unit before cell
mapping goes from 189,866 cells (113,532 2:1 multiplexers, 19,584 flops) to 151,264 cells
(74,320 multiplexers, 19,627 flops); grants, counts and latency are unchanged (unit tests
txsched and txsched_compact, top-level tx_basic, tx_tso_mix, tx_tso_wait, tx_rate and
perf_tx on both configurations). Compact, ``nice -n 10 make synth SYN_CFG=compact
SYN_UNIT=txsched SYN_THREADS=2``: +678.8 ps as synthesized, +569.6 ps after buffering (TNS
0), 18,338 cells (19,712 buffered), 2,121 flops, no macro, area 2,331.1 um2, in 6 minutes;
worst path after buffering the visited function's register through the deficit read and
the quantum add into the deficits and the refresh register ``pq_d1``. Dual, ``nice -n 10
make synth SYN_CFG=dual SYN_UNIT=txsched SYN_THREADS=2`` (commit c8ad92b; the row): it
finished, +300.7 ps as synthesized (TNS 0), +168.2 ps after buffering (TNS 0), 214,523 cells
(230,561 buffered), 19,639 flops, 14 ``fakeregfile_128x64`` macros, area 29,338.9 um2
(macros 3,852.6 um2), in 1 hour 43 minutes wall clock: the slang front end 1.5 minutes,
Yosys's synthesis 1 hour 35 minutes (10.8 minutes to the cell mapping, abc from there, 30
minutes of processor time in all, a Yosys peak of 0.7 GB), the report and the fanout
buffering 6 minutes, on the shared host at a load of 16 to 42 on 8 cores. Dual txsched meets
2.0 ns with the 100 ps margin. The five worst paths after buffering (+168.2 to +168.3 ps)
and as synthesized (+300.7 ps) run from the registered charge's function (``chg_f``, in the
netlist one flop with the large-send unit's ``h_func``, both loaded with the charge) through
its buffered fanout, the 64:1 read of the charged function's deficit and the saturating
subtract into the deficits; stages A and B are not among them.

rxdma's writer (``ebt_rxdma_wr``, 757 lines of logic) is split into its frame issue
(``ebt_rxdma_wr_iss``, 138), the AW generation with the W channel (``ebt_rxdma_wr``, 567)
and its retirement with the AXI tag map (``ebt_rxdma_wr_ret``, 238), with no change of
behaviour (receive DMA writer page, "Files"). The row is its Dual run on this version
(``nice -n 10 make synth SYN_CFG=dual SYN_UNIT=rxdma SYN_THREADS=2``, after txsched's, 35
minutes with 31 minutes of Yosys and a peak of 1.0 GB; the design before, without the
reservation's tag bitmap: -605.6 / +73.9 ps, 153,691 cells): -848.5 ps as synthesized (TNS
-22,757.3 ps; the W channel's information FIFO read pointer into the row FIFO's count, an
unbuffered fanout), +55.0 ps after buffering (TNS 0), 174,199 cells (189,547 buffered),
21,752 flops, 59 macros, area 29,694.8 um2. It meets the period but is 45 ps short of the
100 ps margin, on the selection's search stage 2 (``ebt_rxdma_sel``, from ``s2_v_start`` to
the last-queue pointers and ``dr_left``), not in the writer; not fixed in this version. rxbuf went from -756.1 to -372.7 ps with the admission
decision split over its round and the status input registered; the five worst endpoints were
then in the enqueue engine (frame FIFO head, port arbitration, replica destination, queue
lookup, interlock, in one cycle). This version splits the enqueue engine over three stages
(RX buffer page, "Enqueue engine pipeline"): the port arbitration writes a two-entry frame
FIFO, the destination (replica function, default queue, bucket, error discard) is
registered, and the issue stage reads the queue's enable and makes the interlock compare
from registers; two cycles more from status to head event, the same one list operation per
cycle. The row is its run, ``nice -n 10 make synth SYN_CFG=dual SYN_UNIT=rxbuf
SYN_THREADS=2`` (the design before: -638.9 / -372.7 ps, 190,365 cells, 25,251 flops, area
228,521 um2, worst path from the frame FIFO's read pointer into the enqueue engine): -613.1
ps as synthesized (TNS -310,374.7 ps; the read engine's frame FIFO read pointer driving the
cell RAM's address, 64 loads before buffering), +87.6 ps after buffering (TNS 0), 202,514
cells (233,818 buffered), 25,915 flops, 180 macros, area 229,913.9 um2, in 25 minutes of
synthesis with a Yosys peak of 0.9 GB on the shared host. The enqueue engine is gone from
the five worst paths after buffering; they are the classification ready outputs (+87.6 ps
for port 0, from port 1's writer's replication flops ``rep_left`` through the requests of
both ports into ``rxclass_rxbuf_cls_ready[0]``, with the 400 ps output delay; +193.6 ps for
port 1) and the admission's release stage into its registered fit compares (+219.4 ps).
It meets the period; it is 12.4 ps short of the 100 ps margin, on the ready output path,
which the split did not touch. This version takes that ready from a flop: each port writer
takes the classification record through a register slice (RX buffer page, "Port writer"),
whose ready is its free skid entry, so the path from the admission responses of both ports
through the writer's take of the record ends at the slice inside the unit. The row is its
run, ``nice -n 10 make synth SYN_CFG=dual SYN_UNIT=rxbuf SYN_THREADS=2`` (commit with the
slice): -613.1 ps as synthesized (TNS -310,374.7 ps, the same unbuffered cell RAM address
path), +129.7 ps after buffering (TNS 0), 201,989 cells (232,785 buffered), 26,391 flops,
180 macros, area 229,969.7 um2, 1 hour 44 minutes of synthesis on the loaded host. The
ready outputs are gone from the five worst paths; they are the admission's release stage
(``rel_func_s0``) and the port 0 writer's replication flops (``rep_left``) into the
registered fit compares (``a_fit``, +129.7 to +224.97 ps) and a drop flag (+229.5 ps): it
meets the period with the 100 ps margin. rxdma failed by 221.0 ps after buffering (-666.6 as
synthesized; 141,812 cells) before each function's queue range and next search start were
kept in registers: the path ran from the function table input through the arbiter's grant
and the range multiplexers to the search start; with the registers it meets the period (the
row). txoff with the streaming parser, before this
version's changes (``nice -n 10 make synth SYN_CFG=dual SYN_UNIT=txoff SYN_THREADS=2``):
+410.0 / +314.8 ps, 148,370 cells, 26,781 flops, 16 macros; before the streaming parser,
+154.2 / +26.9 ps, 195,076 cells, 23,666 flops, worst path from the keep input through the
beat's byte count and the extra-beat test to the source check request output, which the
extra-beat test now takes from one keep bit (the transmit offload page, "Timing").

Earlier states: regs, qm, dfetch, rxclass and axi before the function-level reset sequence
and the large-send and receive-error changes. stats
(the row: this version, source FIFOs with register-file overflow and port counters with
registered segment carries, see "Size of Single-25G Compact") failed by 217.7 ps after
buffering with the scrub change and the carry select alone, on the drop pulse input to the
counters' enables; with the pulse registered it met by 18.4 ps, on the carry select's path
from the low half into the high half (+46.8 ps and 179,378 cells on an earlier state, before
the RAM mapping's area rule).
cmpl without its tag lookup stage gave -311.9 ps as synthesized and -158.2 ps after
buffering; its figures with that stage before this version's changes are in the text below.

Those first cmpl figures and the first stats figures were measured with ``make synth-units
SYN_CFG=dual SYN_UNITS="cmpl stats rxbuf txdma txoff txsched"`` on the design before the RAM
mapping's area rule, the receive parser's window change, the scheduler's timing changes, the
receive DMA writer's write slots, the function error counts and the RX buffer use registers;
txdma and txoff of that run had not finished when these figures were taken. The rxbuf row
(same run) fails by 756 ps after buffering: from the parser's status valid of port 0 (an
input, 20% of the period) through the admission decision of both ports (port 1 decided
against the counts plus port 0's charge, quota and pool compares per destination) into the
function's pool use count, about 60 cells in one cycle. The decision has to be split over
its two-cycle round (decide, then apply the charges, as the RX buffer page specifies) with
the compares registered; not yet done, and the use counts have since been widened to 16
bits, which lengthens the path.

Transmit scheduler on Single-25G Compact alone (``make synth SYN_CFG=compact
SYN_UNIT=txsched``): the first row with the scheduler's first timing changes, the second on
this version (count and table RAMs, one-hot claims, the decision and range stage split,
the function table's flags registered, the large-send flag ring):

========= ========= ========== ======= ====== ======= =========== =========================
unit      WNS ps    WNS ps     cells   flops  macros  area um2    worst path after
          synth.    buffered                                      buffering
========= ========= ========== ======= ====== ======= =========== =========================
txsched   +537.9    +383.5      16,170  1,397       0      1,984  work-count change to
(earlier)                                                         ``pk``/``pt``
txsched   +650.5    +514.9      20,550  2,083       0      2,586  work-count change
                                                                  (``d_f``) to ``pt``
========= ========= ========== ======= ====== ======= =========== =========================

The first cmpl figures are of the design before the combining stage's tag lookup moved one
stage ahead of w0 (the skid FIFO's read pointer, its read multiplexer, the key compared with
all 64 line tags, the hit line and the bank RAMs' write address in one cycle). With the
lookup stage and before this version's 128 outstanding writes, vector clear walk, drain end
and reset flags (the row is this version), ``make synth SYN_CFG=dual SYN_UNIT=cmpl`` gave
+106.4 ps as synthesized (TNS 0), 122,688 cells, 19,885 flops, 68 macros, area 36,115 um2,
the worst path the state pipeline's reset-clear flag to the state RAM's write address (an
unbuffered fanout); after fanout buffering +272.7 ps (TNS 0), the worst path from the
register request input to the MSI vector RAM's chip enable. On Compact, ``make synth
SYN_CFG=compact SYN_UNIT=cmpl`` with the lookup stage gives +714.7 ps as synthesized and
+629.2 ps after fanout buffering (TNS 0), 64,943 cells (71,135 buffered), 12,787 flops, 4
macros, area 9,545 um2; its worst path is in the MSI engine (the wait FIFO's read pointer to
the vector RAM's chip enable), not in the combining stage.

rxdma after buffering: +37.4 ps with the earlier buffering step (``repair_design`` without
``-pre_placement``); the pre-placement figure was not finished. Earlier Dual runs of txsched
(``make synth SYN_CFG=dual SYN_UNIT=txsched``) that did not finish: the design before its
timing changes (still in cell mapping after 80 minutes) and with them (after 1 hour 55
minutes), before the tables moved into RAMs. The
transmit scheduler alone on Compact gave +280.5 ps (15,360 cells, 1,253 flops) before its
timing changes and the figures of the table above with them.

dfetch's 448 macros are its descriptor caches (1,024 queues x 16 descriptors each way) in
128 x 64 register-file tiles. By the LEF sizes that tile is the densest macro of the kit
(8.36 x 33.6 um for 8,192 bits, 34 um2 per Kbit); every single-port macro takes about 44
um2 per Kbit (``fakeram7_256x256`` 33.25 x 84 um for 65,536 bits), and only with the 2 um
halo on every side does the largest one come out ahead (51 against 58 um2 per Kbit). A
single-port cache would therefore save little area; it would cut the number of macros to
place (about 48 instead of 448), but the single-port macros have no write mask, so a
beat that fills only some descriptors of a 256-bit row needs a read-merge-write slot in a
fixed schedule. This stays a size issue.

RAMs added with large sends and the source address check, not yet in the macro tables of
this page (their mapping follows the same wrappers): txdma's send descriptors per port
(``ebt_ram_1r1w``, 80 bits x 512 rows on Dual, 32 on Compact), txoff's header templates per
port (``ebt_ram_1r1w``, 512 bits x 64 rows on Dual, 128 x 16 on Compact) and the SAV table
(``ebt_ram_1r1w``, 250 bits x 64 rows, one copy per port and one for register reads on Dual).

Units of Single-25G Compact alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-units SYN_CFG=compact``. The txsched, txdma, txoff and rxbuf rows are this
version's RTL of those units (txsched with its count and table RAMs, the decision and
range stage split and the large-send flag ring, by ``make synth SYN_CFG=compact
SYN_UNIT=txsched``; txdma after the split
of its job unit, rxbuf with the admission split); the others were measured on the same
earlier state as the cmpl and stats rows above (before the RAM mapping's area rule and the
other changes listed there). Both figures at the slow
corner, ideal clocks, as for Dual; every unit meets the 2.0 ns core clock, and port meets the
3.2 ns port clock.

========= ========= ========== ======= ====== ======= ===========
unit      WNS ps    WNS ps     cells   flops  macros  area um2
          synth.    buffered
========= ========= ========== ======= ====== ======= ===========
regs      +1,083.0  +1,042.1     4,521    512       0        568
fm        +1,035.8  +959.4      22,670  4,782       0      3,500
qm        +688.9    +596.5      43,525  7,801       5      6,432
dfetch    +563.3    +383.9      84,154 14,886       2     12,018
txsched   +650.5    +514.9      20,550  2,083       0      2,586
txdma     +780.0    +653.8      45,802  8,139      10      8,692
txoff     +333.8    +282.3     152,217 15,801      11     21,095
rxparse   +854.2    +756.9      67,236 14,592      13     11,126
rxclass   +852.7    +817.7      57,902  8,310       0      8,132
rxbuf     +591.9    +580.2      23,263  4,203      16     12,064
rxdma     +583.2    +611.7      44,044  8,371       0      6,148
cmpl      +625.9    +585.9      64,357 12,554       4      9,430
stats     +297.4    +233.3      77,117 13,973       0     10,771
axi       +901.2    +872.0      11,590  1,968       0      1,579
port      +662.3    +1,100.0    15,011  2,797       3      2,887
========= ========= ========== ======= ====== ======= ===========

Compact, whole block
~~~~~~~~~~~~~~~~~~~~

``nice -n 10 make synth SYN_CFG=compact SYN_THREADS=2`` on this version's RTL (commit
f087532: the AR, AW and W fields, the AXI4-Lite read data and the MAC TX data and keep held
at zero while their valid is low; everything else as the run below it), one run of the
target, synthesis and both reports:

=============================== =================================================================
cells                           505,937 as synthesized (89,710 flops: 6,335 with asynchronous
                                reset, 83,375 without; 128 macros); 558,254 after fanout
                                buffering (52,317 buffers)
macros                          9 fakeram7_128x64, 2 fakeram7_256x256, 4 fakeram7_64x25,
                                5 fakeram_32x46, 2 fakeram_64x20, 24 fakeregfile_128x64,
                                75 fakeregfile_32x46, 7 fakeregfile_64x64
area                            94,755 um2 as synthesized, 99,241 um2 after buffering (macros
                                23,676 um2)
worst setup slack ``core_clk``  +308.9 ps as synthesized (TNS 0), in the descriptor fetcher's
                                engine (``u_dfetch.u_engine.qry_qx`` to ``is_n_s2``); +162.5 ps
                                after fanout buffering (TNS 0), from the statistics unit's TX
                                port source accumulator key (``u_stats.u_txp``, ``acc_key``) to
                                ``u_stats.lost_count[31]``; the next ones +182.1 (the same
                                counter's bit 30), +195.6 (the dfetch path) and +201.0 ps
                                (txsched's token count, ``u_txsched.u_func.tokens``)
worst setup slack ``port_clk0`` +1,908.2 ps as synthesized, +1,875.2 ps after buffering
worst crossing path             +1,832.3 ps after buffering: ``u_tx_fifo`` read pointer into
                                its synchronizer
run time, memory                1 h 40 min for the target (Yosys 1 h 20 min, of it about
                                45 min in ABC, peak 1.7 GB; the flow's synth step 1.7 min;
                                the two reports about 19 min), on the shared host at a load
                                of 30 to 40 on 8 cores
=============================== =================================================================

The whole block meets the 2.0 ns core clock before placement, also after fanout buffering
(the run below failed by 259.9 ps there, on the statistics unit's port drop counter, since
split into segments). These are figures before placement (ideal clocks, no wires): the
+162.5 ps path is not a layout result, and the whole block is not laid out (it is past the
40,000-cell limit, see Layout). This netlist is the one of the gate-level checks below.

The run before (commit 7989e9e, whose flow settings add ``fakeram_64x20`` to the Compact
macro list: the RAM mapping now puts two wrappers into that macro, and without it synthesis
stopped on an unknown module), then ``make synth-report SYN_CFG=compact`` on its netlist
(the report of the first call was stopped for memory on the shared host and run again
alone):

=============================== =================================================================
cells                           529,053 (94,969 flops: 6,166 with asynchronous reset, 88,803
                                without; 90 macros), as synthesized
macros                          9 fakeram7_128x64, 2 fakeram7_256x256, 4 fakeram7_64x25,
                                5 fakeram_32x46, 2 fakeram_64x20, 24 fakeregfile_128x64,
                                42 fakeregfile_32x46, 2 fakeregfile_64x64
area                            94,120 um2 (macros 19,809 um2)
worst setup slack ``core_clk``  +0.3 ps as synthesized (TNS 0), from the statistics unit's
                                registered port drop pulse (``drop_s0``) to the top bit of its
                                64-bit port drop counter ``port_drops``; -259.9 ps after
                                fanout buffering (TNS -1,314.6 ps), from the counter's bit 0
                                to its bits 59 to 63 (the increment's carry chain)
worst setup slack ``port_clk0`` +2,022.7 ps as synthesized, +1,980.1 ps after buffering
worst crossing path             +1,828.6 ps: ``u_tx_fifo`` read pointer into its synchronizer
run time, memory                1 h 17 min for the flow's synthesis step (Yosys 1 h 12 min, of
                                it 15 min in ABC, on a host with a load of about 40 on 8
                                cores), peak 1.7 GB; the two reports 10 min, peak 2.6 GB
=============================== =================================================================

That run replaced the one on the design before it (595,574 cells, 82 macros, -253.9 ps
after buffering on the same counter, incremented then in one chain). The counter's carry
select left the path failing by about as much: that design missed the 2.0 ns core clock
after fanout buffering, its five worst endpoints all in this counter (the TNS, -1,314.6 ps
against -1,055.3 ps for those five, held further violating endpoints that were not listed).

The older runs: measured on Single-25G Compact with ``make synth`` (flow synthesis step, OpenSTA 3.1 at the
slow corner, ideal clocks and no wire load before placement). The first table is the run
after the port FIFOs moved to ``ebt_ram_1r1w_2c``; everything after it (the failed memory
check, the run with the limit raised, the worst paths and the flops by unit) predates that
change: the RX FIFO was then a flop register file, and those figures include its 18,816 flops.

With the port RX FIFO in ``ebt_ram_1r1w_2c``, the flow's memory check passes at the 4,096-bit
limit ("Status: OK", 162 inferred memories, none over the limit), run through the flow's
synthesis step with ``syn/config.mk`` also leaving out ``rtl/common/ebt_ram_1r1w_2c.sv`` (its
mapping comes from ``syn/ram_asap7.f``). That run, without raising any limit (two threads,
about 20 minutes of synthesis; OpenSTA with ``syn/report_synth.tcl``):

=============================== =================================================================
cells                           677,249 (112,745 flops, 55 macros)
area                            107,617 um2
macros                          8 fakeram7_128x64, 2 fakeram7_256x256, 4 fakeram7_64x25,
                                20 fakeregfile_128x64, 21 fakeregfile_32x46 (as the table above)
worst setup slack ``core_clk``  +60.5 ps (TNS 0), the same ``port_drops`` path as below
worst setup slack ``port_clk0`` +2,013.7 ps (RX FIFO free count to ``wr_bin``)
worst crossing path             +1,835.7 ps: ``u_tx_fifo`` read pointer into its synchronizer
constraint check                no port without delay, no unclocked or unconstrained endpoint
=============================== =================================================================

The RX FIFO storage no longer has a timed crossing path (it is inside the register files,
see RAM mapping). The working tree then held other edits besides the FIFO change, so the
difference to the figures below is not the FIFO's alone. Before that change, ``make synth``
(``SYN_CFG = compact``) stopped in the flow's memory check, before mapping ("Largest single
memory instance: 18816 bits", "Status: FAIL"; the closing message of the flow names the
limit, 4,096, in place of the size):

- ``g_port[0].u_port.u_rx_fifo``: the storage of ``ebt_async_fifo`` (``fifo_mem``,
  ``rtl/common/ebt_async_fifo.sv``) is a flop register file of 128 entries of 147 bits,
  18,816 bits, over the 4,096-bit limit. ``rtl/port/ebt_port.sv`` sizes it
  (``RxDepthLog2 = $clog2(MaxFrameBeats + 32)`` = 7, ``RxW = DataW + KeepW + 1``). It is the
  only array over 4,096 bits outside the RAM wrappers in Compact. The kit's register files
  have separate read and write clocks, so a two-clock RAM wrapper (three
  ``fakeregfile_128x64``) could hold it; that is a change of the common cell and the port
  unit, not of the flow.

To measure the rest, the same target was run with the limit raised for this one array only
(the flow then keeps it in flops):
``make synth SYN_FLOW_ARGS="SYNTH_MEMORY_MAX_BITS=18816"``. Results (slow corner WC, setup):

=============================== =================================================================
cells                           779,638 (131,128 flops, 52 macros)
area                            120,586 um2, of which macros 14,933 um2 and flops 47,872 um2
macros                          8 fakeram7_128x64, 2 fakeram7_256x256, 4 fakeram7_64x25,
                                17 fakeregfile_128x64, 21 fakeregfile_32x46 (as the table above)
worst setup slack ``core_clk``  +35.3 ps (no negative slack, TNS 0)
worst setup slack ``port_clk0`` +1,829.5 ps
worst crossing path             +1,298.9 ps: ``u_rx_fifo`` storage to ``u_rxparse`` (1,966 ps
                                allowed, 667 ps used)
constraint check                no port without delay, no unclocked or unconstrained endpoint
run time                        18 minutes of synthesis (one thread), 4 of OpenSTA
=============================== =================================================================

Five worst setup paths (all ``core_clk``):

====== ============================================== =============================================
slack  startpoint                                     endpoint
====== ============================================== =============================================
35.3   ``g_port[0].u_port.u_drop_cnt.u_sync.sync_q``  ``u_stats.port_drops[63]``
44.4   same                                           ``u_stats.port_drops[62]``
85.0   same                                           ``u_stats.port_drops[61]``
94.1   same                                           ``u_stats.port_drops[60]``
133.8  same                                           ``u_stats.port_drops[59]``
====== ============================================== =============================================

The worst path runs through one cycle: the synchronized Gray count of ``ebt_port_drop_cnt``
is converted to binary (a chain of XNOR gates), compared with the count already seen, and
the result enables the 64-bit increment of ``port_drops`` in ``ebt_stats`` (a carry chain of
20 OR gates); 1,930 ps of 1,966. These figures are before placement: ideal clocks, no wires,
unbuffered resets (recovery and removal not checked); placement adds wire delay, so this
path will fail. An earlier run of the same target on the design without the statistics
unit gave 703,550 cells and +610.5 ps, worst path in the TX parser of ``u_txoff``.

Flops by unit (the instance name's first level): port 21,291 (18,816 of them the RX FIFO),
rxparse 14,264, stats 13,491, dfetch 13,416, cmpl 11,526, txoff 10,596, rxdma 8,840,
rxclass 8,304, rxbuf 8,064, qm 7,646, txdma 6,558, fm 4,729, txsched 1,095, axi 822,
regs 472. Flop arrays of 4,096 bits or less (wrappers kept in flops and flop FIFOs) hold
86,730 of the 131,128 flops; with their read multiplexers they are most of the cells.

At 779,638 cells the Compact configuration is far past the 40,000 cells up to which the
whole block goes through layout, so ``make pnr`` runs unit by unit (Layout, below).

Layout
------

The requirements ("Verification and sign-off") take the smallest shipped configuration
through the stock flow whole or, past 40,000 cells, unit by unit from one configuration and
SDC. Single-25G Compact synthesizes whole to about 677,000 cells (Compact, whole block,
above), so ``make pnr`` lays it out unit by unit:

``make pnr SYN_CFG=compact [PNR_UNITS="regs axi"] [SYN_THREADS=2]``

- ``PNR_UNITS`` (default: every unit of ``SYN_UNITS``) are run one after the other, each in
  the ``SYN_UNIT`` mode of ``syn/config.mk``: the unit is the top, with the configuration's
  parameter set, the same settings and the same ``syn/ebt_nic.sdc`` (its unit branch: every
  data port has an input or output delay of 20% of its clock's period, MAC-side ports of the
  port unit on the port clock). The port unit is taken once, as port 0. Each unit runs in
  ``$(BUILD)/syn/compact_<unit>``, its log in ``$(BUILD)/syn/pnr_compact_<unit>.log``.
- Per unit the target runs the flow to ``finish`` (synthesis, floorplan, macro placement,
  placement, clock tree, global and detailed route, fill, final report with OpenRCX
  extraction), then ``syn/pnr_check.tcl`` through the flow's own ``run`` target (OpenROAD
  with the flow's environment, log ``7_pnr_check.log`` in the unit's log folder).
- The check reads ``6_final.odb``, ``6_final.sdc`` and the extracted ``6_final.spef`` with the
  Liberty files of both corners and propagated clocks, and fails the unit unless:

  - every signal net of two or more pins has a wire (no unrouted net), and OpenROAD's
    ``design_is_routed`` agrees;
  - the detailed router's final DRC report (``5_route_drc.rpt``) holds no violation and the
    router's log gives the same count (zero) after its last iteration;
  - ``check_setup`` finds no port without an input or output delay, no unclocked register,
    no unconstrained endpoint and no combinational loop;
  - setup WNS >= 0 at the slow corner (WC) and hold WNS >= 0 at the fast corner (BC) for
    ``core_clk`` (2.0 ns) and, in the port unit, ``port_clk0`` (3.2 ns), and over all path
    groups (the crossings' maximum delays included, and the recovery and removal checks of
    the reset trees that the constraints time: "Timing constraints", above).

  A missing file, clock or count fails the unit as well. The target fails when any unit
  fails, after the others have run.
- The summary, one row per unit, is ``$(BUILD)/syn/pnr_compact.txt``: cells and macros
  (without fill, tap and other physical-only cells), cell area, die area, utilisation of the
  core, setup WNS at WC and hold WNS at BC per clock (ps), DRC count, unrouted nets, result,
  run time in minutes.

Layout settings (``syn/config.mk``; the clock periods and the SDC are those of synthesis, no
exception was added for layout):

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - setting
     - reason
   * - ``CORE_UTILIZATION = 35``
     - core area from the cell area: room for the buffers and resizing of timing and hold
       repair and for routing on M2 to M7 (the kit routes no signal on M1); not tuned, kept
       while the global route shows no overflow (regs: 13.7% of the routing resource used,
       no overflow on any layer)
   * - ``PLACE_DENSITY = 0.55``
     - global placement's target density, above the core utilisation (which the placer
       requires) with room for the cells repair adds, below the platform's 0.60; not tuned
   * - ``MACRO_PLACE_HALO = 2 2``
     - 2 um keep-out around each macro for its pin escape and power straps (the halo the RAM
       mapping's area cost counts)
   * - ``HOLD_SLACK_MARGIN``, ``SETUP_SLACK_MARGIN``, ``TNS_END_PERCENT``,
       ``SKIP_INCREMENTAL_REPAIR``, ``SKIP_CTS_REPAIR_TIMING``
     - left at the flow's defaults: repair to zero slack at every corner (the logs show
       ``repair_timing -setup_margin 0 -hold_margin 0 -repair_tns 100`` after the clock tree
       and after global route), every violating endpoint repaired, incremental repair after
       global route on
   * - pin placement
     - the flow's ``place_pins`` on M4 and M5 around the unit's boundary (a unit alone has no
       neighbours to place its pins towards)

In the unit branch of ``syn/ebt_nic.sdc`` every reset input carries an input delay of its
domain, so that every port of a unit has a delay (``check_setup -no_input_delay`` flagged
``core_rst_n`` of regs otherwise); ``core_rst_n`` is then timed against ``core_clk`` and only
the port unit's reset paths into its synchronizers are false paths (Timing constraints,
above).

Layout results, Single-25G Compact
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every layout of this section but the last (port on ``6fa2000``, at the end) was made with
earlier constraints than those of "Timing constraints" above: every reset input of a unit was
a false path, so no recovery or removal check of a unit's ``core_rst_n`` tree was timed in
them, and the port unit's core-to-port crossings were bounded by 3,200 ps, not 2,000.

regs, laid out with the flow to ``finish`` on this version's RTL with two threads
(``make pnr SYN_CFG=compact`` with ``SYN_UNIT=regs SYN_THREADS=2``, in the form the target
had before the check was added, that is the flow's ``finish`` alone), then
``syn/pnr_check.tcl`` through the flow's ``run`` target on the result. That layout was made
with the SDC before the reset ports got their input delay: the check failed it on that
alone (``check_setup``: "1 input port missing set_input_delay: core_rst_n"; every other
check passed). The same check on the same layout with that one input delay added to a copy
of its final SDC passed; the figures are those of both runs (the delay of a false-path
reset input changes no slack). The unit has not been laid out again with the corrected SDC,
so ``make pnr`` on regs is not yet a pass.

================================ ============================================================
cells                            4,891 (no macro; fill and tap cells left out), 602.2 um2
die, core                        1,794.7 um2 (42.4 um square), core 1,622.8 um2
utilisation of the core          37.1% (the flow's own report, tap cells counted: 38%)
boundary pins                    856 (the global router's terminal count)
global route                     13.7% of the routing resource used, no overflow on any layer
detailed route                   violations after each iteration 1,404, 290, 224, 4, 0;
                                 0 in the final DRC report; 0 unrouted nets
setup WNS at WC, ``core_clk``    +920.1 ps (TNS 0): input ``sav_regs_rsp_valid`` to a read
                                 data register
hold WNS at BC, ``core_clk``     +37.7 ps (TNS 0): a flop's own feedback path
run time                         61 minutes (50 of them the detailed route), peak memory
                                 2.3 GB, on a shared machine with a load of about 20
================================ ============================================================

Units laid out with the corrected SDC (``make pnr SYN_CFG=compact PNR_UNITS="..."
SYN_THREADS=2``, the target as it is now, flow to ``finish`` and ``syn/pnr_check.tcl``; a
machine shared with other builds, load 9 to 30 on 8 cores). Each row names the commit its RTL
was taken from; WNS in ps, areas in um2, run time in minutes of wall clock:

====== ======= ====== ====== ======== ======== ====== ======== ======= === ======== ===
unit   commit  cells  macros cell um2 die um2  util % setup WC hold BC DRC unrouted min
====== ======= ====== ====== ======== ======== ====== ======== ======= === ======== ===
regs   560653f 4,805  0      594.0    1,782.1  37.0   +772.8   +37.1   0   0        44
fm     e62def8 5,613  1      1,084.3  3,142.7  37.4   +1,033.5 +24.3   0   0        126
qm     e62def8 26,534 10     4,563.6  13,075.0 36.3   +74.2    +37.5   0   0        135
axi    cc59adf 12,002 0      1,633.3  4,639.5  37.5   +903.3   +45.5   0   0        59
port   a339f8f 15,784 3      3,091.3  8,889.3  36.4   +691.0   +14.6   0   0        45
dfetch 2fd726a 24,581 8      4,833.0  13,908.0 36.0   +133.8   +10.6   0   0        204
====== ======= ====== ====== ======== ======== ====== ======== ======= === ======== ===

port laid out on ``6fa2000`` with the current constraints (``make pnr SYN_CFG=compact
PNR_UNITS=port SYN_THREADS=2`` at the lowest priority beside a CI run on the same host; its
reset crossings through synchronizers, ``core_rst_n`` timed against ``core_clk`` with the
recovery and removal checks of its tree, crossings bounded by 2,000 ps): the check passes,
15,953 cells, 3 macros, 3,107.8 um2 of cells, die 8,972.6 um2, utilisation 36.2%, setup at the
slow corner +637.7 ps on ``core_clk`` and +1,632.9 ps on ``port_clk0``, hold at the fast corner
+12.4 ps and +28.4 ps, 0 DRC violations, 0 unrouted nets, 87 minutes. It is the first unit
laid out with the current constraints; the port row of the table above is its earlier
layout.

All six pass the check (every net routed, no router DRC violation, setup at the slow and
hold at the fast corner met on ``core_clk``, every port with a delay); port also meets its
3.2 ns port clock: setup +1,971.3 ps at the slow corner, hold +24.2 ps at the fast corner. The regs figures above
this table are of the earlier layout with the SDC before the reset input delay. fm's first run
stopped in the flow's stream merge (the macros' abstracts had no layout and the setting that
allows that named two patterns, matching none: ``GDS_ALLOW_EMPTY`` is one regular expression,
now ``(fakeram|fakeregfile).*``); the flow was resumed from there for that first layout.
fm and qm were laid out on this version's RTL (rows above; 126 and 135 minutes of wall clock,
one after the other, on a host with a load of 15 to 50 on 8 cores and its memory full, the
detailed route most of it; qm's setup slack at the slow corner, +74.2 ps, is the thinnest of
the units laid out).
dfetch was laid out on ``2fd726a`` (204 minutes of wall clock on a host with a load of 20 to
45 on 8 cores, memory full and swap in use; the detailed route took most of it, its peak
about 8 GB); its setup slack at the slow corner, +133.8 ps, and hold slack at the fast corner,
+10.6 ps, are met with the least hold margin of the units laid out.
regs was laid out again on ``560653f`` (its output fields held at zero while their valid is
low; 44 minutes on the loaded host, the detailed route needing six iterations to clear its
last 4 violations); its earlier layout on ``a339f8f`` gave 5,019 cells, +845.2 ps and
+38.1 ps. State of the RTL since: the own files of regs, qm and dfetch are unchanged since
their commits (the
shared packages gained types and constants they do not use, and the common cells a RAM-only
FIFO they do not instantiate); fm gained one flop per function and an output (the level at
the end of a reset's queue walk, function manager page) after its commit, and is to be laid
out again; those of port and axi are unchanged up to commit f087532, which holds their
output fields at zero while their valid is low (an AND gate per output bit, Gate-level checks
below), so these two are to be laid out again on that commit or later (port's layout on
``560653f`` was started and stopped unfinished in its detailed route, for want of time).

Not laid out: txsched, txdma, txoff, rxparse, rxclass, rxbuf, rxdma, cmpl,
stats. Compact is not yet through ``make pnr``.

Gate-level checks
-----------------

The requirements ("Verification and sign-off") ask that the synthesized netlist of the
layout configuration pass one top-level test and, started from X in Icarus, leave reset with
every control output known. ``make gates`` (``syn/Makefile.inc``, ``dv/gates/run_gates.sh``;
not part of CI) runs both on Single-25G Compact:

- Top-level test: the testbench of ``dv/tb`` built by Verilator with the whole-block
  netlist of ``make synth SYN_CFG=compact`` (``1_2_yosys.v`` in the synthesis results
  folder) in place of the RTL of ``ebt_nic``: ``dv/gates/ebt_nic.sv`` has the RTL top
  level's parameters and ports and instantiates the netlist, whose module the target copies
  under the name ``ebt_nic_gl``; ``dv/gates/tb_gates.f`` lists only the packages the
  testbench imports, the RAM macro models and the testbench. The RTL's checker binds cannot
  attach to a flat netlist and are not read; the testbench's protocol checkers on the block's
  ports stay. The testbench's probes of the top level's internal channels (used by
  rss_commit only) are left out with ``EBT_GATE_LEVEL``, and a test that turns them on
  stops. The test (``GATES_TEST``, default tx_basic, Compact, seed 1, random initial state
  as in ``make test``) is checked against the reference model as the RTL run is, and the
  frames captured on the TX port are rechecked with scapy. With ``GATES_UNITS`` the same
  test runs on the RTL top level with the named units' netlists (``make synth
  SYN_CFG=compact SYN_UNIT=<unit>``) in place of their RTL; the rest is RTL and no checker
  bind is read. The flat netlist turns the RTL's unpacked array ports into vectors, so each
  unit netlist (its module renamed ``ebt_<unit>_gl``) sits in a shell ``ebt_<unit>``
  generated by ``dv/gates/gen_unit_gates.py shell`` from the RTL module's header (copied:
  parameters and ports) and the netlist's port list: each array port is packed into, or
  unpacked from, the netlist's vector as the slang front end flattens it, like a packed
  array: element ``[0]`` (``[0][0]``) in the highest bits, the last index varying fastest
  (seen on a small module with two-dimensional arrays of structs, and on the axi unit's
  netlist in Icarus: with function ``k``'s stream ID set to ``1000 + k`` in its slot, an AR
  of function 1 left with AxUSER ``1001`` only in this order); a width that differs stops
  the build.
- Reset from X: ``dv/gates/tb_gates_x.sv`` in Icarus Verilog with the whole-block netlist.
  No flop, latch or RAM word has an initial value; clocks run from the start (core 2.0 ns,
  port 3.2 ns); both resets are asserted at 0.5 ns for 20 core cycles and released
  together; every other input is idle and known (valids 0, readies 1, data 0). For 200 core
  cycles after the release every output of the block (the 32 AXI4 and AXI4-Lite outputs at
  each falling core clock edge, the 5 MAC TX outputs at each falling port clock edge;
  valids, readies, last, IDs, addresses, lengths, sizes, bursts, cache, protection, user,
  responses, strobes, keeps and data) must have every bit 0 or 1. The list is printed; an
  unknown output, a compile error or a port width mismatch fails.
- Reset from X of unit netlists: with ``GATES_UNITS``, ``make gates GATES_CHECKS=xcheck``
  starts each named unit's netlist (``make synth SYN_CFG=compact SYN_UNIT=<unit>``) alone
  from X in Icarus instead of the whole block. ``dv/gates/gen_unit_gates.py xtb`` writes its
  testbench from the netlist's port list (in the build folder): the clocks and resets as in
  the whole-block check; the unit's inputs that are block inputs driven as the whole-block
  check drives them (valids 0, readies 1, the rest 0); of its inputs from other units, valids
  0 and readies 1, every other bit left X (as an unreset datapath register of the driving
  unit would be). For 200 core cycles after the release the block outputs among the unit's
  outputs (``m_axi_*``, ``s_axil_*``, ``mac_tx_*``) and the unit's valid and ready outputs
  must be known; its other outputs (data to other units) are listed as known or unknown,
  for information. It takes seconds per unit, so a change can be checked before the
  whole-block synthesis.

The port unit's netlist of its layout on ``6fa2000`` (its reset crossings through
synchronizers) alone from X (``make gates GATES_CHECKS=xcheck GATES_UNITS=port``, Icarus on the
kit's cell models): pass, its 7 checked outputs known from the first sample after the reset
release over 2,037 samples; the four listed information outputs toward rxparse (data, keep,
last, err) unknown while their valid is low, as the check allows. The other unit netlists and
the whole-block netlist were not checked again on this version.

Cell models: the kit's RVT standard-cell models (``platforms/asap7/verilog/stdcell`` under
``FLOW_HOME``: AO, OA, INVBUF, SIMPLE and SEQ, TT, and ``empty.v``), read where the flow
keeps them, and the project's RAM macro models (``syn/ram_asap7_models.f``; the kit's macro
files state no behaviour the mapping can rely on, see RAM mapping).
Verilator 5.052 compiles the kit's files as they are, the sequential cells' UDP tables
included, and ignores their specify blocks; Icarus 13 compiles them with a warning for each
edge-sensitive ``ifnone`` path of the SEQ file ("sorry: ... not supported"; the timing
paths are not used). No wrapper or define was needed. The kit's flop models start unknown in
Icarus; in Verilator every flop starts from a seeded random value.

Results on the RTL before the information outputs were held at zero (commit 7989e9e; the
whole-block netlist of that commit's "Compact, whole block" run, and the port unit's netlist from ``make synth SYN_CFG=compact SYN_UNIT=port``
on the same RTL: 15,395 cells, 2,946 flops, 3 ``fakeregfile_128x64`` macros, +1,112.1 ps on
``core_clk`` and +2,187.3 ps on ``port_clk0`` after fanout buffering). The test ran through
``dv/gates/run_gates.sh`` with the arguments of ``make gates GATES_CHECKS=test
GATES_UNITS=port``, the X check through ``make gates GATES_CHECKS=xcheck`` (and twice
through the script before), on the shared host at a load of 20 to 40 on 8 cores:

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - check
     - result
     - time
   * - tx_basic, Compact, seed 1, RTL top level with the port unit's netlist
     - pass: 153 TX frames and 154 TX completions against the model, 0 errors, 73 counters
       compared, 154 MSIs checked; the scapy recheck of the 153 captured frames passes
     - build 49 min (three jobs), run 68 s (45 us simulated)
   * - rx_basic, Compact, seed 1, the same build (its binary run by hand with the plusargs
       of ``make gates``)
     - pass: 171 RX completions against the model, 0 errors, 73 counters compared, 122 MSIs
       checked
     - run 17 s (40 us simulated)
   * - tx_basic, Compact, seed 1, whole-block netlist
     - not run: the Verilator build of 529,053 cells did not fit the time and memory left
       (see below)
     - 
   * - reset from X, whole-block netlist (Icarus 13)
     - fail: all 11 handshake outputs (every valid and ready) are known from the first
       sample after the release on, and so are the responses, sizes, bursts, cache and
       protection fields, the TX last and user bits; 14 information outputs are unknown
       while their valid is low, from the first sample on: ``m_axi_awid``, ``awaddr``, ``awlen``,
       ``awuser``, ``wdata``, ``wstrb``, ``wlast``, ``arid``, ``araddr``, ``arlen``,
       ``aruser``, ``s_axil_rdata`` (its low 8 bits), ``mac_tx_tdata`` and ``tkeep``
     - compile 108 to 511 s (peak about 5 GB), run 141 to 255 s, over the three runs

Traced since: each of the 14 is driven, with no logic between, by a datapath register
without a reset: the output registers of the AXI unit's AR, AW and W register slices (ID,
address, length, AxUSER; data, strobes, WLAST), the register unit's read-ring data words
through the head multiplexer (``s_axil_rdata``; the low 8 bits in the whole block, all 32 in
the unit's netlist alone with its targets' answers X), and the port unit's MAC TX data and
keep register. No other unit drives a block output. The coding standard resets control state
and leaves datapath registers without reset, and the AXI protocol leaves these fields
undefined while their valid is low, but the requirement counts every output. Each field now
leaves the block through an AND with its valid, a reset flop (integration page, "Outputs
after reset"), at the cost of one AND gate per bit (AND2x2, 0.087 um2, the same area as
giving those flops an asynchronous reset, DFFASRHQNx1 against DFFHQNx1); the data registers
keep no reset, and no RAM content is reset.

Results on the RTL with the fields held at zero (commit f087532; the gate-level scripts of
commit 3018e24):

- Reset from X, whole-block netlist (the run of "Compact, whole block" above, 505,937
  cells; ``make gates GATES_CHECKS=xcheck``, Icarus 13): pass. All 37 outputs of the block,
  the 11 valid and ready outputs and the 26 others (IDs, addresses, lengths, user fields,
  write data, strobes, WLAST, AXI4-Lite responses and read data, MAC TX data, keep, last and
  user), are known in every bit at every sample (7,062 samples) from the first one after
  the release over 200 core cycles. Compile 277 s, run 258 s, on the shared host at a load
  of about 35 with its memory full.
- Units alone (``nice -n 10 make synth SYN_CFG=compact SYN_UNIT=<unit> SYN_THREADS=2``, then
  ``make gates GATES_CHECKS=xcheck GATES_UNITS="axi regs port fm"``): pass. axi (11,743
  cells, 1,968 flops; +901.2 ps as synthesized, +872.0 ps after buffering): its 34 checked
  outputs known from the first sample after the release, the 6 listed outputs to the
  clients (R data and information, B information) unknown, as expected of unloaded input
  registers; regs (4,509 cells, 512 flops; +1,091.2 / +1,028.0 ps): 16 checked known, its 8
  request outputs to the targets unknown (their valids known and low); port (15,529 cells,
  2,946 flops, 3 macros; core +662.3 / +1,128.2 ps, port clock +2,150.7 / +2,150.0 ps): 7
  checked known, the 4 receive data outputs to rxparse unknown; fm (4,832 cells, 815 flops,
  1 macro; +1,092.9 / +1,097.1 ps): 6 checked known; txsched (19,621 cells, 2,074 flops;
  +505.6 / +401.5 ps; ``GATES_UNITS="txsched qm"``): 5 checked known; qm (26,223 cells,
  4,396 flops, 10 macros; +626.1 / +564.8 ps): 12 checked known. Seconds per unit. The same testbenches
  on Yosys generic netlists (``synth -flatten``, Yosys's own cell models) of the previous
  commit's axi, regs and port fail on exactly the 14 outputs above (11 on axi,
  ``s_axil_rdata`` on regs, ``mac_tx_tdata`` and ``tkeep`` on port), so the check tells the
  two apart.
- tx_basic, Compact, seed 1, on the RTL top level with the netlists of axi, regs, port and fm
  in their shells (``make gates GATES_CHECKS=test GATES_UNITS="axi regs port fm"
  GATES_OPT=-O0``): pass, 153 TX frames and 154 TX completions against the model, 0 errors,
  73 counters compared, 154 MSIs checked; the scapy recheck of the 153 captured frames
  passes. Build 628 s (two jobs, ``-O0``), run 520 s (45 us simulated), at a host load of
  about 40 on 8 cores. rx_basic (Compact, seed 1) on the same build (its binary run by hand
  from the top of the tree with the plusargs of ``make gates``): pass, 171 RX completions
  against the model, 0 errors, 73 counters compared, 126 MSIs checked; run 762 s. The first
  build of this run, with the shells' element order
  reversed, stopped in the test's queue setup (a queue never enabled), which is how the
  order was found.
- tx_basic, Compact, seed 1, with the netlists of axi, regs, port, fm, txsched and qm
  (``make gates GATES_CHECKS=test GATES_UNITS="axi regs port fm txsched qm" GATES_OPT=-O0``;
  build 1,586 s): fail. The test stopped in its setup at 4.7 us: an AXI4-Lite write of
  ``Q_CTRL`` of function 1 (address ``0x1034``, answered by qm) timed out in the register
  driver. Not analysed. qm is the first unit joined whose netlist holds ``fakeram_32x46``
  and ``fakeregfile_32x46`` macros (5 each), so the macro models as well as the qm netlist
  are in question; txsched has no macro. With axi, regs, port, fm and txsched (qm RTL;
  build 486 s, three jobs): no verdict. The run had written the first TX frames of its
  capture within a minute, was still running after 31 minutes (the four-unit run took
  520 s) and was stopped there; its log, buffered, holds nothing. Not a pass; whether the
  txsched netlist is slow or the test hung there is not known.
- tx_basic on the whole-block netlist: not run on this version either (see below). The
  top-level test ran only with the named unit netlists joined under the RTL top level, the
  rest of the block RTL; that the whole synthesized netlist passes a top-level test is not
  yet shown.

Whole-block netlist in Verilator, not run: a build of 20 copies of the register unit's
netlist (94,000 cells, a scratch measurement in the build folder) generated 74 MB of C++ and
took 16.5 min at ``-O0`` with two jobs (1.4 GB); the whole block is 5.6 times that, about
1.5 to 2 hours and several GB on the shared host, more than was left. The port unit's joined
build, mostly RTL, took 49 min with the default optimisation. Unit netlists flatten the
RTL's unpacked array ports into vectors, which the RTL top level cannot connect; the
generated shells (above) join any unit; those joined and run so far are listed in the
results.

Not run
-------

- Size by unit: the top-level tests (``rx_basic``, ``rx_filter``, ``perf_rx`` and the
  others that pass frames through rxparse) on the receive parser's changed windows; the
  flow's synthesis of the Compact units other than fm and rxparse after the RAM mapping's
  area rule; any Dual unit.
- ``make pnr``: regs, fm, axi and port were laid out (Layout, above); no other unit. The gate-level
  test on the whole-block netlist: not run (Gate-level checks, above).
- Hold at the fast corner: not reported before the clock tree; after the layout of regs only.
- Dual-100G Server: elaborated with the mapping (slang, Verilator lint of the mapping files
  clean), not synthesized.
- ``make synth`` through ``syn/Makefile.inc`` after the port FIFOs moved to the two-clock
  wrapper: the figures in Results come from the flow's synthesis step and
  ``syn/report_synth.tcl`` run by hand with the ``syn/config.mk`` filter described there.

