Receive DMA writer (rxdma)
==========================

``ebt_rxdma`` (``rtl/rxdma``) selects frames waiting in the receive buffer whose queue has
enough cached descriptors, writes their payload into the queue's host buffers, and requests
each frame's completion once every payload write of the frame has its response. Its
channels with the receive buffer are specified in :doc:`unit_rxbuf`, the others in
:doc:`interfaces`.

Files
-----

=========================== ======================================================================
file                        contents
=========================== ======================================================================
``ebt_rxdma.sv``            top: queue enable, stop and epoch state, drain acknowledgement
``ebt_rxdma_sel.sv``        per-queue state RAM, eligibility bitmap, two-level round robin
``ebt_rxdma_wr.sv``         writer: AW generation (bursts, AW register), descriptor, frame and
                            record FIFOs, reservation accounting (``ebt_rxdma_resv``), W
                            channel (``ebt_rxdma_w``), completion information; declares the
                            records its parts exchange and passes them as type parameters
``ebt_rxdma_wr_iss.sv``     frame issue: selection FIFO, frame credits and descriptor room, the
                            take against the reservation, rxbuf and dfetch requests
``ebt_rxdma_wr_ret.sv``     retirement ring, AXI tag map, completion information FIFO,
                            retirement, completion requests, drop events, error report
``ebt_rxdma_resv.sv``       reservation of retirement-ring entries and write slots at issue
``ebt_rxdma_w.sv``          W channel: burst information, row buffer, strobes, row releases
``ebt_rxdma_chk.sv``        concurrent assertions, bound by ``ebt_rxdma_bind.sv``
``ebt_rxdma_epoch_chk.sv``  assertions on selections and frames against the queue epochs, bound by
                            ``ebt_rxdma_bind.sv``
``ebt_rxdma_resv_chk.sv``   assertions on the reservations, the partial frame and the ring and slot
                            counts, bound by ``ebt_rxdma_bind.sv``
``ebt_rxdma_drain_chk.sv``  assertions on the drain acknowledgement against the disable and stop
                            pushes and the frames of the queue, bound by ``ebt_rxdma_bind.sv``
=========================== ======================================================================

Microarchitecture
-----------------

Queue state
  Flops per queue: enabled, stopped (by a write error), epoch (4 bits; 4,096 bits on Dual).
  The epoch is that of the last enable, disable or scrub: a ``QOP_STOP`` clears the enable
  but keeps the epoch (see "Stops and descriptor-read errors" below).
  A RAM per queue (``ebt_rxdma_sel``): buffer size, owning function, cached descriptors not
  yet claimed, descriptor end (an availability marked ``last`` has arrived), head frame
  present, the buffers it needs (``ceil(len / 2^buf_log2)``, 1 to 6) and its piece bound
  (section "Reservation" below). One event per
  cycle updates it in a read-modify-write pipeline with a one-deep bypass: selection
  (priority), queue enable (restarts the state), head event from rxbuf, descriptor
  availability from dfetch. After each event the queue is eligible when enabled, not
  stopped, a head frame waits and the cached descriptors cover it, or, after the descriptor
  end, at least one is cached; eligible queues are bits of a flop bitmap (1,024 bits) and
  counted per function.

