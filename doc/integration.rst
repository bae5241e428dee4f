Integration guide
=================

Top level
---------

``ebt_nic #(parameter int unsigned CfgSel = 0)``: ``CfgSel`` 0 selects Dual-100G Server, 1
selects Single-25G Compact (``ebt_cfg_pkg::ebt_cfg_sel_e``). Derived figures below:
``NumPorts`` (2 / 1), ``DataW`` (512 / 128), ``RegAddrW`` = 12 + log2(functions) (18 / 14).

Ports
-----

=================================== ====== ======================================== ==============================
port                                dir    width                                    meaning
=================================== ====== ======================================== ==============================
core_clk                            in     1                                        core clock, 500 MHz
core_rst_n                          in     1                                        core reset, active low, async
port_clk                            in     NumPorts                                 Ethernet port clocks, 312.5 MHz
port_rst_n                          in     NumPorts                                 port resets, active low, async
m_axi_aw{valid,ready}               out/in 1                                        AXI4 manager write address
m_axi_awid / awaddr / awlen         out    8 / 64 / 8
m_axi_awsize / awburst              out    3 / 2                                    full beat / INCR
m_axi_awcache / awprot              out    4 / 3                                    0011 (modifiable, bufferable) / 000
m_axi_awuser                        out    16                                       stream ID of the function
m_axi_w{valid,ready}                out/in 1
m_axi_wdata / wstrb / wlast         out    DataW / DataW/8 / 1
m_axi_b{valid,ready}                in/out 1
m_axi_bid / bresp                   in     8 / 2
m_axi_ar{valid,ready}               out/in 1                                        AXI4 manager read address
m_axi_arid / araddr / arlen         out    8 / 64 / 8
m_axi_arsize / arburst              out    3 / 2
m_axi_arcache / arprot              out    4 / 3
m_axi_aruser                        out    16
m_axi_r{valid,ready}                in/out 1
m_axi_rid / rdata / rresp / rlast   in     8 / DataW / 2 / 1
s_axil_aw{valid,ready}              in/out 1                                        AXI4-Lite subordinate
s_axil_awaddr / awprot              in     RegAddrW / 3
s_axil_w{valid,ready}               in/out 1
s_axil_wdata / wstrb                in     32 / 4
s_axil_b{valid,ready}               out/in 1
s_axil_bresp                        out    2
s_axil_ar{valid,ready}              in/out 1
s_axil_araddr / arprot              in     RegAddrW / 3
s_axil_r{valid,ready}               out/in 1
s_axil_rdata / rresp                out    32 / 2
mac_tx_tvalid / tready              out/in NumPorts                                 per port, port_clk[p]
mac_tx_tdata / tkeep                out    [NumPorts][DataW] / [NumPorts][DataW/8]
mac_tx_tlast / tuser                out    NumPorts                                 tuser = abort, with tlast
mac_rx_tvalid                       in     NumPorts                                 per port, port_clk[p], no tready
mac_rx_tdata / tkeep                in     [NumPorts][DataW] / [NumPorts][DataW/8]
mac_rx_tlast / tuser                in     NumPorts                                 tuser = frame error, with tlast
=================================== ====== ======================================== ==============================

``m_axi_*`` and ``s_axil_*`` are in the ``core_clk`` domain; ``mac_tx_*`` and ``mac_rx_*`` of
port ``p`` are in the ``port_clk[p]`` domain. The MAC adds the FCS on transmit and checks and
strips it on receive; frames on both streams have no FCS. ``tkeep`` is contiguous from lane 0
and all ones on every beat but the last. The MAC delivers RX frames at no more than the line
rate (preamble and inter-frame gap included); the core side drains the port FIFO faster.

Resets
------

Each reset input is asynchronous and active low; the block synchronizes it into each clock
domain it reaches (asynchronous assertion, release on the second edge of that domain's clock,
through the common reset synchronizer). Three uses are specified:

Power-up
  Assert ``core_rst_n`` and every ``port_rst_n`` together, with the clocks running, for at
  least two cycles of the slowest clock; release them in any order.

