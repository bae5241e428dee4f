Implementation on ASAP7
=======================

This page describes how the design is taken through the stock OpenROAD flow on the ASAP7 kit:
the flow and its settings, the timing constraints, the mapping of the RAM wrappers to the kit's
macros, the size rule, the layout and its check, the gate-level checks, and the results, each
with the commit it was measured on. Layout runs on Single-25G Compact (``CfgSel = 1``);
Dual-100G Server is synthesized and timed only.

Files
-----

================================ ============================================================
file                             content
================================ ============================================================
``syn/config.mk``                flow settings (design configuration of the stock flow)
``syn/ebt_nic.sdc``              timing constraints, both configurations, whole block or unit
``syn/Makefile.inc``             targets ``synth``, ``synth-report``, ``synth-units``,
                                 ``pnr``, ``size``, ``gates`` and ``test-ram-asap7``
``syn/report_synth.tcl``         timing report of a synthesized netlist
``syn/pnr_check.tcl``            sign-off check of one laid-out unit (``make pnr``)
``syn/size_report.py``           flop bits and macros per unit (``make size``)
``syn/flist.py``                 file list without checkers and bind files
``syn/ram_asap7.f``              synthesis versions of ``ebt_ram_1rw``, ``ebt_ram_1r1w``,
                                 ``ebt_ram_1r1w_2c``
``syn/ram_asap7_models.f``       simulation models of the kit's macros
``dv/unit/ram_asap7/``           random test of the mapping (a unit test of ``make test``)
``dv/gates/``                    gate-level checks of the Compact netlists (``make gates``)
``rtl/common/asap7/``            mapping package, the three wrappers, ``models/`` per macro
================================ ============================================================

Simulation and lint keep the behavioural RAM models of ``rtl/common``; only synthesis reads
``syn/ram_asap7.f`` in their place. Netlists, reports and logs stay in the build folder.

Flow
----