Selection
  Round robin among functions with eligible queues (``ebt_rr_arb``), then round robin among
  the function's queues: the function's range (RXQ base and count from the function table)
  is searched from the queue after its last grant, first word-level (32 words of 32 bits,
  range masks from thermometer codes), then bit-level on the live bitmap, so a bit cleared
  meanwhile is never granted. The word-level stage also chooses the word and its range mask
  and registers them, so that the bit-level stage starts from flops: it reads the chosen
  word's eligibility and enable bits, finds the lowest candidate and grants it (the queue's
  lock and eligibility bits, its function's pointer). A search starts every other cycle (one frame per two cycles);
  a granted queue's bit is cleared and the queue locked until its selection event has
  claimed the descriptors, so a queue is never granted twice for one head frame. A bit found
  on a queue that is no longer enabled is cleared without a grant. A queue's disable, stop
  or scrub push clears its bit in the cycle of the push (and lowers its function's count):
  while the writer is held up, for example by another function's unanswered writes, no
  search runs, and a bit left set would grant the queue once it is enabled again, on a
  restarted state that the bit does not describe (a head frame whose descriptors have not
  all arrived would be dropped with those it has).

Issue
  A selected frame takes a frame credit (at most 8 frames between dequeue and their last
  row released), room for its descriptors (a 32-entry descriptor FIFO) and its reservation
  (below), samples the queue's epoch and enable, then asks rxbuf for the frame and dfetch
  for the frame's descriptors (none when the queue was disabled meanwhile). The selection carries the
  queue's epoch from when it was made: one whose queue is enabled again with another epoch
  (disabled or scrubbed, then enabled, while the selection waited behind a held-up writer)
  is dropped before issue, without a request, and retires at once (in a cycle without
  another retirement). Its frame was flushed; issued, it would dequeue the new head frame
  with the old frame's buffer count and take descriptors of the frames behind it, writing a
  frame of one function into buffers of another.

Reservation
  A frame that rxbuf has handed over must never wait for a write response of an earlier
  frame: the frames behind it in the row stream (of any function) would wait with it and
  keep their RX buffer cells. Its issue therefore reserves, before the dequeue, the
  retirement-ring entries and write slots it can need afterwards:

  - Piece bound ``p``: the most AWs the frame can take. Each buffer takes one piece, and
    one more if its part of the frame crosses a 4 KB line. A part starts 64-byte aligned and
    a frame has at most 1,536 bytes, so a part crosses at most one line, and a part of at
    most 64 bytes crosses none. With ``n = ceil(L / 2^b)`` buffers for a frame of ``L``
    bytes, ``p = 2n - 1`` when the last buffer's part has at most 64 bytes
    (``(L - 1) mod 2^b < 64``), otherwise ``p = 2n`` (1 to 12). It is computed at the head
    event with the buffer count. A drop selection after a descriptor-read error has
    ``p`` = its descriptor count.
  - Ring entries: ``p`` entries, when ``RetDepth`` minus the entries allocated and not
    retired minus those reserved leaves ``p``.
  - Write slots, for a frame that may be written (its queue enabled at issue and not a
    drop selection): ``p`` slots, when ``rx_wr_outst`` minus the writes loaded and not
    answered minus the slots reserved leaves ``p``. When fewer are free, the frame is
    issued as the *partial frame* if at least one slot is free (it takes every free slot)
    or if its own function has a payload write loaded and not answered (it takes none): no
    other frame is issued until it has loaded its last AW (or been discarded), and its
    pieces past its reserved slots each wait for a slot to free up. Every frame ahead of it
    loads from its own reservation, and nothing else is reserved meanwhile, so a freed slot
    always goes to the partial frame, and its own function's outstanding writes (at least
    one, from the issue on) free them: it waits at worst for its own function's write
    responses. rxdma counts its writes loaded and not answered per function (the function
    of each tag kept from the load to the response). A frame of more pieces than
    ``rx_wr_outst`` (Compact) is always a partial frame. A frame that will be consumed
    without writes reserves no write slot.

  Each AW load takes one reserved slot (the partial frame's loads past its reservation a
  free one) and one reserved ring entry; a frame consumed without writes takes one ring
  entry; at the frame's last AW, or when it is consumed without writes, the rest of its
  reservation returns. The slots loaded and reserved never exceed ``rx_wr_outst``, and
  the ring entries allocated and reserved never exceed ``RetDepth``. A selection that waits
  for its reservation, a credit or room holds nothing of its frame: the frame stays in
  rxbuf's queue list until the dequeue, where a disable, stop or scrub of the queue flushes
  it (section "Function-level reset").

