Port FIFOs and MAC adapters (port)
==================================

``ebt_port`` (``rtl/port``, one instance per Ethernet port) is the only logic with a port-clock
side. It moves whole TX frames from txoff (``core_clk``) to the MAC TX AXI4-Stream
(``port_clk``) and RX frames from the MAC RX AXI4-Stream to rxparse, through the common cell
``ebt_async_fifo``, and counts RX frames dropped for want of room. Channels: ``txoff_port_*``
and ``port_rxparse_*`` as in :doc:`interfaces` ("Transmit path", "Receive path"); the MAC
streams as in :doc:`integration`.

Files: ``ebt_port.sv`` (resets, FIFOs, wiring), ``ebt_port_tx_core.sv`` (core-side TX
adapter), ``ebt_port_tx_mac.sv`` (port-side TX adapter: output register and closing beat),
``ebt_port_rx_mac.sv`` (port-side RX adapter), ``ebt_port_rx_core.sv`` (core-side RX
adapter), ``ebt_port_drop_cnt.sv`` (drop count crossing), ``ebt_port_chk.sv`` and
``ebt_port_bind.sv`` (assertions).

Block diagram
-------------

::

   core_clk                                          port_clk
   txoff_port_* --> tx_core --> [ async FIFO, 16 x {data, keep}, last ] --> tx_mac --> mac_tx_*
   port_rxparse_* <-- rx_core <-- [ async FIFO, packet mode,           ] <-- rx_mac <-- mac_rx_*
                                  [ 2^k x {err, data, keep}, last      ]
   port_stats_rx_drop <-- binary, pulse <-- ebt_sync <-- Gray counter <-- wr_drop_pulse

Widths: an entry is ``data_w + data_w/8`` bits plus ``last`` (TX) and one more bit (``err``) on
RX.

Transmit
--------

txoff releases a frame only when it is whole in the TX buffer and then sends it at one beat per
cycle, so the FIFO runs cut-through: its core side writes faster than the port side reads
(500 MHz against 312.5 MHz), and once a frame's first beat is visible to the port side every
later beat is there in time. 16 entries cover the pointer crossing at full rate.

The port-side adapter ``ebt_port_tx_mac`` drives the MAC stream from an output register
(valid, last and tuser reset with the port; data and keep with a load enable and no reset),
loaded from the FIFO whenever it is empty or the MAC takes its beat (``fifo_ready = !valid ||
tready``, so the register adds one port cycle and no bubble). Every beat offered to the MAC
is therefore a flop output, held until ``tready`` whatever the resets do, as the
integration page's "Core reset alone" requires. ``mac_tx_tuser`` is the stream's abort bit:
it is set only on the closing beat of a frame cut by a link reset (below), always with
``tlast``. A frame from txoff never needs it otherwise: with whole frames from a faster
clock the FIFO cannot underrun inside a frame.

Receive
-------

The MAC has no tready, so the FIFO's write side never stalls. In packet mode a frame whose
first beat finds fewer free entries than a maximum frame (``ceil(max_frame_bytes / beat)``: 24
beats on Dual, 96 on Compact) is dropped whole: no beat of it is written, and the FIFO pulses
``wr_drop_pulse`` once. The FIFO holds a maximum frame plus at least 32 beats (64 entries on
Dual, 128 on Compact) so that rxparse may stall for a few tens of cycles without a drop. The
core side drains faster than the line, so drops happen only while rxparse is stalled for long
(or the core is held in reset). ``port_rxparse_err`` on the last beat is the MAC's ``tuser``
on its last beat, or the FIFO's cut of a frame longer than the room it found (a frame longer
than the maximum), so such a frame reaches rxparse whole in length up to the cut and flagged.

Drop count crossing
-------------------

Each drop steps an 8-bit Gray-coded counter in the port domain (at most one step per port
cycle); it crosses through ``ebt_sync``, the core side converts it to binary and emits one
``port_stats_rx_drop`` pulse per cycle while its own count lags, so every dropped frame gives
exactly one core pulse, 3 to 4 core cycles later. ``ebt_pulse_sync`` is not used: it needs
four destination cycles between pulses, and one-beat frames can be dropped on consecutive
port cycles. The 8-bit count covers a backlog of 255 drops; frames arrive at no more than
149 M/s per port and the core emits 500 M pulses/s.

Resets
------

``core_rst_n`` and ``port_rst_n`` each pass through ``ebt_rst_sync`` into their own domain,
where they reset every flop of ``ebt_port`` (asynchronous assertion). Running logic of one
domain sees the other domain's reset only as a level through ``ebt_sync`` (the port reset
in the core domain, the core reset in the port domain), so it changes at that logic's own
clock edges, on assertion and on release: a port reset alone never changes a core-domain
flop or reset pin between ``core_clk`` edges, and a core reset alone never does so to a
port-domain one. Both FIFOs and the drop counter take link resets built from those levels,
one per side, in a fixed order: a FIFO's reader side is reset first, its writer side
afterwards, and the reader leaves the reset only once the writer has been seen in it.