``FLOW_HOME`` names the flow scripts; the flow is called as ``make -f $(FLOW_HOME)/Makefile
DESIGN_CONFIG=syn/config.mk`` with ``WORK_HOME`` in the build folder, so no output goes into
the flow's own folders. ``SYN_CFG`` selects the configuration (``compact``, the default, or
``dual``), ``SYN_UNIT`` one unit synthesized alone as the top (``ebt_<unit>`` with the
configuration's parameter set, a per-port unit once, as port 0), ``SYN_THREADS`` the flow's
thread count (default 4) and ``SYN_FLOW_ARGS`` extra flow variables for an experiment.
``SYN_UNITS`` lists the units: regs, fm, qm, dfetch, txsched, txdma, txoff, txoff_sav,
rxparse, rxclass, rxclass_hash, rxem, rxbuf, rxdma, cmpl, stats, axi and port, every unit
instance of ``ebt_nic`` (the receive classifier is three units: classifier page, "Units").

- ``make synth``: the flow's ``synth`` step (Yosys with the slang front end, flattened) in
  ``$(BUILD)/syn/<cfg>[_<unit>]``, then ``make synth-report``.
- ``make synth-report``: ``syn/report_synth.tcl`` at the slow corner, ideal clocks, data pins
  only: by OpenSTA on the netlist as synthesized (``synth_report.txt``) and by OpenROAD after
  ``repair_design -pre_placement`` with a fanout limit of 16 (``synth_report_buffered.txt``),
  the buffer trees the flow builds after placement; a net as synthesized can drive hundreds of
  pins, so the buffered figure says whether the logic depth fits. Each gives the constraint
  check, worst setup slack per clock, the worst paths and crossing path, cells, flops and area.
- ``make synth-units``: ``make synth`` for each unit of ``SYN_UNITS`` in turn, summary in
  ``$(BUILD)/syn/units_<cfg>.txt``; a failed unit fails the target after the others.
- ``make pnr``, ``make size``, ``make gates``: sections "Layout", "Size of Single-25G Compact"
  and "Gate-level checks" below. None of these targets is part of CI.

Flow settings
-------------

``syn/config.mk``; the clock periods and the constraints are the same for synthesis and
layout, and no exception is added for layout.

================================= ==============================================================
setting                           reason
================================= ==============================================================
``VERILOG_FILES``                 ``syn/flist.py rtl/ebt_nic.f --no-sva`` (no checkers, no bind
                                  files), the three behavioural RAM models replaced by
                                  ``syn/ram_asap7.f``
``DESIGN_NAME``                   ``ebt_nic``, or ``ebt_<unit>`` with ``EBT_UNIT``
                                  (``SYN_UNIT``)
``SYNTH_HDL_FRONTEND = slang``    the front end that reads the design's SystemVerilog
``SYNTH_ARGS = -noabc``           Yosys maps to cells once, at the end; without it adders become
                                  slow ripple chains
``VERILOG_TOP_PARAMS``            whole block ``CfgSel 1`` (Compact) or ``CfgSel 0`` (Dual); a
                                  unit ``Cfg ebt_cfg_pkg::CFG_COMPACT`` or ``CFG_DUAL``; passed to
                                  the slang front end as ``-G key=value``
``ADDER_MAP_FILE`` (empty)        the flow's full-adder map is not used
``ABC_CLOCK_PERIOD_IN_PS = 2000`` the core period for the cell mapper (the constraints set their
                                  periods by variables, which the flow's extraction does not read)
``ADDITIONAL_LEFS``, ``_LIBS``    the macros the RAM mapping instantiates (Compact: the eight kinds
                                  of "RAM shapes of Single-25G Compact"; Dual: every macro of the
                                  kit); a missing one is an unknown module at synthesis
``GDS_ALLOW_EMPTY``               ``(fakeram|fakeregfile).*``: the macros are abstracts without
                                  layout (one regular expression, matched from the name's start)
``CORNER = WC``,                  setup at the slow corner, hold at the fast one; the macros have
``CORNERS = WC BC``               one Liberty view, in both ``WC_LIB_FILES`` and ``BC_LIB_FILES``
                                  after the standard cells
``MACRO_PLACE_HALO = 2 2``        2 um keep-out around each macro for its pin escape and power
                                  straps (the halo the RAM mapping's area cost counts)
``CORE_UTILIZATION = 35``         room for repair's buffers and for routing on M2 to M7 (none on
                                  M1); not tuned, kept while the global route has no overflow
``PLACE_DENSITY = 0.55``          above the core utilisation (as the placer requires), below the
                                  platform's 0.60; not tuned
repair settings                   at the flow's defaults: repair to zero slack at every corner,
                                  every violating endpoint, incremental repair after global route
                                  and the clock tree's timing repair on
pin placement                     the flow's ``place_pins`` on M4 and M5 around the unit's
                                  boundary (a unit alone has no neighbours to place them towards)
``TMPDIR = /tmp``                 Yosys's cell mapper stalls with a long temporary folder name
``SYNTH_MEMORY_MAX_BITS``         left at the flow's 4,096 bits, the project's limit for flop
                                  arrays
================================= ==============================================================

Timing constraints
------------------

``syn/ebt_nic.sdc`` reads the number of ports and the stream width from the netlist, so one
file serves both configurations. Units are ps. The netlist is the whole block when it has both
the AXI4-Lite subordinate and the MAC streams ("block" below); otherwise it is one unit alone
("unit").

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - constraint
     - reason
   * - ``core_clk`` 2,000 ps
     - core clock, 500 MHz
   * - ``port_clk<p>`` 3,200 ps, one per port (unit: ``port_clk0``, port unit only)
     - Ethernet port clock, 312.5 MHz
   * - input and output delay of 20% of the period on every data port, relative to its clock
     - the logic outside the block: 400 ps on ``m_axi_*`` and ``s_axil_*`` (``core_clk``), 640 ps
       on the ``mac_tx_*`` and ``mac_rx_*`` bits of port ``p`` (``port_clk<p>``); a unit alone:
       the ``mac_*`` ports of the port unit on ``port_clk0``, all others on ``core_clk``
   * - ``set_max_delay -ignore_clock_latency`` of the smaller of the two periods, 2,000 ps, from
       core to each port clock and from each port clock to core (block, and the port unit alone)
     - the only core/port crossings are the common cells' Gray-pointer asynchronous FIFOs and
       synchronizers. A Gray count may step once per period of its source clock, every 2,000 ps
       in the core domain, and every bit of one step must arrive before any bit of the next, so
       the bound is the smaller period in both directions. The FIFO storage, read one
       destination period after its pointer crossed, is held to the same bound
   * - ``set_false_path -hold`` both ways between core and each port clock (block, and the
       port unit alone)
     - the clocks have no phase relation; the synchronizers resolve any arrival time
   * - block: ``core_rst_n`` an input of ``core_clk`` (400 ps), each ``port_rst_n[p]`` an input
       of ``port_clk<p>`` (640 ps), then ``set_false_path -from`` both
     - asynchronous assert; each reset input reaches ``ebt_rst_sync`` cells alone, which
       release on their own clock. The reset trees start at the flops of these synchronizers,
       so they are timed paths of the synchronizer's clock (recovery and removal, below)
   * - unit: ``core_rst_n`` an input of ``core_clk`` (400 ps), not excluded (the port unit's
       paths from it to ``port_clk0`` aside, next row)
     - in the block every unit takes ``core_rst_n`` from the top level's reset synchronizer, a
       flop on ``core_clk`` whose release must reach every reset pin of the unit within the
       cycle: the recovery and removal checks of the unit's reset tree are timed
   * - unit, port only: ``port_rst_n`` an input of ``port_clk0`` (640 ps), then
       ``set_false_path -from`` it; ``set_false_path`` from ``core_rst_n`` to ``port_clk0``
     - the port's own reset, and the core reset's paths into the port clock's synchronizers,
       reach ``ebt_rst_sync`` cells alone (asynchronous assert, release on the port clock). Any
       other reset input of a unit stops the constraints with an error
   * - driving cell ``BUFx2_ASAP7_75t_R`` on every input but the clocks, load 4 fF on every
       output
     - a small driver and a few gate inputs outside the block

OpenSTA has no ``-datapath_only`` option; ``-ignore_clock_latency`` is its equivalent once the
clocks are propagated. The clocks are not an asynchronous clock group: OpenSTA would then drop
every path between them and ignore a ``set_max_delay`` on them (seen on a two-flop example: "No
paths found"), and a ``set_false_path`` between the clocks would override a narrower
``set_max_delay`` in the same way. The maximum delay therefore covers every path between the
clocks: the Gray pointers, the FIFO storage read, the level and pulse synchronizers and the
reset synchronizer inputs. The two port clocks of Dual-100G Server share no logic and have no
exception between them, so a path between them would show up as a violation.

Recovery and removal are checked on a laid-out unit only: ``syn/report_synth.tcl`` switches
them off (before placement the reset trees are single unbuffered nets), so no synthesis figure
includes them; ``syn/pnr_check.tcl`` switches them on, for the tree of ``core_rst_n`` from the
unit's input against ``core_clk`` and, in the port unit, the trees of its own reset
synchronizers against their clocks.

RAM mapping
-----------

The kit's RAMs are abstracts (Liberty and LEF): single-port ``fakeram`` macros without a write
mask, and small 1R1W ``fakeregfile`` macros (separate read and write clocks, both tied to
``clk`` by ``ebt_ram_1r1w``, to ``wr_clk`` and ``rd_clk`` by ``ebt_ram_1r1w_2c``; write mask
tied to all ones). A macro named ``D x W`` holds ``D`` words of ``W`` bits.
``rtl/common/asap7/ebt_asap7_ram_pkg.sv`` holds the table of all 18 macros with their word
width, depth and LEF size. For a wrapper of ``Width`` x ``Depth``:

- one macro kind is chosen at elaboration, the one whose tile (columns x banks) has the
  smallest footprint with the 2 um halo on every side: ``ebt_ram_1rw`` from the 15 single-port
  macros, ``ebt_ram_1r1w`` and ``ebt_ram_1r1w_2c`` from the 3 register files;
- the array is that tile when it has more than 4,096 bits (``FlopMaxBits``, the flow's limit), or
  when it has at least 1,024 bits (``MacroMinBits``) and the tile's footprint is at most two
  thirds of the area of the same bits in flops; otherwise it stays in flops (the behavioural
  body). A bit of a flop array is taken as 0.70 um2 (``FlopBitNm2``), measured on ``ebt_fm`` of
  Single-25G Compact (``make synth SYN_CFG=compact SYN_UNIT=fm`` on commits 254f09d and 0041450),
  whose 4,096-bit mailbox RAM took 2,942 um2 of standard cells more in flops (22,670 cells, 4,782
  flops, 3,500 um2) than in one ``fakeram7_128x64`` (4,171 cells, 654 flops, 902 um2 of which 344
  um2 the macro): 0.72 um2 per bit for the flop, its enable multiplexer and its share of the read
  multiplexer. The margin of a third keeps in flops the arrays whose tile saves little: a macro
  output arrives 218 ps after the clock (a flop's about 50 ps) and each macro is one more block to
  place. Arrays under 1,024 bits stay next to their logic;
- width is covered by concatenation (unused top bits written 0, read bits dropped), depth by
  banks on the upper address bits, only the addressed bank enabled; read data is selected by
  the bank index registered with the read, which holds with the data until the next read.

The rule is fixed by the shape alone, so a wrapper instance maps the same way in every run and
behaves the same in flops and in macros. Each bank of a 1R1W tile has its own read and write
port, so a read and a write in one cycle never conflict. ``ebt_ram_1r1w_2c`` (the storage of
``ebt_async_fifo`` over 4,096 bits) is tiled the same way, each macro's ``wclk`` on ``wr_clk``
and ``rclk`` on ``rd_clk``, the read's bank index registered on ``rd_clk``; in flops it is an
array written on ``wr_clk`` with an output register on ``rd_clk``, whose crossing is bounded by
the constraints' maximum delay. The macro has no timing arc from write to read clock, so STA
does not time the storage crossing through it; the FIFO protocol covers it: a word is written
at the write edge that steps the write pointer and read no earlier than the third read edge
after that (two synchronizer stages, then the RAM read).

The mapping relies on this macro behaviour, stated in the models of
``rtl/common/asap7/models``: a single-port read returns the word one cycle later and the output
holds while ``ce_in`` is low and during a write; a register-file read returns the old word when
the same address is written on the same edge, and its output holds while ``ren_in`` is low. The
kit states no behaviour of its own (its Verilog files drive X when not enabled); the memory
compiler's data sheet must confirm this before tape-out, or the wrappers need an output hold
register.

``make test-ram-asap7`` (``dv/unit/ram_asap7``, a unit test of ``make test``) runs random
checkers against reference models written from the wrapper specification (read latency 1, output
held until the next read, a write leaves the output unchanged, the old word on a same-address
1R1W read), 4,000 cycles each; each checker's result line names the shape's mapping (flops, or
macro and tile). There is one checker for each of the 38 shapes of the table below, on the
table's macro and tile: single-port 512x256, 512x128, 32x128, 94x64, 207x16, 1476x16, 32x40 and
32x64; 1R1W 128x512, 112x256, 31x288, 8x256, 128x128, 32x68, 64x64, 50x32, 1476x16, 410x16,
146x32, 104x16, 207x32, 160x16, 127x16, 134x32, 80x32 (also txoff's segment value FIFO),
128x16, the other record FIFOs of txoff (162x32, 36x32, 44x32, 93x32, 133x32, 64x32), the
statistics counter banks (193x32, 129x32, 65x32) and overflow FIFOs (114x32, 82x32); two-clock
147x128. Besides these: single-port 500x4 (flops) and 40x300 (five banks); 1R1W 103x16 (the
last of three columns partly used) and 192x8 (flops); two-clock 579x64 and 578x16 (the port
FIFOs of Dual-100G Server), 146x16, 40x300 (three banks) and 8x4 (flops). Each two-clock shape
runs with the write clock faster and then slower than the read clock. Planted faults, each in a
copy of a wrapper, were caught: bank select not registered; bank index registered on the write
clock; macro read clock on the write clock; the write data of the 33rd column taken from the
first column (a five-bit column index), in the single-port wrapper and, separately, in the
two-clock wrapper that ``ebt_ram_1r1w`` is built on: each was caught by the 1476x16 checker of
that kind only, every other checker of the run reporting no mismatch.

RAM shapes of Single-25G Compact
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every wrapper instance that maps to macros, from the netlist of ``make size SIZE_CFGS=compact``
on commit d147eaf (instance names without ``ebt_nic.``; type ``2c`` is ``ebt_ram_1r1w_2c``; a
tile is columns x banks). The exact-match table's RAMs are named as they are now, in the unit
rxem (on d147eaf they were inside ``u_rxclass``); their shapes did not change:

================================================ ==== ========== ================== ======== ===
instance                                         type W x D      macro              tile     n
================================================ ==== ========== ================== ======== ===
``u_rxbuf.u_cells``                              1rw  512x256    fakeram7_256x256   2x1      2
``g_port[0].u_txoff.u_txbuf.u_ram``              1rw  512x128    fakeram7_128x64    8x1      8
``u_fm.u_mbox.u_ram``                            1rw  32x128     fakeram7_128x64    1x1      1
``u_cmpl.u_msi.u_vec_ram``                       1rw  94x64      fakeram7_64x25     4x1      4
``u_qm.u_ctx.u_miss.u_ctx_sram``                 1rw  207x16     fakeram_32x46      5x1      5
``u_rxem.u_table.u_entry_ram``                   1rw  1476x16    fakeram_32x46      33x1     33
``u_rxclass.u_rss.u_key_img``                    1rw  32x40      fakeram_64x20      2x1      2
``u_rxem.u_regs.u_op_ram``                       1rw  32x64      fakeram_64x20      2x1      2
``u_txdma.g_port[0].u_drain.u_rob``              1r1w 128x512    fakeregfile_128x64 2x4      8
``u_rxbuf.u_q.u_rec``                            1r1w 112x256    fakeregfile_128x64 2x2      4
``u_rxbuf.u_q.u_link``                           1r1w 31x288     fakeregfile_128x64 1x3      3
``u_rxbuf.u_free``, ``u_rxbuf.u_next``           1r1w 8x256      fakeregfile_128x64 1x2      2+2
``u_dfetch.u_tx_stream.g_bank[0].u_bank``        1r1w 128x128    fakeregfile_128x64 2x1      2
``u_rxem.u_table.g_cnt[0]`` (2 RAMs)             1r1w 32x68      fakeregfile_128x64 1x1      1+1
``g_port[0].u_port.u_rx_fifo``                   2c   147x128    fakeregfile_128x64 3x1      3
``u_dfetch.u_rx_stream.g_bank[0..1].u_bank``     1r1w 64x64      fakeregfile_64x64  1x1      1+1
``u_stats`` source overflow FIFOs (5)            1r1w 50x32      fakeregfile_64x64  1x1      5
``g_port[0].u_txoff.u_scan.u_res_fifo``          1r1w 64x32      fakeregfile_64x64  1x1      1
``u_rxem.u_table.g_lk[0].u_port_ram``            1r1w 1476x16    fakeregfile_32x46  33x1     33
``g_port[0].u_rxparse.u_hdr_fifo``               1r1w 410x16     fakeregfile_32x46  9x1      9
``g_port[0].u_rxparse.u_dat_fifo``               1r1w 146x32     fakeregfile_32x46  4x1      4
``g_port[0].u_rxparse.u_res_fifo``               1r1w 104x16     fakeregfile_32x46  3x1      3
``u_qm.u_ctx.u_line_ram``                        1r1w 207x32     fakeregfile_32x46  5x1      5
``u_dfetch.u_engine.u_state``                    1r1w 160x16     fakeregfile_32x46  4x1      4
``u_cmpl.u_qstate.u_state_ram``                  1r1w 127x16     fakeregfile_32x46  3x1      3
``u_rxbuf.g_wr[0].u_wr.u_stage``                 1r1w 134x32     fakeregfile_32x46  3x1      3
``u_txdma.u_jobs.u_ctx.u_rows``                  1r1w 80x32      fakeregfile_32x46  2x1      2
``u_txoff``: ``u_in.u_tpl``, ``u_fin`` banks (3) 1r1w 128x16     fakeregfile_32x46  3x1      9
``g_port[0].u_txoff.u_end_fifo``                 1r1w 162x32     fakeregfile_32x46  4x1      3
``g_port[0].u_txoff.u_scan.u_dec_fifo``          1r1w 133x32     fakeregfile_32x46  3x1      3
``g_port[0].u_txoff.u_scan.u_sv_fifo``           1r1w 80x32      fakeregfile_32x46  2x1      2
``g_port[0].u_txoff.u_parse.u_recq.u_win_q``     1r1w 93x32      fakeregfile_32x46  3x1      3
``g_port[0].u_txoff.u_parse.u_recq.u_l4_q``      1r1w 44x32      fakeregfile_32x46  1x1      1
``g_port[0].u_txoff.u_parse.u_recq.u_l3_q``      1r1w 36x32      fakeregfile_32x46  1x1      1
``u_stats`` counter banks (10)                   1r1w 65-193x32  fakeregfile_32x46  2x1-5x1  28
``u_stats`` source overflow FIFOs (2)            1r1w 82, 114x32 fakeregfile_32x46  2x1, 3x1 5
================================================ ==== ========== ================== ======== ===

Total: 212 macros: 2 fakeram7_256x256, 9 fakeram7_128x64, 4 fakeram7_64x25, 38
fakeram_32x46, 4 fakeram_64x20, 26 fakeregfile_128x64, 8 fakeregfile_64x64 and 121
fakeregfile_32x46. Of the 4x1 tile of ``u_end_fifo`` three macros remain after the
optimisation of ``make size`` (its second column is removed), so the tiles as elaborated hold
213. The statistics counter banks have at least the 32 rows of the smallest register file
(rows above their 8 or 4 entries unused), so that their counters are in register files rather
than flops. The other wrapper instances stay in flops: under 1,024 bits, or shallow arrays with
no tile two thirds smaller than their flops (a shallow array fills a 32-row register file only
partly): the largest are the filter set RAM and the lookup set RAM of rxclass (500x4),
``u_rxdma.u_wr.u_w.u_rows`` (525x4) and the SAV copies (250x4). No wrapper shape of Compact is
impossible with the kit's macros; no memory left to the flow is over 4,096 bits (largest 2,816,
a flop FIFO of txdma).

Dual-100G Server's wrapper instances over 4,096 bits can all be tiled (its macro list is every
macro of the kit); the deep 1R1W ones become many register files (128x4096 in
``u_dfetch.u_tx_stream``: 64 per bank), legal but heavy for placement. dfetch's descriptor
caches (1,024 queues x 16 descriptors each way) take 448 ``fakeregfile_128x64`` tiles, by the
LEF sizes the densest macro of the kit (34 um2 per Kbit, the single-port ones about 44; only
with the 2 um halo does ``fakeram7_256x256`` come out ahead, 51 against 58). A single-port
cache would cut the macros to about 48 but save little area, and with no write mask a beat that
fills only some descriptors of a row would need a read-merge-write slot in a fixed schedule; it
is not built.
The port FIFOs are two-clock wrappers: per port RX 579x64 (10 ``fakeregfile_64x64``) and TX
578x16 (13 ``fakeregfile_32x46``), output stages of 579x2 and 578x2 in flops. rxdma's W row FIFO
(``u_rxdma.u_wr.u_w.u_rows``, 2,065-bit rows) has a one-entry output stage, under the 4,096-bit
limit.

Size of Single-25G Compact
--------------------------

The requirements ("Verification and sign-off") take the smallest shipped configuration through
the stock flow whole or, past 40,000 cells, unit by unit from one configuration and SDC. The
whole Compact block synthesized to 530,472 cells on commit 4417462 ("Compact, whole block"), so
it is laid out unit by unit. Each Compact unit must then lay out alone on the project's machine of
24 GB: at most 60,000 cells as synthesized by ``make synth SYN_CFG=compact SYN_UNIT=<unit>``.

``make size`` (``SIZE_CFGS``, default ``dual compact``; ``$(BUILD)/size/``) counts before the
flow's optimisation: Yosys reads the synthesis file list (the macros as black boxes from their
Liberty files) with ``read_slang``, ``proc``, ``opt -fast``, ``memory -nomap``, ``opt -fast``,
``wreduce``; ``syn/size_report.py`` gives per unit (a per-port unit summed over its ports) the
flop bits of registers and of flop arrays and the macros, and lists every flop array. On units
synthesized alone it agrees within 3% with the flow's flop count (Compact fm 4,746 against
4,782, qm 7,545 against 7,801, dfetch 14,705 against 14,886, txdma 10,806 against 10,772).

Layout
------

``make pnr SYN_CFG=compact [PNR_UNITS="regs axi"] [SYN_THREADS=2]``

- ``PNR_UNITS`` (default ``SYN_UNITS``) are laid out one after the other, each in the unit mode
  of ``syn/config.mk`` and ``syn/ebt_nic.sdc`` (the unit is the top, with the configuration's
  parameter set; the port unit once, as port 0), in ``$(BUILD)/syn/compact_<unit>``, log
  ``$(BUILD)/syn/pnr_compact_<unit>.log``.
- Per unit the flow runs to ``finish`` (synthesis to the final report with OpenRCX
  extraction), then ``syn/pnr_check.tcl`` through the flow's own ``run`` target (OpenROAD in the
  flow's environment, log ``7_pnr_check.log`` in the unit's log folder).
- The check reads ``6_final.odb``, ``6_final.sdc`` and the extracted ``6_final.spef`` with the
  Liberty files of both corners and propagated clocks, and fails the unit unless:

  - every signal net of two or more pins has a wire, and OpenROAD's ``design_is_routed``
    agrees;
  - the detailed router's final DRC report (``5_route_drc.rpt``) holds no violation and the
    router's log gives the same count after its last iteration;
  - ``check_setup`` finds no port without an input or output delay, no unclocked register, no
    unconstrained endpoint and no combinational loop;
  - setup WNS >= 0 at the slow corner (WC) and hold WNS >= 0 at the fast corner (BC) for
    ``core_clk`` (2.0 ns) and, in the port unit, ``port_clk0`` (3.2 ns), and over all path
    groups: the crossings' maximum delays and the recovery and removal checks of the reset
    trees that the constraints time are included.

  A missing file, clock or count fails the unit as well. The target fails when any unit fails,
  after the others have run.
- Summary ``$(BUILD)/syn/pnr_compact.txt``, one row per unit: cells and macros (no physical-only
  cells), cell and die area, core utilisation, setup at WC and hold at BC per clock, DRC count,
  unrouted nets, result, minutes.

Gate-level checks
-----------------

The requirements ("Verification and sign-off") ask that the synthesized netlist of the layout
configuration pass one top-level test and, started from X in Icarus, leave reset with every
control output known. ``make gates [GATES_CHECKS=test|xcheck|all] [GATES_UNITS="..."]``
(``dv/gates/run_gates.sh``, results in ``$(BUILD)/gates/gates.txt``) runs both on Single-25G
Compact; a missing netlist, model, tool or result line fails. Results: "Gate-level results".

- ``test``: the testbench of ``dv/tb`` built by Verilator (``GATES_JOBS``, default 2;
  ``GATES_OPT``, default ``-O0`` for the whole block) with the whole-block netlist of ``make synth
  SYN_CFG=compact`` (``GATES_NETLIST``) in place of the RTL of ``ebt_nic``:
  ``dv/gates/ebt_nic.sv`` has the RTL top level's parameters and ports around the netlist, renamed
  ``ebt_nic_gl``; ``dv/gates/tb_gates.f`` lists only the packages, the RAM macro models and the
  testbench. The RTL's checker binds cannot attach to a flat netlist and are not read; the
  testbench's protocol checkers on the block's ports stay; its probes of the top level's internal
  channels (used by rss_commit only) are left out with ``EBT_GATE_LEVEL``, and a test that turns
  them on stops. The test (``GATES_TEST``, default tx_basic, Compact, ``GATES_SEED``, default 1,
  random initial state as in ``make test``) is checked against the reference model as an RTL run
  is, and the frames captured on the TX port are rechecked with scapy. With ``GATES_UNITS`` the
  test runs on the RTL top level with those units' netlists (``make synth SYN_CFG=compact
  SYN_UNIT=<unit>``, renamed ``ebt_<unit>_gl``) in place of their RTL, no checker bind read, each
  in a shell ``ebt_<unit>`` that ``dv/gates/gen_unit_gates.py shell`` writes from the RTL module's
  header and the netlist's ports: an unpacked array port is packed into, or unpacked from, the
  netlist's vector as the slang front end flattens it (element ``[0]`` in the highest bits, the
  last index varying fastest); a width that differs stops the build. With ``GATES_SHADOW=1``
  the units' RTL stays in the top level and each netlist runs beside it in lock step, as in
  ``shadow`` below: the test fails on any difference of a netlist's outputs, which names the
  unit, output and time, and covers a unit without a unit test of its own (rxdma).
