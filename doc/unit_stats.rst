Statistics (stats)
==================

``ebt_stats`` (``rtl/stats``) keeps the packet, byte, drop and error counters per queue, per
function and per port. It only observes channels that already exist between other units (it
never drives their ``ready``), counts into 64-bit counters held in SRAM, and answers the
register target ``stats`` (offsets 0x400-0x7FF of every function page and 0xA00-0xA0F of the
PF-reserved region).

Files
-----

=========================== ===============================================================
file                        contents
=========================== ===============================================================
``ebt_stats_pkg.sv``        widths, event key, pipeline numbers, counter order of the window
``ebt_stats.sv``            top: event observation, pipelines, port counters, lost count
``ebt_stats_src.sv``        per-source accumulator and FIFO
``ebt_stats_bank.sv``       one counter RAM with read-modify-write, forwarding, reset sweep
``ebt_stats_cnt.sv``        64-bit event counter in flops (port counters)
``ebt_stats_pipe.sv``       source buffers, arbiter, queue bank and function bank
``ebt_stats_regs.sv``       register target
``ebt_stats_chk.sv``,       concurrent assertions, bound by ``ebt_stats_bind.sv``
``ebt_stats_bank_chk.sv``,
``ebt_stats_pipe_chk.sv``
=========================== ===============================================================

``rtl/stats/stats.f`` lists them. It needs ``ebt_regmap_pkg`` and ``ebt_rxbuf_pkg`` (the drop
event struct) earlier in the file list.

Ports
-----

All in ``core_clk``; names and structs as in :doc:`interfaces`.

=============================== ====== ======================== ============================
port                            dir    type                     meaning
=============================== ====== ======================== ============================
``core_clk``, ``core_rst_n``    in
``regs_stats_req_valid``        in                              register bus request
``regs_stats_req_ready``        out
``regs_stats_req``              in     ``ebt_reg_req_t``
``stats_regs_rsp_valid``        out                             answer, no ready
``stats_regs_rsp``              out    ``ebt_reg_rsp_t``
``fm_all_func_cfg [NumFunc]``   in     ``ebt_func_cfg_t``       queue ranges of each function
``txdma_txoff_meta_valid [P]``  in                              observed, valid and ready
``txdma_txoff_meta_ready [P]``  in
``txdma_txoff_meta [P]``        in     ``ebt_tx_meta_t``
``txoff_cmpl_req_valid [P]``    in                              observed, valid and ready
``txoff_cmpl_req_ready [P]``    in
``txoff_cmpl_req [P]``          in     ``ebt_cmpl_req_t``
``rxdma_cmpl_req_valid``        in                              observed, valid and ready
``rxdma_cmpl_req_ready``        in
``rxdma_cmpl_req``              in     ``ebt_cmpl_req_t``
``rxbuf_stats_drop_valid [D]``  in                              drop events, no ready
``rxbuf_stats_drop [D]``        in     ``ebt_rxbuf_drop_t``
``rxdma_stats_drop_valid``      in                              drop events, no ready
``rxdma_stats_drop``            in     ``ebt_rxbuf_drop_t``
``port_stats_rx_drop [P]``      in                              one pulse per FIFO drop
=============================== ====== ======================== ============================

``P`` is ``Cfg.num_ports``, ``D = P + 2`` (admission per port, enqueue engine, flush; see
:doc:`unit_rxbuf`). Parameter: ``Cfg`` only.

What is counted
---------------

Every counter is 64 bits and wraps; nothing is cleared on read.

=================== ======================================================================
counter             event
=================== ======================================================================
TX packets, bytes   a txdma meta handshake with ``flush`` and ``tso_bad`` clear: one packet,
                    ``len`` bytes, on queue ``qid`` and function ``func``
TX errors           a txoff completion request handshake whose ``ebt_tx_cmpl_t`` status is
                    not ``TXS_OK``
RX packets, bytes   an rxdma completion request handshake without ``no_buf``: one packet,
                    ``length`` bytes
RX errors           the same completion with any of ``ip_bad``, ``l4_bad``, ``runt``,
                    ``fcs_err``, ``bad_len``, ``oversize``, ``dma_err`` (``fragment``, the
                    good flags and ``vlan`` are not errors)
RX drops            an rxbuf drop event other than NO_DEST, and an rxdma drop event (frame
                    handed to rxdma and dropped there, the ``no_buf`` completion's frame
                    included): function ``func``; queue ``qid`` too when it lies in the
                    function's RX range (below), except for cause REPLICA, which carries no
                    queue and counts for the function only