Payload writes
  A frame whose queue is still enabled with the sampled epoch writes its bytes into
  consecutive buffers: each AW covers the rest of the frame, of the buffer, or of the 4 KB
  page, whichever ends first (buffers are 64-byte aligned and at least 256 bytes, so every
  piece is whole beats; strobes cut the frame's last beat). Each AW takes the next entry of
  a retirement ring of ``max(2 x rx_wr_outst, 16)`` entries (256 Dual, 16 Compact), allocated
  and retired in order, from the frame's reservation. The ring holds at least
  ``rx_wr_outst`` plus the largest piece bound (12), so with every write slot but one
  loaded and no answered entry waiting behind them, a frame still finds its piece bound of
  entries and the last slot is used. Where the ring fits the AXI tag (7 bits, 128 tags;
  Compact), the entry number is the AXI tag. Where it does not (Dual), the AXI tag is taken
  at the AW load from a bitmap of ``rx_wr_outst`` tags (the lowest free one, by a priority
  encoder; the tag a response frees in the same cycle counts as free), the tag's ring entry
  is kept in a table of one entry per tag, and the response marks that entry done and frees
  the tag. A tag is busy exactly from its load to its response, and at most ``rx_wr_outst``
  writes are in that state, so a load that has its write slot always finds a free tag; tags
  are unique among outstanding writes. Separately, at most ``rx_wr_outst`` writes (128 Dual,
  4 Compact) are between the load of their AW register and their response: a response
  frees its write slot in its own cycle (the partial frame may load an AW in the cycle the
  response arrives), not at the frame's retirement, so a frame that waits in the ring for
  cmpl to take its completion holds no write slot. W beats come from a row buffer (4 rows, credits to
  rxbuf) and go out only for bursts whose AW has been accepted; each row is released to
  rxbuf when its last beat has left on W, with the row's ``free`` flag returned (a shared
  frame's cells are freed by rxbuf after its last replica). A frame whose queue was
  disabled, stopped or re-enabled since selection, or that rxbuf reports empty, is consumed
  without writes (its descriptors and rows dropped) under a ring entry marked done at once,
  so retirement order holds; it takes no write slot. A frame that rxbuf handed over (not
  empty) and that is consumed without writes also pushes its completion information, marked
  as a drop, so that it retires through the completion stage below and is counted there; an
  empty frame was already counted by rxbuf's flush and pushes nothing.

Retirement and completion
  Tags retire in order as their responses arrive (any order, no ready); a frame retires
  with its last tag, and only then is its completion requested (length, buffer count, ring
  index of the first descriptor, RSS hash and type, L3/L4 type, VLAN, flags). A completion of
  a stale epoch or of a queue stopped earlier is dropped. SLVERR or DECERR on any write of
  the frame sets ``dma_err`` in its completion, stops the queue (no further selection, later
  frames of the queue discarded), and reports ``QERR_PAY_WR`` once with the frame's first
  descriptor index on ``rxdma_qm_qerr``.

Drop events
  No frame that rxbuf has handed to rxdma disappears uncounted. At the retirement of every
  such frame that gets no ordinary completion, rxdma sends one drop event on
  ``rxdma_stats_drop`` (``ebt_rxbuf_drop_t``: the frame's function, its absolute queue, the
  cause, length zero; valid for one cycle, no ready, at most one per cycle), counted by the
  statistics unit as an RX drop of that function and queue. With it goes
  ``rxdma_stats_drop_gen``: the function's generation bit (``stats_rxdma_func_gen``, toggled by
  each function-level reset scrub) sampled when the frame's completion information was
  pushed. A frame of a reset function can retire after the scrub, behind another function's
  writes; the statistics unit discards such a drop as the old incarnation's (the statistics
  unit's page, section "Function-level reset scrub"):

  ============================ ==========================================================
  cause                        frame
  ============================ ==========================================================
  ``RXB_DROP_DESC_ERR``        the head frame that needs more buffers than the good
                               descriptors before a descriptor-read error (below); it also
                               gets a completion with ``no_buf``
  ``RXB_DROP_QUEUE_OFF``       consumed without writes because its queue was disabled,
                               scrubbed, re-enabled or stopped since its selection, or
                               written but its completion dropped (stale epoch, or a queue
                               stopped earlier), including a ``DESC_ERR`` frame whose queue
                               was disabled or scrubbed before its retirement (then it gets
                               no completion)
  ============================ ==========================================================

  A frame flushed by rxbuf (rxbuf hands it over empty) was counted by rxbuf and gives no
  event here; a selection dropped before issue takes no frame and gives none. Each frame
  therefore counts once: as an RX packet (its completion), or as one drop.