- ``xcheck``: ``dv/gates/tb_gates_x.sv`` in Icarus Verilog with the whole-block netlist. No
  flop, latch or RAM word has an initial value; clocks run from the start (core 2.0 ns, port 3.2
  ns); both resets are asserted at 0.5 ns for 20 core cycles and released together; every
  other input is idle and known (valids 0, readies 1, data 0). For 200 core cycles after the
  release every output (the 32 AXI4 and AXI4-Lite outputs at each falling core clock edge, the
  5 MAC TX outputs at each falling port clock edge) must be 0 or 1 in every bit. With
  ``GATES_UNITS`` each named unit's netlist is started alone from X instead, in a testbench
  that ``gen_unit_gates.py xtb`` writes from its ports: its block inputs driven as above, of
  its inputs from other units valids 0, readies 1 and every other bit X (as an unreset
  datapath register of the driving unit would be); its block outputs and its valid and ready
  outputs must be known, its other outputs are listed as known or unknown. Seconds per unit.
- ``shadow`` (``GATES_UNITS`` only; not part of ``all``): each named unit's own Compact unit
  test (``dv/unit/<unit>_compact``; fm, txoff_sav, rxclass_hash and rxem in the ``regs_fm``,
  ``sav`` and ``rxclass`` benches; seed 1, random initial state) on its RTL, with the unit's
  netlist in lock step beside it: ``gen_unit_gates.py shadow`` writes a module bound into the
  RTL module that runs the netlist's shell (renamed ``ebt_<unit>_gls``) on the RTL instance's
  inputs and, at every falling core clock edge out of reset, compares every valid output, the
  other outputs of a valid's interface (``<base>_valid`` and ``<base>_*``) while the RTL's
  valid is high, and every output of no interface always. A unit passes when its test passes
  and no output differs; a mismatch names the output, the time and both values, so a
  netlist's first divergence is found in the unit test's own stimulus rather than as a
  downstream symptom of the top-level test. A unit without a Compact unit test of its module
  (rxdma) fails. One to seven minutes per unit.