=================== ============== ====================================================
link reset          domain         reset when
=================== ============== ====================================================
``port_link_rst_n`` port           TX FIFO read side, TX adapter: a flop, cleared by
                                   the port reset or by the core reset seen in the port
                                   domain; set again once that is gone and
                                   ``tx_wr_rst_n`` has been seen low
``tx_wr_rst_n``     core           TX FIFO write side, core TX adapter:
                                   ``port_link_rst_n`` through ``ebt_sync``
``core_link_rst_n`` core           RX FIFO read side, core RX adapter, drop count's core
                                   side: a flop, cleared by the core reset or by the
                                   port reset seen in the core domain; set again once
                                   that is gone and ``rx_wr_rst_n`` has been seen low
``rx_wr_rst_n``     port           RX FIFO write side, RX adapter, drop count's port
                                   side: ``core_link_rst_n`` through ``ebt_sync``
=================== ============== ====================================================

A writer-side reset is the reader's reset synchronized into the writer's domain by an
``ebt_sync`` without a reset of its own, so no reset reaches a writer side before its reader:
a running reader never sees the writer's Gray pointer (or the drop count) return to zero,
which would make it read stale entries (or emit false drop pulses). Because the reader waits
for the writer, the two sides are in reset together in every episode, whatever the clock
ratio and however short the reset. The writer side follows the reader's release two or
three of its own cycles later; a writer side released while the reader is still in reset
sees an empty FIFO. Both clocks must run during every reset (as the integration page's
resets require): the writer synchronizers take their value from the clock. Two resets of
the link closer together than the return of the previous release (about three cycles of
each clock) are not covered by the ordering argument.

Timing of the reset paths (unit mode of the constraints): ``port_rst_n`` reaches only the
port reset's ``ebt_rst_sync`` (a false path), and ``core_rst_n`` only the core reset's; every
other reset pin in the unit is driven by a flop of its own domain (a synchronizer output or
a link reset flop), so its recovery and removal are timed against that domain's clock, and
the only core-to-port and port-to-core paths into reset logic end at ``ebt_sync`` inputs
(bounded by the crossing's maximum delay).

Latencies, from the reset input's edge: a port reset alone resets the core side 3 to 4
``core_clk`` cycles after ``port_rst_n`` falls (synchronizer and link reset flop) and the TX
FIFO's core side 2 to 3 cycles after that; a core reset alone resets the port side 3 to 4
``port_clk`` cycles after ``core_rst_n`` falls (the core reset's synchronizer asserts at once,
then the port synchronizer and link reset flop). On release, the port adapters leave their
own reset two port cycles after ``port_rst_n`` rises; the RX writer side (the RX adapter) leaves
it once the core side has seen the release and left its own (about four core cycles and two
port cycles later), so frames the MAC starts before that are dropped whole.

A port reset or a core reset therefore empties the port's FIFOs and loses the frames in them.
Each adapter is reset by its own domain's reset and sees its link reset as an input, so it
keeps frame boundaries across a link reset caused by the other domain:

* TX (core side): while the link is in reset, and for the rest of any frame a link reset cut,
  txoff's beats are taken and discarded, so txoff never stalls and the MAC never receives a
  frame without its start.
* TX (port side): ``tx_mid`` is set while the output register's last loaded beat was not a
  frame's last, that is, while the MAC is inside a frame or is being offered a beat of one.
  When the link reset is asserted in the port domain with ``tx_mid`` set (a core reset alone:
  a port reset resets the adapter and the MAC together), the FIFO is no longer read and the
  adapter owes a closing beat: ``tdata`` zero, ``tkeep`` lane 0, ``tlast`` and ``tuser`` set.
  It is loaded at the first edge at which the output register is free (at once, or when the
  MAC takes the beat it is being offered), stays owed after the link reset ends, and the
  FIFO waits until it is loaded. The MAC discards the frame.

  The link reset reaches the port domain at a ``port_clk`` edge (a core reset alone), so the
  FIFO's read outputs and the reset level change only at edges; the decision to close is
  taken at the edge after the reset is seen, from the reset level, and the beat already in
  the register is never changed. Until the port side sees the core reset (3 to 4 port
  cycles), the MAC goes on receiving the frame's beats already in the FIFO (the FIFO's
  write side is not reset before its read side).
* RX (port side): a frame in progress when the link reset asserts, or arriving while it is
  held, is not written into the FIFO.
* RX (core side): a frame that rxparse has partly received when the link reset asserts is
  ended by one closing beat (``keep`` lane 0, data zero, ``last`` and ``err``); it stays owed
  until rxparse takes it, and the FIFO waits meanwhile.

Outputs after reset: the port-side TX adapter's ``tvalid``, ``tlast``, ``tuser`` and frame
state are reset by the port reset; its data and keep register has a load enable and no
reset. ``mac_tx_tdata`` and ``mac_tx_tkeep`` are that register while ``mac_tx_tvalid`` is high
and zero while it is low (an AND with the ``tvalid`` flop), so every MAC TX output is known
from the port reset on (:doc:`integration`, "Outputs after reset"). An offered beat is held
unchanged until ``tready``: the register only loads when the output is free.