port RX drops       a ``port_stats_rx_drop`` pulse (frame the MAC delivered while the port
                    FIFO had no room)
port no-destination an rxbuf admission drop event of port ``p`` with cause NO_DEST: a frame
drops               for which the classifier found no destination (a filter miss with
                    RX_MISS = 0, a filter hit whose function map names no function with
                    FN_CFG.enable set, or a single destination whose RSS entry and RX_DEFQ
                    both lie outside its RX queue range); counted for the port only; a
                    frame refused because its function is in reset is the function's RX
                    drop (FUNC_OFF), not this
=================== ======================================================================

Queue counters exist per TX queue (packets, bytes, errors) and per RX queue (packets, bytes,
drops, errors); function counters are the seven above per function. The requirements' "errors
per function" is kept as two counters, TX errors and RX errors.

A frame dropped for want of a destination belongs to no function: it is counted in its
port's no-destination counter only, and in no function's or queue's RX drops (the PF is not
charged for traffic addressed to nobody). Every other dropped frame (or replica) counts as one
RX drop of the function it was for, so each frame that reaches the receive path is counted
exactly once per destination: as an RX packet, as an RX drop, or as a port no-destination
drop (or, before it, as a port RX drop at the FIFO).

A drop event's queue is counted only when it lies in its function's RX range: the queue
is one the configuration has (below ``Cfg.num_rxq``) and its distance above the function's
``rxq_base``, counted modulo the 1,024 queue numbers, is below ``rxq_count`` (the test the
classifier applies to an indirection entry and rxbuf to RX_DEFQ, and the translation of the
register window). Otherwise the event counts for the function only. Such events come from the
drops whose queue the function did not choose through its own range: a replica whose RX_DEFQ
is outside its function's range, refused at admission (QUEUE_OFF, or FUNC_OFF while the
function is disabled or in reset) or at enqueue, carries rxbuf's ``rxq_base + RX_DEFQ``, a
queue of another function, of none, or past the configuration's queues (a number whose low
bits would name another function's row of a smaller bank); a flushed or rxdma-dropped frame
carries the queue it was stored for, which the PF may since have given to another function.
Counting them on that queue would let one function's configuration move another function's
per-queue counter. The range is read from the function table one cycle after the event's
handshake, so an event within a cycle of a table write may be judged by either table.

Choices where the specification leaves room:

- TX counts are taken at the meta, before txoff's epoch check, so a stale job (queue disabled
  after its grant, dropped silently by txoff) still counts as a TX packet. TX packets and
  bytes are counted per meta: each segment of a large send is its own meta and counts as one
  packet of its ``len`` (the segment's bytes before VLAN insertion, header included). A meta
  with ``tso_bad`` (a large send refused by txdma, no data) is not a transmitted packet; its
  completion status counts as a TX error. Packets that txoff drops with an error status count
  both as a TX packet and as a TX error.
- RX bytes are the completion's frame length without FCS.
- A counter belongs to the absolute queue. When the PF moves a queue to another function,
  its counters move with it (not cleared). A function-level reset clears them (below).

Function-level reset scrub
--------------------------

On ``fm_all_flr_scrub_valid`` the unit registers the function, reads its TX and RX ranges
from ``fm_all_func_cfg`` one cycle later and starts every counter pipeline at once: the TX
pipelines walk the TX range, the RX pipelines (RX packets and every RX drop part) the RX
range. A walk enters a clear update in every cycle in which no source buffer holds an event
at its head and no register read asks for the pipeline, and takes the slot anyway after
yielding three, so other functions' events keep at least three slots in four (no event is
lost at the traffic rates of the random phase) and the walk ends even under a flood. A head
holding an event of the old generation counts as held (it is being popped, which takes no
slot): the walk then advances at one row per four cycles while a source buffer is still
discarding the old incarnation's events, which in a flood can be its whole 34 entries, and
the live events behind them still find the walk running and get their three slots in four.
The update writes zero into the queue entry
instead of adding, and the walk's first update also into the function entry (they forward
like any update, so a read after them sees zero). A range of no queue, or queues beyond the
configuration's count, clears the function entry only. When every pipeline's walk has
ended, ``stats_fm_scrub_done`` pulses; the walk of a 1,024-queue range takes 1,024 to 4,096
cycles plus the pipeline depth. The port counters and ``STATS_LOST`` are not per-function
and are not cleared. One scrub runs at a time: fm requests the next only after the
acknowledgement (asserted).