The X check tells the two kinds of netlist apart: the unit testbenches on Yosys generic
netlists (``synth -flatten``) of axi, regs and port of the commit before f087532, whose AXI,
AXI4-Lite and MAC TX information fields came straight from unreset registers, fail on exactly
those outputs.

Cell models: the kit's RVT standard-cell models (``platforms/asap7/verilog/stdcell`` under
``FLOW_HOME``: AO, OA, INVBUF, SIMPLE, SEQ and ``empty.v``) where the flow keeps them, and the
project's RAM macro models (``syn/ram_asap7_models.f``). Icarus 13 reads the kit's files as they
are (it warns for each edge-sensitive ``ifnone`` path of the SEQ file; timing paths are not
used), and the X checks use them. Verilator 5.052 simulates the SEQ file's edge-sensitive UDP
tables with a race: a flop with asynchronous set and reset (``DFFASRHQNx1``, every flop with a
reset in these netlists) whose D input another such flop drives through gates only takes that
flop's new value at the same clock edge (three in a chain with a live reset: the first two rise
together and the third never rises; Icarus shifts them one stage a cycle). The Verilator build
therefore reads, in place of the kit's SEQ file, models of the sequential cells that
``dv/gates/gen_seq_models.py`` writes from the kit's SEQ RVT TT Liberty (per flop or latch cell
its pins, output functions and ff or latch group, as a process with non-blocking assignments;
clear and preset act on their edges, so the release of one while the other is held is not
modelled: in the netlists checked one of the two is tied inactive on every such flop). A netlist
cell the models do not cover fails the build. Before each build ``run_gates.sh`` checks them:
``gen_seq_models.py tb`` drives each of the 23 modelled cells (flops, scan flops, latches; not
the clock gates, which the flow does not use) and the kit's model with the same 3,000 random
input changes in Icarus and fails on any mismatch where the kit's output is known, or on a cell
sampled fewer than 1,000 times; ``gen_seq_models.py chain`` puts each of the 17 generated flop
cells three in a chain in Verilator and compares every stage with a shift register over 200
cycles (on the kit's SEQ file the same bench fails in Verilator, ``DFFASRHQNx1`` 24 of 197 edges
wrong, and passes in Icarus). The kit's flop models start unknown in Icarus; in Verilator every
flop starts from a seeded random value.

Results
-------