Stops and descriptor-read errors
  The architecture's rule for a descriptor-read error is that the descriptors before the
  failing beat are used and the queue stops at the failing index, and that the error shows
  (Q_STATUS, the function event) only once the work before it is done. dfetch holds its
  report until rxdma has asked for every descriptor before that index (see
  :doc:`unit_dfetch`, "Descriptor errors"), so when qm's ``QOP_STOP`` arrives every frame
  placed in those descriptors has already been issued. The stop clears the queue's enable
  (no further selection, and a frame selected but not yet issued asks for no descriptors and
  is consumed without writes) but keeps the epoch, so the frames already issued are written
  and completed (cmpl keeps the enable epoch as well); no frame is ever given a descriptor
  at or after the failing index, since dfetch never announces one. The stop starts rxdma's
  drain as a disable does (section "Drain" below): its acknowledgement comes once every
  frame selected before the stop has retired, each written one with its completion request
  taken by cmpl. qm makes the error visible only after that acknowledgement and cmpl's drain
  of the queue (:doc:`interfaces`, "Error reports"), so an enable or disable written when
  the error shows finds none of those frames in flight. A stop caused by another unit is
  handled the same way. A write error of the queue itself sets ``stopped``, which discards
  its later frames (their buffers may have been written; they get no completion), and is
  reported to qm, whose stop then drains the queue as above; a disable or scrub changes the
  epoch, which discards every frame of the queue not yet retired.

  A head frame that needs more buffers than the good descriptors left before the failing
  index can never be placed, and without a request for those descriptors dfetch would hold
  the report for ever. Once the availability marked ``last`` has arrived, such a frame is
  therefore selected with the remaining descriptors (1 to 5): it asks rxbuf for the frame
  and dfetch for those descriptors, and is consumed without writes (its cells are freed).
  It is reported and counted: it retires in order like a written frame and, if its queue
  still has the epoch sampled at issue and no write error stopped it, gets a completion
  with flag ``no_buf`` (:doc:`host_interface`, "Completion entry"): ``length`` 0,
  ``buf_count`` the descriptors it took (returned to software unused, none written),
  ``desc_idx`` the ring index of the first of them, every other field and flag zero; and
  a drop event ``RXB_DROP_DESC_ERR``. Otherwise (queue disabled or scrubbed meanwhile) it
  gives a drop event ``RXB_DROP_QUEUE_OFF`` only. The statistics unit counts the
  ``no_buf`` completion as an RX drop of the frame's function and queue, not as an RX
  packet. That request releases dfetch's report, and the queue then stops with cause
  ``QERR_DESC_RD`` and the failing index (the ``no_buf`` completion is written even when
  it retires after the stop, which keeps the epoch); the frames behind it are flushed by rxbuf on the stop and counted by rxbuf. With no good
  descriptor left, dfetch reports at once and the head frame is flushed by rxbuf on the
  stop.

Drain
  On ``QOP_DISABLE`` or ``QOP_STOP`` of an RX queue rxdma snapshots the frames granted and not
  yet retired and acknowledges on ``rxdma_qm_qack`` when those have retired and rxbuf's
  flushed event for the queue has arrived (rxbuf flushes the queue on either push). After a
  disable the queue's frames in the snapshot retire discarded (new epoch); after a stop
  those issued before it are written and retire with their completions, those not yet
  issued are consumed without writes. qm handles one disable or stop at a time (a push that
  starts a drain while another is pending, which qm gave up at a scrub, replaces it). For
  this count (and the count of frames in flight it is taken from) a frame with a completion
  request retires when cmpl takes the request from the one-entry
  output register (``rxdma_cmpl_req_valid`` and ``_ready``), not when the register is
  loaded; a frame without one (a drop, a dummy entry) retires when it leaves the ring, which
  it does only while the output register is empty, so retirements are counted in ring order
  and at most one per cycle (a selection dropped before issue retires in a cycle without
  another). A selection dropped before issue retires ahead of every frame in the ring, all
  selected before it, so it counts only when it was itself selected before the push: the
  snapshot also takes the number of selections then waiting for issue, and since selections
  leave the selection FIFO in selection order, a dropped one belongs to the count while
  some of those are still waiting. A selection made after the push (of a queue scrubbed
  and enabled again meanwhile) therefore never ends the count while an older frame of the
  queue still has payload writes to load or answers to wait for. The acknowledgement, and
  the drain operation qm then sends to cmpl, therefore come after every completion of the frames counted has entered cmpl's state pipeline:
  while cmpl has no room (its write path full), the acknowledgement waits with it, and
  cmpl's room never depends on rxdma. A selection dropped as stale is of a queue enabled
  again with a new epoch, never of the queue whose drain qm waits for, which is enabled
  again only after the acknowledgement. ``QOP_SCRUB`` clears the enable without an
  acknowledgement; ``QOP_ENABLE`` restarts the queue's state (no descriptors, no head, no
  descriptor end).

Latency and throughput
----------------------

- Grant to payload AW on an idle block: 10 cycles measured (budget 20) with descriptors
  answered within 1 to 4 cycles.
- One frame per two cycles through selection, issue and AW generation (frame start with its
  first descriptor, then one AW per cycle), above the 2.96 cycles per frame of 128-byte frames
  on both ports. Measured by the unit test that holds rxdma (``make
  build/unit/rxbuf/result``, Dual): 3,000 128-byte frames on both ports over 64 queues at
  167 Mpps (168.9 offered) with 200-cycle write responses, no drop.