Port reset alone
  ``port_rst_n[p]`` asserted and released while ``core_rst_n`` stays high. The MAC of port
  ``p`` is reset with it. Frames in flight on that port (in its FIFOs, at its MAC) are lost,
  on that port only, and not counted, with one exception: a received frame of which the
  receive parser has taken at least one beat, and not its last, when the reset reaches the
  core side is ended by the port's closing beat (:doc:`unit_port`, "Resets") and goes on
  through the receive path cut, its bytes so far and one zero byte, with the FCS-error flag
  (completion flag 6). Classified and admitted like any other frame, it is delivered with that
  flag and counted as a received packet and an RX error of its function and queue; a function
  that discards errored frames (FN_CFG) drops it instead, counted as an RX drop. After the
  release a frame the MAC starts is received whole if it starts no earlier than 5 port cycles
  plus 4 core cycles after ``port_rst_n[p]`` rises (8 port cycles at the reference clocks); an
  earlier one is dropped whole and not counted (:doc:`unit_port`, "Resets").

  The core-domain logic, which runs on through a port reset, sees that reset synchronously
  to ``core_clk``: its assertion and its release each take effect at a ``core_clk`` edge.

Core reset alone
  ``core_rst_n`` asserted for at least two ``core_clk`` cycles and released, while
  ``core_clk`` and every ``port_clk`` run, every ``port_rst_n`` stays high, and the MACs are
  not reset: they keep sending on RX and keep taking beats on TX. Every core-domain unit
  returns to its power-up state (queues disabled, counters zero, the function table and
  every register at its reset value; the register port answers once the units' clear walks
  have ended, below): software sets the block up again, as after power-up.
  On each port's MAC streams:

  * TX. A frame of which the MAC has been offered at least one beat, and not its last, when
    the reset reaches the port domain is ended by one closing beat: ``tlast`` and
    ``mac_tx_tuser`` set, ``tkeep`` lane 0 only, ``tdata`` zero. The MAC discards a frame
    whose last beat has ``tuser`` set (it does not send it, or ends it on the wire with a
    bad FCS). The closing beat is offered from the edge after the port domain sees the
    reset, 3 to 4 ``port_clk`` cycles after ``core_rst_n`` falls, or, when the MAC has not yet
    taken the beat already offered, from the edge at which it takes it; until then the MAC
    goes on receiving the frame's beats already in the port FIFO; it is held until ``tready``, also after the reset has
    ended, and no beat of another frame comes before it.
    A frame of which no beat has been offered is lost whole; a frame whose last beat has been
    offered is sent whole. Every beat offered is held unchanged until ``tready``, across the
    reset too. ``mac_tx_tuser`` is set on no other beat.
  * RX. A frame the MAC is delivering when the reset reaches the port domain, or whose first
    beat arrives while the port side is held in reset, is dropped whole: none of its beats
    reaches the receive path, so no frame is ever delivered joined across the reset. Frames
    whose first beat the MAC presents once the port side has left the reset, about 4 core
    cycles plus 2 ``port_clk`` cycles after the rise of ``core_rst_n``, go to the receive
    path whole, where they are classified and admitted as after power-up. Frames dropped this way are not counted:
    the port FIFO's drop count counts frames refused for want of room, and the core's
    counters restart from zero with the reset.
  * Nothing is required of the MAC around a core reset: it needs no pause after it.

  TX frames in the block (TX buffer, FIFO) and RX frames not yet written to host memory are
  lost; no completion is written for them.

  The port-domain logic, which runs on through a core reset, sees that reset synchronously
  to ``port_clk``: its assertion and its release each take effect at a ``port_clk`` edge.

Register port after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Registers whose storage is a RAM (which has no reset) return to their reset value by a
clear walk after the release of ``core_rst_n`` (power-up, or core reset alone): the unit
writes the reset value into one RAM word per cycle from the first cycle after the release
and holds back, meanwhile, the register requests that need the RAM. The AXI4-Lite port keeps
taking accesses (up to four open) but answers them in order, so every access behind a held
one waits for it as well. The walks, in core cycles from the release:

======== ===================================== ======================== ======= =======
unit     registers held back                   walk                     Dual    Compact
======== ===================================== ======================== ======= =======
rxclass  RSS_KEY, RSS_IND, RSS_COMMIT of       functions in turn,       4,160   44
         function ``f``: until ``f``'s own     ``words + 1`` each
         walk has ended (``(f + 1)`` x         (``words`` = max(RSS
         ``(words + 1)``)                      table / 2, 10))
fm       every fm register (0x040-0x0FF,       functions x 32           2,048   128
         0x840-0x87F, 0x980-0x9FF)