Every row names the commit it was measured on and the target that measured it. "RTL since"
compares that commit with this version (``git diff --stat <commit> HEAD -- rtl/<unit> rtl/pkg
rtl/common``, with ``rtl/csum`` for txoff and rxparse): "unchanged", both empty; "shared", the
unit's own folder unchanged and the packages or common cells changed; "comments", the unit's
folder changed in comments only (and the packages or common cells changed); "changed", the
unit's folder changed. A row that is not "unchanged" is of an earlier state of the unit and is
to be measured again. Every synthesis row was measured with the constraints before commit
11532e8 (Layout results gives the difference).
WNS in ps, area in um2: "synth." as synthesized, "buffered" after fanout buffering (``make
synth-report``), both setup at the slow corner, ideal clocks, before placement.

Size
~~~~

``make size SIZE_CFGS=compact`` on commit d147eaf: 95,974 flop bits (42,486 in registers,
53,488 in flop arrays) and 212 macros. Per unit:

======== ========= ====== ====== ====== ======== ========= ====== ====== ======
unit     registers arrays flops  macros unit     registers arrays flops  macros
======== ========= ====== ====== ====== ======== ========= ====== ====== ======
rxclass  7,913     10,384 18,297 72     qm       1,668     2,668  4,336  10
rxparse  7,412     3,102  10,514 16     dfetch   1,321     2,632  3,953  8
cmpl     2,354     7,916  10,270 7      port     348       2,614  2,962  3
rxdma    1,519     8,178  9,697  0      sav      588       2,001  2,589  0
txdma    3,620     5,035  8,655  10     txsched  1,329     928    2,257  0
txoff    5,898     2,156  8,054  31     axi      948       1,032  1,980  0
stats    4,925     964    5,889  38     fm       732       68     800    1
rxbuf    1,627     3,586  5,213  16     regs     282       224    506    0
======== ========= ====== ====== ====== ======== ========= ====== ====== ======

Plus 2 flop bits of the top level's reset synchronizer. The largest flop arrays: txdma's job
buffer FIFO (88x32, 2,816 bits), cmpl's burst queue (594x4), rxdma's descriptor FIFO (74x32),
the port TX FIFO (145x16), rxdma's W rows (525x4). ``make size SIZE_CFGS=dual`` on commit
651a205: 289,485 flop bits and 1,356 macros (its stats unit 10,290 bits and 149 macros); RTL
changed since in most units.

Units of Single-25G Compact alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Target ``synth``: ``make synth SYN_CFG=compact SYN_UNIT=<unit>``; ``su``: ``make synth-units
SYN_CFG=compact``, which runs the same per unit. Every row meets the 2.0 ns core clock after
buffering, and every row but "rxclass (one)" is under the 60,000 cells: that row is the
classifier as one unit, 105,610 (45,610 over; its exact-match table's engine, entry and port
RAMs and compares were in it), which could not be laid out; the classifier is three units,
rxclass, rxclass_hash and rxem (classifier page, "Units"; below the table); port also meets
the 3.2 ns port clock
(``port_clk0`` +2,150.7 ps as synthesized, +2,150.0 ps buffered). A dash: not recorded.

============= ======= ======== ======== ========= ======= ====== ====== ======= ========
unit          commit  target   WNS      WNS       cells   flops  macros area    RTL since
                               synth.   buffered
============= ======= ======== ======== ========= ======= ====== ====== ======= ========
regs          f087532 synth    +1,091.2 +1,028.0  4,509   512    0      --      shared
fm            f087532 synth    +1,092.9 +1,097.1  4,832   815    1      --      changed
qm            f087532 synth    +626.1   +564.8    26,223  4,396  10     --      shared
dfetch        cdd6daa synth    +482.2   +324.2    24,617  3,846  8      4,653   unchanged
txsched       8993f77 synth    +771.4   +661.7    19,105  2,129  0      2,417   unchanged
txdma         8993f77 synth    +665.1   +599.9    47,944  8,503  10     9,008   unchanged
txoff         a37a7af synth    +697.5   +623.6    51,849  7,665  31     11,867  unchanged
txoff_sav     b2d9f9d synth    +1,264.9 +1,196.8  10,885  2,091  0      1,521   unchanged
rxparse       0041450 synth    +838     +774      46,070  10,042 16     8,257   changed
rxclass (one) fa509fe synth    -1,801.1 +568.6    105,610 15,540 72     20,151  changed
rxclass       1e991dc synth    +691.9   +587.6    44,292  9,696  2      6,827   unchanged
rxclass_hash  1e991dc synth    +1,214.5 +1,142.6  41,887  4,647  0      5,621   unchanged
rxem          1e991dc synth    -1,849.4 +738.7    33,250  4,872  70     9,987   unchanged
rxbuf         fa509fe synth    +669.3   +640.8    26,002  4,763  16     12,455  unchanged
rxdma         7893fb0 synth    +593.5   +442.9    54,913  10,211 0      7,589   changed
cmpl          4417462 synth    +691.9   --        54,259  10,691 7      8,282   netlist same
stats         539e695 synth    +668.1   +531.3    42,010  6,015  38     9,486   unchanged
axi           f087532 synth    +901.2   +872.0    11,743  1,968  0      --      shared
port          f087532 synth    +662.3   +1,128.2  15,529  2,946  3      --      changed
============= ======= ======== ======== ========= ======= ====== ====== ======= ========

The classifier's three units (classifier page, "Units"), ``SYN_THREADS=1``: each under the
unit limit; rxem's -1,849.4 ps as synthesized is an unbuffered fanout. The parts of the
former single unit synthesized alone are in the classifier page's table. rxdma's RTL differs
from 7893fb0 in its drain's stale-selection rule (receive DMA writer page, "Drain").