- Write responses: 128 tags cover 169 M writes/s at 200 cycles (Little's law: about 70).
- Compact's 4 write slots. The memory of the performance runs answers a write 200 cycles
  after its last W beat, so a write of ``n`` beats (16 bytes each) holds its slot for
  ``n + 204`` cycles: measured 224 cycles for 20 beats from the AW register load to the
  response at rxdma (the n beats, the memory's 200 cycles, and about 4 cycles of registers
  and handshakes: the AW register and the AXI unit's AW slice, the first W beat one cycle
  behind its AW, the AXI unit's B register). With one write per frame of ``L``
  bytes, 4 slots carry ``4 x 500 MHz / (ceil(L / 16) + 204)`` frames/s. At 25 Gb/s a frame
  with its 24 bytes of preamble, FCS and gap arrives every ``0.16 x (L + 24)`` cycles, so the
  slots keep up when ``4 x 0.16 x (L + 24) >= ceil(L / 16) + 204``, which holds from about
  330 bytes (328). For 320 bytes: 20 beats, 224 cycles, 4 / 224 x 500 MHz = 8.93 M frames/s
  against 9.08 M at line rate (1.7% short); for 336 bytes: 225 cycles, 8.89 M against
  8.68 M. The architecture's "about 10 M frames/s, line rate from about 300 bytes" is
  4 / 200 cycles, which leaves out the burst's own beats and the turnaround.
- A frame longer than its buffer takes one write per buffer. With 256-byte buffers a
  320-byte frame is a 16-beat and a 4-beat write; the second AW follows the first at once
  and its beats follow the first's 16, so both hold a slot for about 220 cycles and only two
  frames are in flight: about 4.5 M frames/s, half the line rate. Measured by ``perf_rx`` on
  Compact with 5,000 frames at 25 Gb/s (seed 1): 320-byte frames into 256-byte buffers
  (the default) 2,472 dropped; into 512-byte buffers (``+rx_buf_log2=9``) 65 dropped;
  336-byte frames into 512-byte buffers (``+rx_frame_len=336 +rx_buf_log2=9``) none, and
  none at 352 and 384 bytes. With the write slot freed only at the frame's in-order
  retirement (two cycles later) the first two were 2,495 and 108.
- Per queue: a head frame's next head event comes 3 cycles after its dequeue and the queue is
  eligible 2 cycles later, so one queue alone sustains about one frame per 8 cycles.
- Reservation (section "Reservation"): a frame's piece bound is held from its issue to its
  last AW (about 10 cycles), then only the pieces written hold slots until their responses.
  On Dual the 128 slots and 256 ring entries leave room for the bound of every frame in flight.
  On Compact a frame that finds fewer free slots than its bound is issued as the partial
  frame and takes the rest as they free up, so the 4 slots stay in use; the next frame waits
  for that frame's last AW. Measured on Compact by ``perf_rx`` (5,000 frames, seed 1, commit
  ae45e14): 320-byte frames into 256-byte buffers 2,472 dropped, as many as without the
  reservation; 336-byte frames into 512-byte buffers none. Without the partial frame's issue
  on its own function's outstanding write (a free slot required), the second lost 61 frames
  and the first 2,570: a frame waiting at issue reaches its AW about 10 cycles after the slot
  frees.

Function-level reset
--------------------

A reset of function ``f`` scrubs its queues (``QOP_SCRUB``: new epoch, enable cleared) while
the other functions' frames go on, and their payload writes may be held by the memory for
any time. The function manager's drain of ``f`` waits for ``rxbuf_fm_idle[f]`` (no cell of
``f`` in the RX buffer) and for ``f``'s own outstanding writes (``axi_fm_wr_outst[f]``).
rxdma serves frames in selection order through resources shared by all functions (the
selection FIFO, the frame credits, the row stream from rxbuf, the AW generator, the
retirement ring, the write slots); none of them makes a frame of ``f`` keep its cells
while it waits for another function's write responses:

- A selection not yet issued holds no cell: its frame stays in rxbuf's queue list until
  the dequeue, and the scrub flushes it there (counted by rxbuf). The selection may wait at
  the FIFO's head, behind another function's selection that waits for its reservation;
  when it reaches issue it is dropped (its queue enabled again with another epoch) or
  issued without descriptors and consumed without writes (rxbuf hands it over empty), so it
  never produces an AW or a W beat.