qm       every qm register (0x000-0x03F)       2 x queues each way      2,048   16
stats    counter reads                         queues each way          1,024   8
cmpl     MSI_ADDR_LO/HI, MSI_DATA, MSI_CTRL    functions x 16           1,024   64
======== ===================================== ======================== ======= =======

Other registers are flops with their reset value, or RAM words behind a valid bit per word
or entry that resets (the source address check table, the exact-match operands, entries and
hit counts, the MAC/VLAN filter entries), and need no walk. An access presented at the
release (as below) is therefore answered within 4,192 core cycles on Dual-100G Server (the last
function's RSS walk, plus the register path) and within 160 on Single-25G Compact (fm's
walk, plus the register path); accesses behind it are answered in order after it. An RSS
access of a function already cleared, taken while a later function's walk runs, pauses that
walk for one cycle. A host bridge's completion time-out must allow for this wait, or
software waits that long after the release before its first access.

The AXI4-Lite readies (``s_axil_awready``, ``wready``, ``arready``) are low while the
block is held in reset and rise at the first ``core_clk`` edge after the reset synchronizer's
release, that is after the third rising edge that follows the rise of ``core_rst_n``. An
access presented earlier, as the AXI protocol allows from the first edge after the release,
waits with its valid high and is taken at the fourth edge (:doc:`unit_regs`).

The top-level test ``mbox_reset`` reads RSS_KEY[0] of the last function and then FN_STATUS
from the third edge after each release and checks both answers against the bound above
(figures: verification page, "Tests"); with ``+first_lag=0`` it presents the read one edge
earlier, at the second edge, where the port must hold it.

Outputs after reset
~~~~~~~~~~~~~~~~~~~

Every output of the block is 0 or 1 in every bit once the reset of its clock domain has
been asserted (at power-up: ``core_rst_n`` and ``port_rst_n`` together, as above), whatever
state the flops and RAMs started in, and after the release while the inputs are known:

* Valids and readies (``m_axi_awvalid``, ``wvalid``, ``arvalid``, ``bready``, ``rready``,
  ``s_axil_awready``, ``wready``, ``bvalid``, ``arready``, ``rvalid``, ``mac_tx_tvalid``)
  and ``mac_tx_tlast``, ``mac_tx_tuser``, ``s_axil_bresp``, ``s_axil_rresp`` come from
  registers with a reset value (control state). ``m_axi_bready`` and ``m_axi_rready`` are
  0 in reset and 1 from the first cycle after it.
* The information fields of each channel are zero while the channel's valid is low: AW
  (``m_axi_awid``, ``awaddr``, ``awlen``, ``awuser``), W (``m_axi_wdata``, ``wstrb``,
  ``wlast``), AR (``m_axi_arid``, ``araddr``, ``arlen``, ``aruser``), AXI4-Lite R
  (``s_axil_rdata``) and MAC TX (``mac_tx_tdata``, ``mac_tx_tkeep``). The registers that
  hold them are datapath registers without a reset; each field leaves the block through an
  AND with its valid, which is a register with a reset (on AXI4-Lite R, the valid is decoded
  from reset registers), so the output path adds one gate after the register. While valid
  is high the fields are the registers' values, held unchanged until the handshake.
* ``m_axi_awsize``, ``awburst``, ``awcache``, ``awprot`` and their AR counterparts are
  constants.

The integrator may therefore sample any output, not only the handshakes, from reset on
(for example in an X-checking simulation or a protocol monitor that checks every field).
The check is the gate-level reset from X of the implementation page ("Gate-level checks").

File lists
----------

``rtl/ebt_nic.f`` lists every RTL file in compile order (packages, common cells, units, top).
``rtl/ebt_nic_dual.f`` and ``rtl/ebt_nic_compact.f`` add the configuration parameter for
Verilator-style tools.

Software driver
---------------

``sw/ebt_drv.h`` and ``sw/ebt_drv.c`` are a small C99 driver over the generated register
header ``sw/ebt_regs.h`` (:doc:`registers`). Every register and host-memory access goes
through an access layer of four callbacks (``ebt_io_t``: register read and write, memory
write and read), so the same code runs on hardware and in the testbench. The driver keeps no
global state: a device handle (``ebt_dev_t``) and one handle per queue (``ebt_queue_t``).
Every call returns ``EBT_OK`` (0) or a negative code: ``EBT_E_TIMEOUT`` (a polled register
never reached its state within ``EBT_POLL_LIMIT`` reads), ``EBT_E_RESP`` (SLVERR or DECERR),
``EBT_E_ARG``, ``EBT_E_BUSY`` (ring or mailbox full), ``EBT_E_EMPTY``, ``EBT_E_QERR``,
``EBT_E_FULL`` and ``EBT_E_NOENT`` (filter commands). A register write callback must return
only after the write's response.