Worst paths after buffering, where recorded: txsched the registered function (``d_f``)
through the per-function work counts into ``pt`` and ``pk``; stats an RX completion source's accumulator key compare through the lost-event count into
``STATS_LOST``. cmpl's row is the synthesis of its layout's commit (the netlist laid out,
53,134 cells after the flow's repairs).

Units of Dual-100G Server alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Target ``synth``: ``make synth SYN_CFG=dual SYN_UNIT=<unit>``; ``su``: ``make synth-units
SYN_CFG=dual``, which runs the same per unit. In unit mode every port of the unit has 20% of
its clock's period as input or output delay. Every row meets the 2.0 ns core clock after
buffering; rxdma, with +68.9 ps (+87.5 ps on commit 0af30df, before its drain's
stale-selection rule), is the only one under 100 ps.

============= ======= ====== ========= ======== ======= ====== ====== ======= ========
unit          commit  target WNS       WNS      cells   flops  macros area    RTL since
                             synth.    buffered
============= ======= ====== ========= ======== ======= ====== ====== ======= ========
regs          f55df17 synth  +1,093.7  +999.5   5,085   557    0      637     unchanged
fm            f55df17 synth  +988.4    +876.6   69,951  10,200 1      12,376  unchanged
qm            040b8b7 synth  +640.9    --       82,190  10,946 27     35,731  unchanged
dfetch        040b8b7 synth  -11,410.8 --       98,759  11,466 448    136,019 unchanged
txsched       282ca13 synth  +271.1    +158.9   223,553 20,665 14     30,349  unchanged
txdma         8465c9d synth  -399.8    +219.7   281,251 43,550 72     57,123  unchanged
txoff         d831b08 synth  +430.4    +437.9   157,835 24,103 30     46,694  unchanged
rxparse       4417462 synth  +513.9    +570.8   68,938  14,356 25     12,357  unchanged
rxclass (one) e0556be synth  -3,251.6  +423.7   289,149 28,008 463    --      changed
rxclass       a37a7af synth  +180.8    +437.3   78,103  11,707 39     23,189  unchanged
rxclass_hash  a37a7af synth  -499.6    +898.3   48,122  948    148    46,547  unchanged
rxem          a37a7af synth  -4,110.8  +549.7   160,197 16,387 276    126,025 unchanged
txoff_sav     a37a7af synth  +1,120.9  +1,123.2 4,473   911    12     3,401   unchanged
rxbuf         a37a7af synth  -1,705.3  +43.1    201,597 26,453 180    --      unchanged
rxdma         55c635f synth  -658.5    +364.5   172,440 21,716 59     29,731  unchanged
cmpl          4417462 synth  -477.7    +192.8   161,953 24,448 68     41,051  comments
stats         539e695 synth  +446.7    +293.5   93,648  10,317 149    50,376  unchanged
axi           db37cc4 su     +817.3    +817.3   39,964  6,376  0      5,330   changed
port          4417462 synth  +534.4    +1,113.6 14,689  3,089  23     5,509   checkers
============= ======= ====== ========= ======== ======= ====== ====== ======= ========

"comments": cmpl's folder differs from 4417462 in an elaboration check and comments; its
Compact netlist of both is the same file (``make synth SYN_CFG=compact SYN_UNIT=cmpl``,
equal checksums). "checkers": port's folder differs in its bound checker only. The rows of
commits 4417462, f55df17, 8465c9d, a37a7af, 282ca13 and 55c635f (``make synth SYN_CFG=dual SYN_UNIT=<unit>
SYN_THREADS=1``), a86619e (txoff) and e0556be (rxclass (one); both ``SYN_THREADS=2``) are of
this version's RTL but for "rxclass (one)", the classifier as one unit, which on this version
is the three units rxclass, rxclass_hash and rxem (classifier page, "Units"; their rows are of
this version) (txoff on a86619e, before its input stage's error-stop rule:
+442.5 ps as synthesized, +397.3 ps after buffering); port also meets ``port_clk0``
(+1,434.9 ps as synthesized, +1,838.3 ps after buffering, worst crossing +1,826.1 ps).

Worst paths after buffering, where recorded: regs the register read multiplexer; fm the MSI
error arbiter to the error event register; dfetch a state read to the descriptor ready; txsched
the current function register (``u_func.cur``) through the deficit update into the deficits;
txdma the cut's state (``u_jobs.u_cut.ct_state``) into the context rows' register-file read
address; rxclass (one) the register request into the RSS key image's address, then the function
table into the p2 key RAM's read address; rxclass the function table (``fm_all_func_cfg``)
through p2's decision into the exact-match key registers (``em_lk_key``); rxclass_hash the
indirection RAM's registered bank index through its bank read multiplexer to the unit's output
``hash_rxclass_ind``; rxem the lookup key input through the bucket hash into the valid-bit
select (``l1_wvalid``); txoff the keep input through the beat's
byte count and the tag-insert and template-merge adds into ``ebt_txoff_in.fb_nb``; rxparse the
L4 extension stage ``s4_ext`` to ``s5_ext``; port the parser's ready input to the RX FIFO's
register-file read enable; rxbuf the admission's
release stage (``rel_func_s0``) and the port 0 writer's replication flops (``rep_left``) into
the registered fit compares (``a_fit``); rxdma the selection's state RAM read (and the
``qm_all_qcfg`` input) into the per-function eligible counts (``elig_cnt``), as synthesized the
W row FIFO's read pointer into the row RAM's read-pending flop; cmpl the state RAM's registered read bank through the 16-bank read
multiplexer and the p1 state update into the RAM's write data (1.3 ns of it the select's buffer
tree); stats a TX error bank's RAM output through the forwarding multiplexer and the
32-bit low add into its s2 word. A negative figure as synthesized is an unbuffered fanout (such
as rxbuf's frame FIFO read pointer driving the cell RAM's address, rxem's bucket hash driving
the select of 512 rows of valid bits, and rxclass_hash's indirection write address input
driving every port's indirection RAMs).

Compact, whole block
~~~~~~~~~~~~~~~~~~~~

``make synth SYN_CFG=compact SYN_THREADS=2`` on commit 4417462 (Yosys 45 min, peak 2.2 GB,
on the shared host). RTL since: changed in regs (readies held in reset), fm (mailbox clear),
txsched, txdma and txoff (an error stop carries a large send in flight to its end; txoff also
its size cut) and rxclass (a function in reset stays a destination); see the units' rows
above and "Layout results".

=============================== =================================================================
cells                           530,472 as synthesized (91,116 flops, 213 macros); 588,923
                                after fanout buffering
macros                          9 fakeram7_128x64, 2 fakeram7_256x256, 4 fakeram7_64x25,
                                38 fakeram_32x46, 4 fakeram_64x20, 26 fakeregfile_128x64,
                                123 fakeregfile_32x46, 7 fakeregfile_64x64
area                            104,303.7 um2 as synthesized, 109,395.6 um2 after buffering
                                (macros 30,329.1 um2)
worst setup slack ``core_clk``  -1,145.0 ps as synthesized, an unbuffered fanout (the
                                exact-match engine's state ``u_rxclass.u_em.eng_q`` to its
                                ``way_valid`` flops); +253.7 ps after buffering (TNS 0), from
                                the receive DMA writer's selection set (``u_rxdma.u_sel.set_q``)
                                to its eligible count ``elig_cnt``
worst setup slack ``port_clk0`` +1,404.8 ps as synthesized, +1,660.7 ps after buffering
worst crossing path             +1,660.7 ps after buffering (into the MAC TX last flop)
=============================== =================================================================

These are figures before placement (ideal clocks, no wires); the whole block is not laid out.
This netlist is the one of the whole-block gate-level check.

Layout results
~~~~~~~~~~~~~~

``make pnr SYN_CFG=compact PNR_UNITS=<unit> SYN_THREADS=<n>`` (2 threads for regs, fm, axi,
qm, dfetch and txsched, 3 for rxparse, 4 for cmpl), one run per unit, on a host shared with other builds. State: "current", laid out
with ``syn/ebt_nic.sdc`` as it is (``core_rst_n`` timed in unit mode with the recovery and
removal checks of its tree, crossings bounded by 2,000 ps); "earlier", laid out with the
constraints before commit 11532e8, in which every reset input of a unit was a false path and
the port unit's core-to-port crossings were bounded by 3,200 ps, so that such a layout is no
sign-off with the current ones; "not laid out". "RTL since": the unit's RTL at this version
against the commit laid out ("checkers": only its bound checker differs; "netlist same": the
folder differs in an elaboration check and comments, and ``make synth SYN_CFG=compact
SYN_UNIT=cmpl`` gives the same netlist file for both). Every unit laid out passed the
check; "min" is the run time in minutes of wall clock.

========= ======= ============ ========= ====== === ======== ======== ==== ======== ===== === === ===
unit      commit  state        RTL       cells  mac cell     die      util setup    hold  DRC unr min
                               since                um2      um2      %    WC       BC
========= ======= ============ ========= ====== === ======== ======== ==== ======== ===== === === ===
regs      f55df17 current      unchanged 4,781  0   592.8    1,775.5  37.0 +752.2   +38.1 0   0   49
fm        f55df17 current      unchanged 5,647  1   1,090.8  3,149.8  37.4 +1,046.6 +32.3 0   0   30
qm        1ff63df current      unchanged 26,753 10  4,599.4  13,183.4 36.2 +234.5   +32.3 0   0   133
dfetch    e304f76 current      unchanged 24,947 8   4,872.5  14,048.4 35.9 +161.8   +6.8  0   0   132
txsched   1ff63df current      unchanged 18,841 0   2,415.6  7,056.7  36.0 +374.5   +35.7 0   0   86
txdma     8993f77 current      unchanged 49,002 10  9,358.2  26,629.7 36.1 +234.7   +21.0 0   0   222
txoff     37e5d9f current      unchanged 55,478 31  12,929.8 36,310.1 36.4 +118.4   +17.7 0   0   300
rxparse   4417462 current      unchanged 49,331 16  9,187.5  25,840.6 36.5 +381.6   +23.9 0   0   356
rxclass   --      not laid out --        --     --  --       --       --   --       --    --  --  --
rxbuf     --      not laid out --        --     --  --       --       --   --       --    --  --  --
rxdma     328b98c current      unchanged 53,917 0   7,810.7  22,264.2 36.1 +151.9   +29.3 0   0   107
txoff_sav f0b05d7 current      unchanged 10,751 0   1,572.4  4,612.9  36.4 +1,015.0 +36.6 0   0   67
cmpl      4417462 current      netlist   53,134 7   8,595.8  24,587.5 35.9 +102.9   +0.8  0   0   284
                               same
stats     --      not laid out --        --     --  --       --       --   --       --    --  --  --
axi       4417462 current      unchanged 12,561 0   1,710.1  4,833.2  37.7 +849.9   +49.0 0   0   125
port      6fa2000 current      checkers  15,953 3   3,107.8  8,972.6  36.2 +637.7   +12.4 0   0   87
========= ======= ============ ========= ====== === ======== ======== ==== ======== ===== === === ===

rxclass_hash and rxem are not laid out either. This version changed two comments of the
package after these commits. txoff_sav is the source check's tables,
instantiated in ``ebt_nic`` beside txoff (3 threads; its detailed route took 51 minutes with a
peak of 4.8 GB). qm, txsched (3 threads each, 1 h 33 min and 1 h 3 min of detailed route, peaks
10.2 and 6.4 GB) and rxdma (its detailed route on 8 threads, 1 h 37 min, peak 19.7 GB) were
laid out again for the error stop's drain (qm's engine, the acknowledgement of a stop in
txsched and rxdma) and rxdma's selection pipelining, and dfetch (3 threads; its detailed route
2 h 8 min, of which about an hour held stopped while rxdma's ran, peak 9.5 GB) for the
unsigned cache slot index of its TX eop and tso flags. rxbuf's layout (4 threads) was stopped in
its detailed route, after its global route, for the memory of those three; it is not laid
out.