- An issued frame has its ring entries and write slots reserved (section "Reservation").
  From its dequeue to its last row released it waits only for the AXI AW and W handshakes,
  for the frames issued before it (at most ``FrmCredits - 1``, each reserved as well) and,
  for the partial frame only, for its own function's write responses. The frame credits, the row
  stream and the AW generator are all taken in dequeue order, so they move at that pace. A
  frame of ``f`` that starts at the AW generator after the scrub is consumed without writes
  (stale epoch): its rows are released without W, its cells are freed and its function's
  space returns with its last row. A frame of ``f`` already writing when the scrub comes
  finishes its pieces, to ``f``'s own old buffers under its own stream ID, and the drain
  waits for those responses (they are ``f``'s own outstanding writes).
- Retirement stays in order. A frame of ``f`` written or consumed before the scrub may
  retire long after it, behind another function's held writes; it then holds no cell and
  no write slot, its completion is dropped (stale epoch), and its drop event carries the
  old generation, which the statistics unit discards.

Bound. After the later of the scrub of ``f``'s last queue and ``f``'s last write response,
every frame of ``f`` that rxdma holds has released its last row within
``T_rx = FrmCredits x (beats + pieces x (1 + cmpl_beats)) + 16`` cycles: at most
``FrmCredits`` frames are between dequeue and last row, each of at most ``beats`` W beats
of a 1,536-byte frame (24 Dual, 96 Compact) and ``pieces`` AWs (at most 12), and the AXI
unit's round robin between rxdma and cmpl puts at most one completion burst
(``cmpl_beats``: a 64-byte line, 1 beat Dual, 4 Compact) before each of rxdma's bursts;
16 cycles cover the issue, the frame start, the AW register and the AXI unit's slices.
Dual: ``8 x (24 + 12 x 2) + 16 = 400``; Compact: ``8 x (96 + 12 x 5) + 16 = 1,264``. The
function manager page, section "Reset length bound", takes this within its term ``P``.
It assumes, as that bound does, that the AXI4 subordinate takes requests and W beats.

Limits that remain:

- Write slots and ring entries are shared by all functions without a per-function share:
  one function's held writes can hold every write slot (and, with its frames retiring
  behind them, the ring), and the other functions' frames then wait at issue, in the RX
  buffer within their own quotas, until responses return. That is a coupling of
  bandwidth, not of reset length; it is not built.
- The retirement ring (``2 x rx_wr_outst``, at least 16) is never the limit of the write
  slots while its allocated entries are writes not yet answered. Entries whose writes are
  answered but that wait to retire behind an earlier unanswered one still count against it:
  one function's held write at the ring's oldest entry, with more than ``rx_wr_outst`` later
  pieces answered behind it, makes the ring the limit (the bandwidth coupling above).
- A disable's or stop's acknowledgement waits for the retirement of the frames selected
  before it, which is in order, so also behind another function's held writes (a stop's
  error shows that much later). A reset uses ``QOP_SCRUB``, which needs no
  acknowledgement.
- The piece bound reserves a second piece for every buffer part of more than 64 bytes,
  although few buffers cross a 4 KB line; on Compact's 4 slots this can take a frame's
  place: see "Latency and throughput".

Assumptions on the neighbours
-----------------------------

- dfetch answers every accepted descriptor request with ``count`` descriptors in request
  order, and sends no availability for a queue after acknowledging its disable.
- The RX queue ranges in the function table match ``qcfg.func`` of the pushes.

Verification
------------

``ebt_rxdma_epoch_chk`` keeps its own count of each RX queue's epoch changes from the queue
configuration pushes (every enable, disable and scrub; a stop keeps the epoch) and its own
enable flag, mirrors the selection FIFO and the frames between issue and frame start, and
asserts: a selection is dropped as stale only when its queue's epoch changed since the
selection and the queue is enabled again, and such a selection is never issued while the
queue is enabled; descriptors are requested exactly for the frames whose queue is enabled at
issue; a frame issued with its descriptors, whose queue's epoch has not changed since its
selection and that no write error stopped, is never consumed without its writes when rxbuf
hands it over (not empty, not a drop after a descriptor-read error). A frame of a function
that is not reset can therefore not be lost in the writer without a failing assertion.