========================== ==================================================================
call                       what it does
========================== ==================================================================
``ebt_init``               reads NUM_FUNC (functions, ports, queues per direction)
``ebt_reg_rd/_wr``         one register of a function's page
``ebt_fn_setup``           PF: a function's TX and RX queue ranges, stream ID, RX discard,
                           enable
``ebt_msi_setup/_mask``    a function's MSI vector (address, data, mask)
``ebt_event_vec``          a function's vector for function events
``ebt_q_setup``            queue setup sequence of :doc:`host_interface` (rings, vector,
                           moderation, port or buffer size), waits for Q_STATUS.enabled (the
                           configuration in every unit)
``ebt_q_disable``          disable and wait for Q_STATUS.drained
``ebt_q_status``           Q_STATUS of a queue
``ebt_tx_post``            a packet's TX descriptors (1 to 16 buffers) with the offload
                           request of its first descriptor: IPv4 header checksum, L4
                           checksum, VLAN insertion (TCI), TSO (MSS, header length);
                           arguments are checked before any descriptor is written
``ebt_tx_doorbell``        TXDB with the producer index
``ebt_rx_post/_doorbell``  RX buffers (64-byte aligned) and RXDB
``ebt_cq_poll``            the next completion by its phase bit; frees TX descriptors
``ebt_cq_doorbell``        CQDB with the consumer index, optionally re-arming
``ebt_mbox_send/_recv``    mailboxes, PF side or function side
``ebt_flr``                function-level reset by the PF or by the function, waits for done
``ebt_stats_rd64``         a 64-bit counter, low word first
``ebt_port_nodest``        PF: a port's frames dropped for want of a destination
                           (STATS_PORT_NODEST)
``ebt_rss_set``            a function's RSS key (40 bytes) and indirection table (the
                           configuration's entries: 128 Dual, 16 Compact): key and table
                           written into the shadow copy, RSS_COMMIT, then RSS_CTRL.enable
                           (cleared first when the call disables RSS); every frame uses the
                           old or the new key and table, never a mix
``ebt_rss_enable``         RSS_CTRL.enable alone
``ebt_rx_defq``            PF: a function's default RX queue (RX_DEFQ)
``ebt_rx_miss``            PF: filter miss policy (PF default queue or drop)
``ebt_filt_add/_del``      PF: a MAC/VLAN filter command; waits for FILT_CMD busy low and
                           returns the slot, or ``EBT_E_FULL`` / ``EBT_E_NOENT``. An add of a
                           key already present updates its function map in place (the block
                           has no duplicate status)
``ebt_txs_set``            PF: a function's TXS_RATE (or unlimited), TXS_BURST and TXS_WEIGHT
                           on a port
``ebt_txs_period``         PF: a port's refill period (TXS_PERIOD)
``ebt_rxb_pool_size``      PF: cells of the common pool (RXB_POOL_SIZE)
``ebt_rxb_set``            PF: a function's guaranteed quota and pool limit
``ebt_rxb_use``            PF: a function's cells charged to its quota and to the pool
``ebt_rxb_totals``         PF: RXB_FREE and RXB_POOL_USED
``ebt_sav_set``            PF: a function's source check (enable, untagged allowed, up to four
                           MACs and four VLAN IDs); an entry is invalidated before it is
                           rewritten, SAV_CTRL written last when the check is on
========================== ==================================================================

The register map has no per-type RSS hash enables: RSS_CTRL.enable is the only control
(TCP and UDP frames that are not fragments are hashed with their ports, other IPv4 and IPv6
frames over their addresses). The driver does not know the RSS table size of the
configuration from NUM_FUNC; the caller passes the number of entries. ``make lint-c``
compiles the driver as C99 with ``-Wall -Wextra -Werror -pedantic``. Tests ``drv`` (setup,
mailboxes, traffic, reset) and ``drv_steer`` (RSS, filter, receive buffer, scheduler, source
check, large sends) run the driver against the RTL through DPI-C (:doc:`verification`).