port on ``port_clk0``: setup +1,632.9 ps at WC, hold +28.4 ps at BC. cmpl: its worst hold path
(+0.8 ps at BC) from the state pipeline's operation register into the state RAM's register
file; its detailed route took 1 h 58 min (violations 11,789, 1,028, 454 and 4 after its four
passes, 0 after the last repair), with a peak of 18.8 GB, and its global route 68 min, much
of both in pin access. regs' and axi's global routes show no overflow on any layer. A second detailed
route could not run beside cmpl's (the host has 24 GB): rxparse's was held stopped for 101
minutes until cmpl's had ended (its 356 minutes include them; its detailed route peaked at
18.1 GB, violations 13,117, 1,645, 939 and 4 after its passes, 0 at the end), and fm's was
stopped twice for memory and resumed from its global route afterwards (its 30 minutes are the
sum of the steps that made its layout). qm and txsched (2 threads each, the host shared with
simulation builds): qm's detailed route took 2 h 18 min with a peak of 8.7 GB (violations
6,238, 743, 416 and 4 after its passes, 0 at the end), txsched's 1 h 13 min with a peak of
6.0 GB (4,785, 478, 233, 5, 4 and 4, then 0); txsched's ran beside qm's and dfetch's. dfetch's (2 threads) took 1 h 43 min with a peak
of 9.0 GB (5,463, 492, 303 and 9, then 0); it was held stopped for 152 minutes until qm's had
ended, which its 325 minutes include.