Integration rule: after a port reset, a frame the MAC starts is received whole if it starts
no earlier than 5 port cycles plus 4 core cycles after ``port_rst_n`` rises (the RX writer
side's release above; 8 port cycles at 312.5 MHz against a 500 MHz core); an earlier one is
dropped whole, not counted. The port adapters leave their own reset two port cycles after
``port_rst_n`` rises.

Frames dropped or lost at a reset are not counted as drops. A core reset alone is specified
in :doc:`integration`, "Resets": TX frames cut at the MAC end with the closing beat above;
RX frames that overlap the link reset are dropped whole by the port-side RX adapter.

Latency
-------

TX: 5 to 7 port cycles from a txoff beat to the MAC (write, two synchronizer stages, read,
output register); 7 to 9 on Dual, whose TX FIFO storage is a two-clock RAM with a prefetch
stage. RX: 5 to 7
core cycles from a MAC beat to rxparse (the RX FIFO storage is a two-clock RAM in both
configurations). Outside the FIFO the RX path is combinational; the TX path adds
the port-side output register.

Assertions
----------

``ebt_port_chk``: rxparse payload held until ready (outside a link reset); MAC TX valid and
payload (data, keep, last, tuser) held until tready outside a port reset, so across a core
reset too; ``err`` only with ``last``; ``mac_tx_tuser`` only with ``tlast``, ``tkeep`` lane 0
and ``tdata`` zero, and only when the adapter owed a closing beat in the cycle it was loaded;
the FIFO is not read while a closing beat is owed; a closing beat is owed only inside a frame.
Link reset order, for the TX and the RX FIFO: a writer side falls only while its reader side
is in reset, and a reader side is released only after its writer side was seen in reset since
the reader's fall. ``ebt_port_bind`` binds the common cell's checker to both FIFOs with each
write source's own reset (TX: the core reset of txoff; RX: the port reset of the MAC adapter),
so a stalled TX write must stay offered, payload held, outside those resets.

Tests
-----

``dv/unit/port`` (Dual, port clock 312.3 MHz against a 500 MHz core), ``port_fast`` (Dual,
port clock 732 MHz, faster than the core), ``port_compact`` and ``port_compact_fast``
(Compact), ``port_reset`` (Dual, ``port_rst_n`` asserted for 20 core cycles under traffic),
``port_reset_mid`` (Dual, the same reset asserted in the cycle rxparse takes a beat of a
frame that is not its last, so that the core side must end that frame with its closing
beat), ``port_core_reset`` (Dual, ``core_rst_n`` alone asserted for 20 core cycles under
traffic, from a cycle in which the MAC is inside an RX frame and has taken a beat of a TX
frame that is not its last; the txoff and rxparse models are reset with the core and
abandon their frames).
Each sends 400 random TX frames (1 byte to the maximum frame, whole, one beat per cycle once
started) against random MAC tready (75 %), and 400 random RX frames from a MAC model paced at
60 % of the port clock with ``tuser`` on the last beat of 10 %, with random rxparse ready
(80 %) and one rxparse stall of 1,500 cycles. Checks, from the frames sent: TX frames arrive
whole and in order; with a faster core, no gap inside a frame; RX frames arrive whole, in
order and with their error flag, or are dropped whole; the number of dropped frames equals the
number of ``port_stats_rx_drop`` pulses; the stall drops at least one frame; with a faster core
no frame is dropped outside the stall. With the reset, only frames overlapping the reset may be
lost, and a frame that arrives in part around it must be closed with ``err`` (the MAC model
starts again four port cycles after the reset, before the integration rule above allows, so
a frame it starts then may be dropped whole, counted as lost at the reset); port_reset_mid
requires at least one such closed frame. The MAC TX model discards a frame whose last beat
carries ``tuser`` and fails on ``tuser`` without ``tlast``, on a frame's only beat, or
outside a core reset (port_core_reset included: no abort may come more than 200 core cycles
after the reset); port_core_reset requires exactly one aborted frame (the one the MAC was
inside) and every other TX frame whole and in order, and the checker's hold assertion on
the MAC TX stream runs through the core reset. Seeds 1 to 6 pass on port, port_fast,
port_compact, port_compact_fast, port_reset, port_reset_mid and port_core_reset (with the
output register and closing beat; ``make build/unit/<name>/result``, then ``+seed=N`` on
the same binaries). The suite runs seed 1.

Every port test also checks the reset edges running logic sees: the reset of the FIFOs' core
sides, the core adapters and the drop count's core side may change only at a ``core_clk`` edge
while ``core_rst_n`` is high, and the port-side ones only at a ``port_clk`` edge while
``port_rst_n`` is high; in port_reset and port_reset_mid ``port_rst_n`` changes 333 ps after a
core edge (the port's own asynchronous reset), and the check must have seen the core side's
reset change (port_core_reset: the port side's). On a copy whose link reset is the AND of
both resets through ``ebt_rst_sync`` in each domain, port_reset fails at the port reset's
assertion (the core side's reset falls between core edges) and port_core_reset at the core
reset's (the port side's falls between port edges), seed 1.

Not tested here: back-to-back one-beat drops at the counter's backlog limit; two link resets
closer together than the return of the previous release.