``ebt_rxdma_resv_chk`` keeps its own counts of the write slots loaded and reserved and of the
ring entries allocated and reserved, from the issue, AW load, write response, ring
allocation, retirement and release events, and asserts: they equal the design's counts and
never exceed ``rx_wr_outst`` and ``RetDepth``; an AW is loaded from a reserved slot, except by
the partial frame past its reservation, and then only with a slot free; every ring
allocation takes a reserved entry; a frame never takes more pieces than its bound; at most
one partial frame at a time, issued without a free slot only when its function has a write
outstanding, and no frame is issued while it has AWs to load; a selection
dropped as stale asks rxbuf and dfetch for nothing. From its own map of AXI tags loaded and
not answered it asserts that a write response answers a busy tag and that an AW takes a tag
that is free or freed by the response of the same cycle (tags unique among outstanding
writes, whether they are the ring entries or taken from the tag bitmap).

The reservation's checker is bound in every top-level run and in the rxbuf unit tests of
``make test``. Runs of single tests (``dv/tests/run_test.sh``, seed 1 unless named):

- Commit ae45e14 (the reservation, a retirement ring of as many entries as write slots), on
  Compact: ``flr_hold``, ``flr_pair`` (also ``+payload``), ``flr_pf``, ``flr_rx``,
  ``flr_stall``, ``flr_random`` (seed 2, ``+by_disable``, seed 3 ``+by_disable``, seed 2
  ``+late``), ``rx_basic`` (seeds 1, 2), ``rx_quota``, ``desc_err``, ``rx_latency`` (76
  cycles) and ``perf_rx`` with 336-byte frames pass, ``flr_random`` seeds 1 and 13 fail (a
  TX error counter), ``perf_rx`` with 320-byte frames drops 2,472 and ``perf_rx64`` 74,015;
  ``dv/unit/rxbuf_compact`` and ``dv/unit/rxbuf`` (Dual) pass. On Dual, where the partial
  frame's issue on its own function's outstanding write needs every one of the 128 slots
  taken to act: ``flr_hold`` (58 cycles after the later of request and last response),
  ``flr_pair`` (also ``+payload``), ``flr_pf``, ``flr_rx``, ``flr_random`` (also
  ``+by_disable``), ``rx_basic`` (seeds 1, 2), ``rx_quota``, ``desc_err``, ``rx_latency``
  (70 cycles) and ``perf_rx`` (0 drops in 100,000 128-byte frames) pass and ``flr_stall``
  fails (the retirement ring of 128 entries, as many as the write slots).