txdma, txoff and rxdma (one detailed route at a time, each held stopped at its start until
the one before it had ended; the host shared with simulation builds): rxdma's detailed route
(8 threads) took about 1 h 12 min with a peak of 19.8 GB (violations 10,901, 916, 307 and 4
after its passes, 0 at the end; held 16 minutes), txdma's (6 threads, as txoff's) about 1 h 14 min with a peak of 18.6 GB (11,402, 966, 597
and 15, then 0; held 85 minutes), txoff's about 1 h 51 min with a peak of 20.5 GB (17,580,
2,999, 2,218, 87, 3 and 3, then 0; held 116 minutes). The minutes of rxdma and txdma are the
sums of two runs each: rxdma's layout was stopped after its global route and resumed from it
with 8 threads in place of 6, txdma's was stopped for memory after its clock tree and resumed
from it, on the same commits (the flow's own result files). Worst setup paths: txdma the job collector's allocation fields
into a port's job FIFO, txoff its TX buffer's allocation pointer to ``txoff_sav_req_valid``,
rxdma the W row FIFO's read pointer to ``rxdma_axi_w_strb``; removal of ``core_rst_n`` at the
fast corner: txdma +233.5 ps, txoff +245.0 ps, rxdma +240.7 ps. rxdma laid out on commit
013b9bd, before its drain's stale-selection rule (receive DMA writer page, "Drain"), passed
too (53,935 cells, setup +172.1 ps, hold +29.2 ps, 0 DRC, all routed; detailed route 1 h 44
min, 6 threads, peak 18.4 GB).

Gate-level results
~~~~~~~~~~~~~~~~~~

Netlists of ``make synth SYN_CFG=compact`` (whole block) or ``make synth SYN_CFG=compact
SYN_UNIT=<unit>``. Netlist commit, check (target), result:

- 4417462, reset from X of the whole block (``make gates GATES_CHECKS=xcheck``, the netlist of
  "Compact, whole block"): pass; all 37 outputs known in every bit at every sample from the
  first one after the release over 200 core cycles; compile 142 s, run 150 s.
- f087532, reset from X of units alone (``make gates GATES_CHECKS=xcheck GATES_UNITS=...``):
  pass for axi, regs, port, fm, txsched and qm. RTL since: fm, txsched and port changed (their
  netlists of 4417462 pass, below).
- 6fa2000, reset from X of port alone, the netlist of its layout (``make gates
  GATES_CHECKS=xcheck GATES_UNITS=port``): pass; 7 checked outputs known from the first sample
  after the release over 2,037 samples, the 4 outputs to rxparse unknown while their valid is
  low. RTL since: unchanged.
- 4417462, unit netlists of axi (11,743 cells, 1,968 flops), regs (4,509, 512), port (15,733,
  2,956, 3 macros), fm (4,861, 819, 1 macro), txsched (18,338, 2,121) and qm (26,223, 4,396,
  10 macros), every flop with a reset a ``DFFASRHQNx1``, every other a ``DFFHQx4``, no latch:
  reset from X of each alone (``make gates GATES_CHECKS=xcheck GATES_UNITS="axi regs port fm
  txsched qm"``): pass. Sequential models against the kit's (run by each test below): 23 cells,
  0 mismatches, 2,977 to 3,000 samples per cell; flop chains in Verilator: 17 cells, 0
  mismatches.
- 4417462 (cmpl, the netlist of its layout) and f55df17 (regs, fm, the netlists of their
  layouts), reset from X of each alone (``make gates GATES_CHECKS=xcheck GATES_UNITS=...``):
  pass; checked outputs known: cmpl 12 (8 of its 10 listed outputs to other units unknown
  while their valid is low), regs 16, fm 6; axi's and rxparse's netlists of their layouts on
  4417462 pass too (34 and 4 checked known).
- 4417462 (cmpl, axi, and port, txsched, qm of their unit runs) and f55df17 (regs, fm), the
  netlists of the layouts where the unit was laid out: tx_basic, Compact, seed 1, on the RTL
  top level with the netlists of axi, regs, port, fm, txsched, qm and cmpl (``make gates
  GATES_CHECKS=test GATES_UNITS="axi regs port fm txsched qm cmpl" GATES_OPT=-O0
  GATES_JOBS=2``, the scripts of commit b3c5676): pass; 153 TX frames and 154 TX completions
  against the model, 0 errors, 73 counters compared, 154 MSIs checked, the scapy recheck of
  the 153 frames passes; build 769 s, run 15 s. rx_basic, seed 1, on the same build: pass; 171
  RX completions, 0 errors, 121 MSIs checked. The other eight units stay RTL there.
- 4417462, tx_basic, Compact, seed 1, on the RTL top level with the netlists of axi, regs,
  port, fm, txsched and qm (``make gates GATES_CHECKS=test GATES_UNITS="axi regs port fm
  txsched qm" GATES_OPT=-O0 GATES_JOBS=2``): pass; 153 TX frames and 154 TX completions
  against the model, 0 errors, 73 counters compared, 153 MSIs checked, the scapy recheck of the
  153 frames passes, the log line for line that of the RTL top level under the same Verilator
  options (but for the simulator's report lines); build 483 s, run 49 s (45 us simulated).
  rx_basic, seed 1, on the same build (its binary run with the plusargs of ``make gates``):
  pass; 171 RX completions, 0 errors, 120 MSIs checked; run 45 s. The same tx_basic with qm
  alone, and with qm and txsched: pass. With the kit's SEQ file instead of the generated
  models, tx_basic with the qm netlist stops in its setup at 4.7 us (an AXI4-Lite write of
  ``Q_CTRL`` times out: the race above, traced to qm's context pipeline valid flops).

- This version: the netlists of qm and dfetch (commit fa509fe), txsched and txdma (8993f77)
  and rxdma (013b9bd), the netlists of their layouts or layout runs (RTL unchanged since but
  dfetch's and rxdma's),
  reset from X of each alone (``make gates GATES_CHECKS=xcheck GATES_UNITS=<unit>``): pass;
  checked outputs known: qm 12, dfetch 10, txsched 5, txdma 7, rxdma 11 (the others of each
  unit's list, outputs to other units, unknown while their valid is low). rxdma's RTL changed
  after that netlist (its drain's stale-selection rule); the netlist of its layout on
  a78ffd8 (54,845 cells as synthesized) passes the same check: 11 checked outputs known, 19 s.
  dfetch's RTL changed after its netlist (the tags' slot index, below); its netlist of
  ``make synth`` on cdd6daa passes the same check: 10 checked outputs known, 5 s.
- 37e5d9f, the netlist of txoff's layout (51,849 cells as synthesized), reset from X alone
  (``make gates GATES_CHECKS=xcheck GATES_UNITS=txoff``): pass; 6 checked outputs known from
  the first sample after the release over 2,613 samples, the 6 listed outputs of its data
  paths unknown while their valid is low (``txoff_txsched_credit`` known throughout); 14 s.
- This version (commit b9f95c0): tx_basic, Compact, seed 1, on the RTL top level with the
  netlists of axi, regs, port, fm, txsched, qm and cmpl (``make gates GATES_CHECKS=test
  GATES_UNITS="axi regs port fm txsched qm cmpl" GATES_OPT=-O0 GATES_JOBS=2``; txsched's and
  qm's the netlists of their layouts, the others from ``make synth SYN_CFG=compact
  SYN_UNIT=<unit>`` on that commit): pass, scapy recheck included; build 980 s, run 58 s.
  rx_basic, seed 1, the same way (``GATES_TEST=rx_basic``): pass; build 1,012 s, run 43 s.
- a37a7af, the netlists of dfetch (24,210 cells), txdma (47,944), txoff (51,849) and rxdma
  (54,845) of ``make synth SYN_CFG=compact SYN_UNIT=<unit>``; tx_basic, Compact, seed 1, with
  one of them at a time (``make gates GATES_CHECKS=test GATES_UNITS=<unit> GATES_OPT=-O0
  GATES_JOBS=2``): txdma, txoff and rxdma pass (builds 228 to 242 s, runs 13 to 14 s); dfetch
  fails as the four joined did (the netlists of their layouts, on commit 073b600): the ordering
  monitor stops the run at 2.8 us on the second MSI of function 1's vector 0 (AW valid at
  cycle 1,396) with one completion entry of its queues answered. Vector 0 is both queue 0's
  and the function's event vector, and the count rule counts function events too.
- Cause, found with the shadow check on a37a7af (``GATES_CHECKS=shadow GATES_UNITS=dfetch``,
  dfetch_compact): the dfetch netlist's first output difference at 748 ns, the large-send flag
  of a TX availability (RTL 1, netlist 0), then descriptor responses to txdma answered empty;
  with the netlist in place of the RTL the unit test stops on an unexpected queue error (bad
  descriptor). In tx_basic with the netlist beside the RTL of the top level (``make gates
  GATES_CHECKS=test GATES_SHADOW=1 GATES_UNITS=dfetch``): fail, the first difference at
  2,296 ns (cycle 1,129 of the testbench count), a descriptor response to txdma answered
  empty, 29,165 in all; build 199 s. The descriptor tags' eop and
  tso flags of cache slots 8 to 15 were never set in the netlist: their slot index was a size
  cast of a signed ``int`` sum, itself signed, so slots 8 to 15 were negative indices. Verilator
  took them as unsigned; slang, which the flow reads, and Icarus follow the language and drop
  the writes. A packet ending in those slots then looked unfinished, and a queue with 16 such
  descriptors cached is stopped as too long. The same RTL is in Dual (four lanes, slots 8 to 15
  alike) and in the netlist of dfetch's layout (fa509fe). The slot index is unsigned on
  cdd6daa (``ebt_dfetch_tags``); a search of the RTL finds no other size cast of a signed
  expression used as an index.
- cdd6daa, the dfetch netlist (24,617 cells, +482.2 ps as synthesized, +324.2 ps buffered) with
  the a37a7af netlists of txdma, txoff and rxdma (their RTL unchanged since): the shadow check
  of dfetch, txdma and txoff (``make gates GATES_CHECKS=shadow GATES_UNITS="dfetch txdma
  txoff"``): pass, no output different over each unit's Compact unit test (17, 19 and 13
  outputs; 49, 113 and 372 s; dfetch's unit test also on seeds 2 to 5, no difference);
  tx_basic with dfetch's netlist alone: pass (build 162 s, run 13 s); tx_basic, Compact, seed
  1, with the four joined (``make gates GATES_CHECKS=test GATES_UNITS="dfetch txdma txoff
  rxdma" GATES_OPT=-O0 GATES_JOBS=2``): pass; 153 TX frames and 154 TX completions against the
  model, 0 errors, 73 counters compared, 154 MSIs checked, the scapy recheck of the 153 frames
  passes; build 1,230 s, run 20 s. rx_basic, seed 1, on the same build (its binary run with
  the plusargs of ``make gates``): pass; 171 RX completions, 0 errors, 121 MSIs checked; run
  20 s. tx_basic and rx_basic on seeds 2 and 3 of the same build: pass. The four netlists
  beside the RTL of the top level (``make gates GATES_CHECKS=test GATES_SHADOW=1
  GATES_UNITS="dfetch txdma txoff rxdma"``): tx_basic passes with no output of any of the
  four different from its RTL's (17, 19, 13 and 24 outputs compared); build 982 s, run 30 s;
  rx_basic on the same build likewise.
- This version's layouts: the netlists of qm and txsched (commit 1ff63df), rxdma (328b98c)
  and dfetch (e304f76), each the netlist of its layout of this version, reset from X alone
  (``make gates GATES_CHECKS=xcheck GATES_UNITS="qm txsched rxdma dfetch"``): pass; checked
  outputs known: qm 12, txsched 5, rxdma 11, dfetch 10; 6, 5, 13 and 5 s. tx_basic, Compact,
  seed 1, on the RTL top level with the layout netlists of dfetch and rxdma and the a37a7af
  netlists of txdma and txoff (their RTL unchanged since) joined (``make gates
  GATES_CHECKS=test GATES_UNITS="dfetch txdma txoff rxdma" GATES_OPT=-O0 GATES_JOBS=3``, on
  commit 040b8b7): pass; build 1,241 s, run 18 s. rx_basic on that build
  (``GATES_TEST=rx_basic``, which built again: 944 s): pass, run 21 s.

Run records
-----------

What was run and what was not; the figures are in Results, each with its commit.

- ``make synth SYN_CFG=compact SYN_UNIT=<unit>`` and ``SYN_CFG=dual``: every unit, each on the
  commit of its row ("RTL since" says whether it is of this version's RTL).
- ``make synth SYN_CFG=compact`` (whole block): on commit 4417462.
- ``make synth SYN_CFG=dual`` (whole block): not run. Dual-100G Server is synthesized unit by
  unit only.
- ``make size``: Compact on commit 4417462, Dual on commit 651a205; a Dual run on 4417462 was
  stopped unfinished, the shared host's free memory under 4 GB.
- ``make pnr SYN_CFG=compact``, one unit per run: with the current constraints regs, fm,
  qm, dfetch, txsched, txdma, txoff, txoff_sav, rxparse, rxdma, cmpl, axi and port on their
  RTL of this version (qm, txsched, rxdma and dfetch laid out again for this version's
  repairs; earlier layouts of them passed on their earlier RTL); rxbuf (stopped in its
  detailed route for memory, then not resumed) and stats not laid out; rxclass as one unit
  (105,610 cells) was over the unit limit, and its three units of this version (rxclass,
  rxclass_hash, rxem) are not laid out. The layouts of rxdma (a78ffd8) and txdma were each
  stopped once and resumed from the flow's results of their stopped run; rxdma's of 328b98c
  was run to its global route, then to its end by ``make pnr`` (a second flow started in the
  same folder by mistake ran its detailed placement again beside the first and failed; the
  first flow's placement, which its clock tree and global route had used, was put back as
  that stage's result before the rest ran), and the detailed routes of
  qm, rxdma and dfetch of this version were held stopped (SIGSTOP) while another ran, for
  memory. The target has not been run over every unit with the current
  constraints, so Compact has not passed ``make pnr``. A detailed route of
  50,000 cells peaks near 19 GB, so on the project's 24 GB host the large units lay out one
  at a time, about five hours each with the host shared.
- Hold at the fast corner and the recovery and removal checks: in the layout check only (the
  synthesis reports give setup at the slow corner on data pins).
- ``make gates``: the reset from X of the whole block on commit 4417462; of unit netlists alone
  as in "Gate-level results"; the top-level test with unit netlists joined as in "Gate-level
  results"; the shadow check on dfetch, txdma and txoff only, and ``GATES_SHADOW=1`` with
  those and rxdma only (the other units' netlists of this version not made). The top-level test on the whole-block netlist was started on commit
  4417462 and stopped after 90 minutes in Verilator's front end (5 GB, no C++ written yet), its
  memory needed by a layout; so a whole synthesized netlist passing a top-level test is not
  shown.