After the scrub the counters of the function and of its queues are exactly those of the
events generated after the scrub request, whatever was buffered in the unit:

- Every function has a generation bit, toggled in the cycle after its scrub request. An event
  takes its function's bit in its handshake cycle (the cycle of the pulse for a drop). An
  event whose handshake is in the scrub request's cycle or earlier is the old incarnation's;
  wherever it is still buffered when the bit toggles, it is discarded: a drop event in the
  range stage is not passed on, an accumulator holding it is dropped (neither pushed nor merged into, so a merge never carries an old part into the
  new generation; an event arriving meanwhile replaces it and is not counted as lost), and a
  FIFO head holding it is popped without asking the arbiter, so its slot goes to the next
  request. A discarded event is not lost and not counted in ``STATS_LOST``.
- This is exact because fm starts the scrub only after the function's drain: every event of
  the old incarnation was generated before the scrub request (rxdma's drop events excepted,
  see the next item), and every event generated
  after it (drops of frames refused while the function stays in reset included) belongs to
  the new one and counts normally. When fm's drain wait ends by its time-out (recorded in
  ``FN_FLR``), an event of the old incarnation generated after the request counts in the new
  one: the unit cannot tell it from a new event.
- The one exception to the first rule is rxdma's drop event (``rxdma_stats_drop``). The drain
  waits for the function's RX buffer cells, and rxdma releases a frame's rows before the
  frame retires; a frame of the function already taken from rxbuf can then wait in rxdma's
  in-order retirement ring behind another function's unanswered writes, and retire (its
  completion dropped for the stale epoch, so as a drop) after the scrub request and even
  after done. Its drop event is therefore generated late but belongs to the old incarnation.
  The unit exports its generation bits (``stats_rxdma_func_gen``); rxdma samples the frame's
  function bit when it pushes the frame's completion information (after rxbuf handed the
  frame over, before its rows are released, so before the drain can end) and returns it with
  the drop event (``rxdma_stats_drop_gen``). A drop event whose bit differs from its
  function's current bit is discarded on entry (not counted, not lost). The bit tells one
  incarnation from the next only: a frame that waits in rxdma across two complete resets of
  its function would count in the newest one (no test reaches this; it needs another
  function's writes held for two whole resets).
- An event of the new generation can reach its row before the walk has cleared it. Each
  counter entry carries a fresh flag: an event of the walked function granted while its queue
  row is still ahead of the walk (or before the walk's first update, for the function entry)
  counts from zero and sets the flag; the walk's clear of a fresh entry keeps its counts and
  clears the flag, and clears a stale entry as before. The walk passes every row of its range
  and the function entry, so no flag stays set after the acknowledgement. The check is two
  compares of the granted queue against the walk position and the range end, no search.
- Register reads during the walk see the entries as they stand (a row not yet walked still
  shows the old incarnation's counts).

Microarchitecture
-----------------

::

  event --> observe --> accumulator --> FIFO (34) -+
  event --> observe --> accumulator --> FIFO (34) -+--> round robin --> s0 ---> s1 ---> s2
  register read port ------------------------------+    (one a cycle)  read    fwd,    write
                                                                        RAM     add     RAM
                                      (queue bank and function bank side by side)

Observation
  Each event is registered once in the cycle after its handshake: key ``{qen, qid, func, gen}``
  (``gen`` the function's generation in the handshake cycle; an rxdma drop whose returned bit
  is not its function's current one is not registered) and one 32-bit increment per
  counter of the pipeline (packets 1, bytes, errors 0/1).
  An RX drop event then passes a range stage: from the observe register (flops only) the
  function's ``rxq_base`` and ``rxq_count`` are selected from the function table (a flop
  array in fm; 64:1 on Dual-100G Server), the queue's distance above the base is formed in
  10 bits and compared with the count, and the result is registered into the key: ``qen`` is
  cleared, and ``qid`` zeroed, when the queue is outside the range, so that every queue-less
  drop of one function has one key and merges in the accumulator. The stage also discards an
  event whose function's scrub was requested in its handshake cycle (its generation already
  old), so a drop event reaches its source buffer no more out of date than the other sources'
  events. One stage per drop source (``NumPorts + 3``).

Source buffer (``ebt_stats_src``)
  An accumulator register in front of a FIFO of 34 entries: a two-entry head in flops
  (``ebt_fifo``) and behind it an overflow FIFO of 32 entries in RAM (``ebt_fifo`` with
  ``RamBased``: an ``ebt_ram_1r1w`` of 32 rows, the depth of the smallest register file of the
  kit, and a one-entry output stage). An entry pushed while the overflow FIFO is empty and the
  head has room goes straight into the head, so an event reaches the head of an idle buffer
  one cycle after the accumulator, as through a flop FIFO; otherwise it goes into the overflow
  FIFO, from which the head refills. The head holds only entries older than every entry of the
  overflow FIFO, so the order of the source is kept. The accumulator is pushed into the FIFO
  whenever the FIFO has room. While the FIFO is full (its pipeline is busy with other
  sources), an event with the accumulator's key is added into it, so any number of repeated
  events of one counter needs no more room; an event with another key is lost and counted in
  ``STATS_LOST``. The arbiter pops a FIFO at least once per round, so the accumulator absorbs
  only the events of one arbitration round (a few times 2^18 bytes): the 32-bit increments
  cannot overflow. Stale events (older generation than their function's) are dropped in the
  accumulator and at the FIFO head, as in the scrub section.

Pipeline (``ebt_stats_pipe``)
  A round-robin arbiter (``ebt_rr_arb``) over the sources and the register read port grants one
  update per cycle into s0. The update goes to two banks at once: the queue bank (entry = the
  absolute queue; its increments are zero when ``qen`` is clear) and the function bank (entry =
  function). A register read is an update with zero increments: it returns both entries as
  they stand after every update granted before it.

Bank (``ebt_stats_bank``)
  An ``ebt_ram_1r1w`` of one entry per queue or function, each entry all the pipeline's
  counters side by side and the scrub's fresh flag (one RAM word), so one read-modify-write
  updates them all. The RAM has at least 32 rows (``BANK_MIN_ROWS``, the depth of the smallest
  register file): a bank of fewer entries (Single-25G Compact: 8 queues, 4 functions) leaves
  the rows above its entries unused, so that its counters live in a register file rather than
  in flops with a read multiplexer per bit. s0 reads
  the RAM; s1 adds; s2 writes. Two updates of one entry close together are handled by
  forwarding: an update meets the one ahead of it in s2 (not yet written: its sum is taken
  instead of the RAM word) or in s3 (written in the cycle of the update's own read, which the
  1R1W RAM answers with the old word: the written sum is taken). Both compares are made in s0
  from flops and registered. The s1 add is a carry select: the 32-bit low add picks the high
  half or the high half plus one, both formed in parallel, so the stage is one 32-bit add and
  two 2:1 multiplexers after the RAM output, behind an AND that zeroes the base of a scrub
  clear or a fresh update of an entry not yet fresh.

Pipelines
  ========== ===================================== ====== =====================================
  pipeline   sources                               counts entry
  ========== ===================================== ====== =====================================
  TX_PKT     txdma meta, every port                2      packets, bytes
  TX_ERR     txoff completions, every port         1      errors
  RX_PKT     rxdma completions                     3      packets, bytes, errors
  RX_DROP p  rxbuf admission drops of port p       1      drops (one part per port)
  RX_DROP q  rxbuf enqueue and flush drops,        1      drops
             rxdma drops
  ========== ===================================== ====== =====================================

  The RX drop counters are split into ``NumPorts + 1`` partial pipelines so that floods of
  64-byte frames (a drop per cycle per port) never share one pipeline; a read of a drop
  counter reads every part in turn and adds them.

Port counters and lost events
  Port RX drops and port no-destination drops are flop counters (an event per cycle at most
  each, ``ebt_stats_cnt``), both with their event registered on entry. A counter is four
  16-bit segments, each with a registered flag "this segment is all ones": a segment steps
  when the event comes and the flags of every segment below it are set, and its flag is
  updated from a compare of the segment with all ones less one. No carry crosses a segment
  boundary in the cycle of the event: the longest path is a 16-bit increment, or the AND of
  three flags into the segment's 16 enables. The value read is always the exact count (the
  flags are a function of the value, kept one cycle ahead). ``STATS_LOST`` is a 32-bit flop
  counter of events lost by any source buffer (several per cycle added at once).

Reset
  Counter RAMs have no reset: after reset each bank writes zero into every entry, one per
  cycle (1,024 cycles on Dual-100G Server, 8 on Single-25G Compact), while its arbiter grants
  nothing. Events arriving meanwhile wait in the source buffers (up to 35 of different counters
  per source, any number of one counter); more are lost and counted. Register reads of
  counters wait for the sweep.

RAMs
----

Counter banks, entries x word bits (RAM rows where they differ):

========================== ======================== ================================
pipeline                   Dual-100G Server          Single-25G Compact
========================== ======================== ================================
TX_PKT queue / function    1,024 x 129 / 64 x 129   8 x 129 / 4 x 129 (32 rows each)
TX_ERR queue / function    1,024 x 65 / 64 x 65     8 x 65 / 4 x 65 (32 rows each)
RX_PKT queue / function    1,024 x 193 / 64 x 193   8 x 193 / 4 x 193 (32 rows each)
RX_DROP (each part)        1,024 x 65 / 64 x 65     8 x 65 / 4 x 65 (32 rows each)
parts of RX_DROP           3                        2
counter bits               633,216 bits             6,204 bits (24,832 bits of rows)
========================== ======================== ================================

Overflow FIFOs of the source buffers, 32 entries of the key (18 bits) and the increments
(32 bits per counter), one ``ebt_ram_1r1w`` of 32 rows each (the head and output stage, three
entries, in flops):

========================== ======================== ================================
pipeline (entry bits)      Dual-100G Server          Single-25G Compact
========================== ======================== ================================
TX_PKT (82)                2 sources                1 source
TX_ERR (50)                2 sources                1 source
RX_PKT (114)               1 source                 1 source
RX_DROP (50)               5 sources (3 parts)      4 sources (2 parts)
========================== ======================== ================================

Every bank reads and writes in the same cycle, so each needs a true one-read one-write RAM.
The ASAP7 kit's single-port macros cannot do that; the 1R1W wrapper's mapping (register
files) decides the area. The extra bit of every word is the scrub's fresh flag. On
Single-25G Compact the banks and FIFOs are padded to the 32 rows of the smallest register
file (``fakeregfile_32x46``): a bank of 8 or 4 entries in flops costs a flop, its enable
multiplexer and a share of an 8:1 read multiplexer per bit (about as much area as the
register-file tile with its halo, and five to six standard cells per bit), where the tile is
one cell per 46 bits; the implementation page's size section gives the figures. 48-bit
counters would save a quarter of the bits; they were not chosen because software expects
64-bit counters that never need an overflow check.

Register map
------------

Offsets in every function page; the generated table is in :doc:`registers`.

========== ======================== ==============================================================
offset     name                     meaning
========== ======================== ==============================================================
0x400      STATS_QSEL               RW [9:0] function-relative queue of the window (TX and RX)
0x404      STATS_LOST               RO events lost by a full source buffer (PF page; zero else)
0x410      STATS_Q_TX_PKTS_LO/_HI   selected TX queue: packets
0x418      STATS_Q_TX_BYTES         bytes
0x420      STATS_Q_TX_ERRORS        errors
0x428      STATS_Q_RX_PKTS          selected RX queue: packets
0x430      STATS_Q_RX_BYTES         bytes
0x438      STATS_Q_RX_DROPS         drops
0x440      STATS_Q_RX_ERRORS        errors
0x450      STATS_FN_TX_PKTS         function: TX packets, then at 0x458 ... 0x480 TX bytes,
                                    TX errors, RX packets, RX bytes, RX drops, RX errors
0x490      STATS_PORT_DROPS[p]      at 0x490 + 8 p: port RX FIFO drops (PF page; zero else)
0xA00      STATS_PORT_NODEST[p]     at 0xA00 + 8 p: port no-destination drops (PF-reserved
                                    region: SLVERR on other pages; zero for a port not built)
========== ======================== ==============================================================

- 64-bit counters are read low word first: a ``_LO`` read answers bits 31:0 and latches bits
  63:32 into the function's high-half register, which every ``_HI`` offset reads. The latch is
  per function, so functions reading at the same time do not disturb each other; within one
  function, software reads ``_LO`` then ``_HI`` of a counter without another ``_LO`` between.
- The queue window translates ``STATS_QSEL`` with the function table: TX counters of queue
  ``txq_base + QSEL`` when ``QSEL < txq_count``, RX counters likewise with the RX range. A
  queue the function does not own reads zero (high half included). No function can see
  another function's queues or function counters; the PF sees the port counters and
  ``STATS_LOST`` on its own page; the port no-destination counters are in the PF-reserved
  region, which answers SLVERR to any other page (:doc:`registers`). A PF-region request
  reaches the unit with the region flag set and FSEL as its function (:doc:`unit_regs`); the
  unit answers these counters on the flag alone, and their ``_LO`` read latches the high
  half into the PF's own latch, whatever FSEL holds, which the ``_HI`` read returns.
- Writes other than to ``STATS_QSEL`` are ignored; unused offsets read zero; ``err`` is never
  set.
- Reading a counter of another function from the PF page is not offered.

Latency and throughput
----------------------

- Event handshake to counter RAM: 6 cycles on an idle pipeline (observe, accumulator, FIFO
  head, s0, s1, s2), 7 for an RX drop event (its range stage after the observe register). A
  register read started after that sees the event.
- Register answer, handshake to answer: 2 cycles for flop registers, 7 for a counter on an
  idle pipeline, 5 more per further RX drop part (17 on Dual, 12 on Compact for RX drops).
  Measured by the unit test. One request is held at a time.
- Each pipeline takes one update per cycle, 500 M/s, less one slot per register read of its
  counters. Rates from the specification: TX packets of both ports at the 64-byte line rate
  2 x 148.8 M/s (60 % of TX_PKT); TX errors at most one per packet; RX completions at most one
  per two cycles (rxdma selects one frame per two cycles; 169 M/s in the architecture's
  budget, 34 %); admission drops at most one per two cycles per port (rxbuf decides every
  other cycle), each port on its own drop part; enqueue and flush drops share rxbuf's list
  pipeline of one operation per cycle, and a flushed queue takes one operation per three
  cycles; rxdma drops retire at most one per cycle and in practice only around a queue's
  disable, stop or descriptor-read error (at most the 8 frames rxdma holds, then rxbuf's
  flush takes over). Every pipeline therefore runs below one update per cycle at the specification's
  rates, and the source buffers absorb the bursts.
- Above those rates (for instance one-beat TX jobs on both ports back to back, which txoff
  accepts at one meta per cycle per port), a FIFO can fill. Repeated events of one counter
  are then merged in the accumulator and never lost; an event of another counter that finds
  the FIFO full is lost and counted in ``STATS_LOST``. No count is lost without being counted.

Assertions
----------

``ebt_stats_chk``: one register request open at a time and one answer per request; pipeline
read requests held until taken, at most one pipeline asked, answers only for taken reads; the
observed TX meta and TX/RX completion channels hold valid and payload until ready (the counts
assume one handshake per event); every RX drop event of a function (not NO_DEST) leaves the
range stage two cycles after its handshake, unless its function's scrub was requested in that
cycle (rxbuf's always, rxdma's at most that), with its function, with ``qen`` set exactly when
its cause is not REPLICA and its queue lies in the function's RX range of the table one cycle
after the handshake, and then with its queue (an account of its own, computed without the
modulo: the distance from the base taken around the end of the queue numbers).
``ebt_stats_bank_chk``: no update during the reset sweep, the
sweep runs once, forwarding hits only name valid updates. ``ebt_stats_pipe_chk``: no event
of a generation older than its function's (as it stood at the grant) is ever applied in s0;
a scrub starts only while no walk runs; fresh updates are events only. The common cells'
checkers cover the FIFOs and arbiters.

Verification
------------

``dv/unit/stats`` (Dual-100G Server) and ``dv/unit/stats_compact`` (Single-25G Compact), both
``tb_stats``. The test drives every source of the unit with random ready and keeps a model of
every counter, written from this page: one RX completion in twenty carries ``no_buf`` (not
counted), admission drop events carry NO_DEST (function 0, no queue: counted in the port's
no-destination counter only, read exactly at every readout as a PF-region request with a
random FSEL as its function, and zero after a reset), and rxdma drop events (DESC_ERR or
QUEUE_OFF) arrive at the enqueue drops' rate and count for their function and queue. Outside
the floods, 12 % of the drop events (rxbuf's of every cause but NO_DEST and REPLICA, and
rxdma's) names a queue outside its function's RX range, half the time one of another
function's range, else any queue number outside it (on Single-25G Compact mostly numbers past
the 8 queues, whose low bits name another function's row); these draws have a generator of
their own, so the rest of the stimulus is that of the test without them. REPLICA events carry
a queue number of their function, as rxbuf's enqueue engine sends it. The model counts a drop
on its queue only when the queue lies in the range, as "What is counted" states. Function
table: functions own contiguous queue ranges of random size, one owns no TX queue and one no
RX queue. Phases:

1. Events from every source, same key, in the first cycles after reset (held during the
   sweep, counted after it).
2. Random traffic with a hot key (30 % of events, so several sources hit one counter in one
   cycle): TX at about the 64-byte line rate, RX completions up to 80 %, admission drops at
   50 % per port, enqueue and flush drops 25 % each, port drops 30 %, with 600 register
   reads in flight (each never above the model, never below an earlier read).
3. Drops on every admission source every cycle with random keys, RX completions every cycle,
   enqueue and flush drops 35 % each, no register reads.
4. A flood: every source valid every cycle with one key, far above the pipelines' rate, with
   large TX lengths, so that accumulation, both forwarding paths and the carry into bit 32
   are exercised, with register reads in flight.
5. ``STATS_LOST`` must be zero; interleaved 64-bit reads of two functions (per-function
   latch, a value above 2^32); read latency measured; then every counter of every function
   and every queue number of its range plus one and 1,023 (foreign) is read and compared
   exactly, with random writes to read-only words in between, ``STATS_QSEL`` read back,
   port counters and ``STATS_LOST`` zero on a function page, unused offsets zero.
6. Reset under traffic: every counter reads zero after the sweep, ``STATS_QSEL`` too.
7. Overload with random keys on every source every cycle: events are lost; every counter
   must be at most the model, the shortfall summed over all functions must equal
   ``STATS_LOST``, and ``STATS_LOST`` must be non-zero.

Between phases 5 and 6: function-level reset scrubs of function 0 (whole ranges), function 1
(no TX queue) and the last function, each acknowledged exactly once, then every counter read
exactly again (the scrubbed functions' counters and their queues' rows zero, every other
counter unchanged), then traffic and an exact readout again. Then two scrubs of function 0
under traffic, each followed by an exact readout of every counter and ``STATS_LOST`` zero:
one at the random phase's rates with the RX hot key (30 % of RX events) on function 0 and the
TX hot key on a random function (TX sources are served during the walk), one under a flood of
one key of function 0 on every source (every accumulator and FIFO holds its events at the
request, accumulators merge across it, sources are served during the walk). The hot queue is
function 0's last, which the walk reaches last, so events of the new generation reach it
before the walk does. The model drops every event of the function whose
handshake is in the scrub request's cycle or earlier and counts the later ones. Metas with
``tso_bad`` (one in ten) are sent throughout and must not count.

After the stale-accumulator step, the range step: on Single-25G Compact the last function's
RX range is made to reach two numbers past the last queue (base 6, count 4), and enqueue and
flush drops of queue numbers 8 and 9 come in every cycle for 40 cycles (counted for the
function only, never on rows 0 and 1); then, on both configurations, every function is given
its whole region of RX queues (the rows no function owned become owned) and every counter is
read exactly, then the ranges are restored. At least one out-of-range drop must have been sent.

With the range stage, seeds 1 to 3 pass in both configurations (5,484 to 5,561 out-of-range
drop events a run on Dual, 3,414 to 3,603 on Compact). Three planted faults, each on a copy, run on seed 1
in both configurations: no range check (every queue counted) fails the first exact readout on
both (function 0's queue 0 drops above the model); the range compared with ``txq_count``
instead of ``rxq_count`` is caught by ``a_drop_range`` on both and, with that assertion removed,
by the first exact readout; the bound on the configuration's queues left out passes on Dual
(where every queue number is a queue) and is caught on Compact by ``a_drop_range`` in the range
step and, with that assertion removed, by the readout after it (function 0's queue 0 drops 40,
model 0).

Seed 1 passes in both configurations in ``make test`` (``make build/unit/stats/result``,
``build/unit/stats_compact/result``; the ``.ci/run`` of commit 36c5e2d). On commit d9d5b78
(with the rxdma drop source, the no-buffer completions and the port no-destination
counters) seeds 1 to 3 pass in both configurations (``+seed=N`` on the same binaries), and
a planted fault on a copy that counts NO_DEST as a drop of its function is caught on
Compact seed 1 (a register read of function 0's RX drops above the model). On commit
7b7dd12 (without those sources) seeds 1 to 4 pass in both configurations with the exact
scrubs under traffic, and on commit 6821d33 (no scrub or ``tso_bad`` steps) seeds 5 to 10
pass. The last function loses its TX queues just before its scrub, so its TX function
counters must be cleared without a queue row: a planted fault that clears the function entry only
with a queue row is caught. Nine planted faults were each caught by seed 1
(Dual; the drop sum also on Compact): no s2 forwarding, no s3 forwarding, accumulator
overwriting instead of adding, the carry into the high half dropped, the foreign-queue compare
off by one, the lost count adding one instead of the number of lost events, a drop read
summing only the first part, one shared high-half latch, and queue counters updated for
drops without a queue. Three planted faults of the scrub, each on a copy, were run on Compact
seed 1: the fresh flag never set (the walk wipes events of the new generation that reached
their row first) is caught by the exact readout after the scrub under traffic; stale FIFO
heads not dropped is caught by ``a_no_stale_applied``; a stale accumulator not dropped was
not caught by those phases (the stale heads ahead of it are popped in the following cycles,
so it is pushed and dropped at the head). The step "stale accumulator" (after the scrub
under a flood) produces the case: the RX_DROP q pipeline's three sources (enqueue, flush
and rxdma drops) are valid in every cycle with one key of another function each, so their
FIFOs fill and stay full, the enqueue source then switches to function 0's last RX queue
for 12 cycles, and function 0 is scrubbed with its event in that accumulator and other
functions' events ahead of it in the FIFO, the enqueue source going on with function 0's
key; no event after the request may be lost (``STATS_LOST`` as read before the request)
and every counter is read exactly. With the stale accumulator not dropped (a copy) the new
event finds it and is lost: caught on both configurations, seeds 1 to 3; the design passes
seeds 1 to 3 on both (2 events lost before the request, none after). The regs
unit tests (``dv/unit/regs``,
``regs_compact``, ``regs_decerr``) expect 0x400-0x7FF at the stats target.

Not done or not tested
----------------------

- The PF cannot read another function's counters.
- Dual-100G Server unit alone (``make synth SYN_CFG=dual SYN_UNIT=stats``, slow corner,
  before placement, ideal clocks): on commit 651a205 (the segmented port counters and the
  register-file source FIFOs; its stats folder that of this version), +476.1 ps as
  synthesized and +450.9 ps after buffering, worst path a bank's RAM output through the s1
  add; on commit c8054b1 (the port drop pulse registered, the carry-select counter, counters
  in flops), +158.6 ps as synthesized and +18.4 ps after fanout buffering, on the drop
  counter's path from the low half into the high half. Single-25G Compact (``make synth
  SYN_CFG=compact SYN_UNIT=stats``, commit fa509fe): +523.7 ps and +443.3 ps, 40,383 cells,
  38 register-file macros (85,912 cells on commit 6e4a0ed, counters in flops;
  implementation page, "Units of Single-25G Compact alone").
- The carries between the port counters' 16-bit segments are not reached by any test (the
  unit test counts about 30,000 port drops, below 2^16), and no planted fault was run on
  ``ebt_stats_cnt``.
- Not run: the mapping of the 1R1W banks onto the kit's macros after placement, coverage,
  formal. Top-level tests run with the register-file banks and FIFOs, the stale-head yield of
  the walk and the segmented port counters (``dv/tests/run_test.sh TEST CFG 1``), all
  passing: on Single-25G Compact drv (also ``+drv_flr=1``), drv_steer, flr, flr_rx,
  flr_random (seeds 1, 2, 13, and seed 1 with ``+by_disable``), flr_timeout, flr_stall,
  flr_hold, flr_pair, flr_pf, rx_filter, rx_isolation, rx_quota, rx_nobuf, reset_traffic,
  core_reset, rx_basic, tx_basic (seed 1 unless given); on Dual-100G Server (seed 1) drv
  (also ``+drv_flr=1``), drv_steer, flr, flr_rx, flr_random, flr_timeout, flr_stall,
  flr_hold, flr_pair, flr_pf, rx_filter, rx_nobuf, reset_traffic, rx_basic, tx_basic. The
  stats unit tests pass on seeds 1 to 3 in both configurations.
- A counter wrapping at 2^64 is not reachable in simulation; the carry into bit 32 is tested.