- Commit 00ae1b9 (the ring of ``2 x rx_wr_outst`` entries and, on Dual, the AXI tags from
  the tag bitmap), on Dual: ``flr_stall`` seeds 1 to 3 (its reset of function 1 with 128
  writes of function 2 unanswered, done 78 cycles after the request), ``flr_hold`` (58
  cycles), ``flr_pair``, ``flr_pf``, ``flr_rx``, ``flr_random``, ``rx_basic``,
  ``rx_quota``, ``desc_err``, ``rx_latency`` (70 cycles) and ``perf_rx`` (0 drops in
  100,000 128-byte frames, 82.24 M frames/s per port, the line rate) pass; on Compact
  (ring 16, tags the ring entries) ``flr_stall`` and ``flr_random`` seed 2 pass and
  ``flr_random`` seeds 1 and 13 fail (the transmit drain lets an error completion of the
  function's old incarnation count after the statistics scrub, not an rxdma fault);
  ``dv/unit/rxbuf`` and ``dv/unit/rxbuf_compact`` pass with the tag assertions.

flr_rxq places frames of a reset function behind another function's held writes in rxdma
(:doc:`verification`). A planted fault, applied to a copy, that reserves a frame's whole piece
bound of write slots without checking the free slots fails ``a_pend_ref`` of
``ebt_rxdma_resv_chk`` in ``dv/unit/rxbuf_compact`` (seed of its plusargs, cycle 7,595).

``ebt_rxdma_chk`` asserts on the drop events: causes ``RXB_DROP_DESC_ERR`` and
``RXB_DROP_QUEUE_OFF`` only, length zero; a ``DESC_ERR`` event only in the cycle its
no-buffer completion (same queue and function) is loaded; a no-buffer completion with length
zero, at least one buffer and no flag but ``no_buf``.

``ebt_rxdma_drain_chk`` keeps its own record of the last ``QOP_DISABLE`` or ``QOP_STOP`` push
of an RX queue and its own count, per queue, of the frames between their selection and their
retirement (a stale selection retires at its drop; the frames that started in the AW
generator retire in the order they started, mirrored), and asserts: an acknowledgement
answers that push, once, after rxbuf's flushed event of the queue; unless the queue was
enabled or scrubbed since the push (qm then gave the drain up), no frame of the queue is
left in the writer and no completion request of it waits in the output register.

The queue operations are tested by ``dv/unit/rxdma`` (Dual) and ``dv/unit/rxdma_compact``:
rxdma with rxbuf in front of it, the testbench playing qm (one disable or stop at a time),
dfetch's descriptor cache, the memory (write responses of one queue can be held) and cmpl
(completions can be held). Its model, from the interface specification: an acknowledgement
answers the disable or stop, once, and comes only when no payload write of the queue waits
for its response and no completion request of it for cmpl; after a stop every buffer written
in the queue's enable has its completion by then; after it no payload write, descriptor
request or completion of the queue comes until the next enable, whose frames complete with
the new epoch from descriptor zero; frames of other queues are all delivered, and each frame
counts once, as one completion or one drop event (rxbuf's or rxdma's). Cases, each queue
enabled again at once after its acknowledgement: a stop of an idle queue (after frames, and
without any; acknowledged 4 cycles after the push), a stop and then a disable; a stop, and a
disable, of a queue with frames being written (their responses held) and more waiting behind
a held AW channel: no acknowledgement while the responses are held, nor, after the stop,
while cmpl holds the queue's completion; every frame written before the stop completed
(acknowledged about 1,125 cycles after the push, the test's hold); a stop whose count is two
frames (the queue's written one, its response held, and another queue's frame waiting at
issue for dfetch) while two (Compact) or three (Dual) selections made after the stop wait
behind them and their queues are scrubbed and enabled again, so that those selections are
dropped as stale: the acknowledgement still waits for the response; a payload write error,
the testbench's stop 2 to 20 cycles after the report (as qm's drain engine), then the
acknowledgement; then 30 (Compact) or 40 (Dual) random rounds of a stop or a disable of a
queue under traffic, write responses of random latency and completions held at random, some
stops followed by a disable, the enable at once or later. Both pass seeds 1 to 20 (Compact to
40). Planted faults, each applied to a copy, Compact seeds 1 to 3: the stop starting no drain
(no acknowledgement of the idle queue's stop); every stale selection counted by the drain
(the stop of the stale case acknowledged with the write unanswered, caught by the
testbench's model with the assertions off too); a frame retired when its completion is
loaded rather than taken (``a_retire_at_take``; with the assertions off the testbench's
model: an acknowledgement with the queue's completion not taken).

Tested together with rxbuf by ``dv/unit/rxbuf`` and ``dv/unit/rxbuf_compact``; see
:doc:`unit_rxbuf` for the list. SLVERR and DECERR are injected at random on the failing buffer.
The testbench's memory counts the payload writes between AW and B and fails above
``rx_wr_outst`` (it prints the largest count: 4 on Compact, 16 on Dual with its short
responses); a planted fault that ignores the write limit fails it on Compact. At the top
level the AXI unit's checker asserts the same limit on the manager port.
The unit test connects the drop events and prints them by cause (a random run on Dual gives
a few ``QUEUE_OFF`` events from frames whose queue was disabled or stopped under them); it
does not predict them, and it sends no descriptor-read error, so the no-buffer path is
exercised at the top level only.
The stop after a descriptor-read error is tested at the top level by ``desc_err`` (RX rounds:
every frame placed before the failing beat written and completed, then the stop with cause and
index); dfetch's side of the ``last`` availability by the dfetch unit test.
A queue's eligibility bit cleared at its disable, stop or scrub: the unit test holds the
writer (AW never ready) and sends frames to six queues of other functions until the search
waits for room (the selection FIFO past its room mark); a queue of function 2 with a head
frame and its buffer cached is then eligible and not selected when it is scrubbed and
enabled again at once with 256-byte buffers and none posted; a frame of two buffers comes,
the writer is released, and for 3,000 cycles the queue's frame must be neither dropped nor
written, then delivered once its two buffers are posted. With the clear removed (in a copy,
``q_off_valid`` tied to zero) the stale bit grants the restarted queue and the frame is
selected as a drop without buffers: ``a_drop_bufs`` of ``ebt_rxdma_chk`` fails on both
configurations, seeds 1 to 3 (with that assertion also removed, ``a_dreq_count``, a request
of zero descriptors); the design passes seeds 1 to 3 on both.
Not tested: a write error on a multi-buffer frame's middle piece, descriptor responses slower
than 4 cycles.
