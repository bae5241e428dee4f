Descriptor fetcher (dfetch)
===========================

``ebt_dfetch`` (``rtl/dfetch``) prefetches TX and RX descriptors from the host rings into a
16-entry cache per queue and hands them to txdma (TX, one packet per request) and rxdma (RX,
a count per request). It is the only reader of descriptor rings. Channels are those of
:doc:`interfaces` (sections "Queue configuration push", "Doorbells", "Descriptor cache",
"AXI clients" and "Error reports"); descriptor formats are in :doc:`host_interface`.

Files: ``ebt_dfetch_pkg.sv`` (internal records), ``ebt_dfetch.sv`` (top: configuration
register, work list, output FIFOs, address stage, drain acknowledgement),
``ebt_dfetch_engine.sv`` (per-queue state pipeline), ``ebt_dfetch_tags.sv`` (read tags, beat
placement, retirement), ``ebt_dfetch_stream.sv`` (one direction's cache RAMs and read-out),
``ebt_dfetch_chk.sv`` and ``ebt_dfetch_bind.sv`` (assertions).

Block diagram
-------------

::

   qcfg --> [cfg reg] --+
   doorbell ------------+--> engine s0 (arbiter, state RAM read)
   txdma / rxdma req ---+        s1 (RAM word, forward, issue size, TX packet length)
   stream query --------+        s2 (forward, next state, write back, outputs)
   retire (tags) -------+        s3 (pending bits, work-list push)
   work list (FIFO) ----+          |
        ^                          +--> tag activate / release / stale
        +---- push ----------------+--> address stage --> AR FIFO --> dfetch_axi_ar
                                   +--> TX / RX stream job queues --> responses
                                   +--> availability FIFOs (TX per port, RX), qerr FIFO
   axi_dfetch_r --> r_s0 --> tag table --> cache bank writes (lane enables)
                                  +--> done, age matrix --> retire --> engine

Queue naming and state
----------------------

Inside the unit a queue is ``qx = {rx, qid}``: TX queues first, then RX queues (2,048 on
Dual, 16 on Compact). Every index is a 16-bit ring index counting descriptors; entry
``index mod 2^ring_log2`` of the ring is read.

The state RAM (``ebt_ram_1r1w``, one word per queue) holds, per queue:

=========== ===== =====================================================================
field       bits  meaning
=========== ===== =====================================================================
prod        16    producer index of the last doorbell
fetch       16    next index to read; slots before it are reserved
valid       16    slots before it hold returned descriptors (contiguous)
cons        16    next index handed to txdma or rxdma; slots from here on are in use
eopmap      16    TX: eop descriptors among the slots [cons, valid), by slot
epoch       4     epoch of the last configuration push
ring_log2   4     ring size
base        58    ring base [63:6]
func, port  7     function (AxUSER and outstanding counts), TX port
err         1     queue stopped by a read error or a bad descriptor: no fetch from here on
held        1     the error of ``err`` is not yet reported (good work still to be used)
hcause      4     cause of the held error; its index is ``valid``
open_tso    1     TX: ``tso`` of the first descriptor of the packet whose eop is not yet
                  cached (the packet a later read completes)
=========== ===== =====================================================================

so ``cons <= valid <= fetch`` and ``fetch - cons <= 16``. The enable bit and the
work-list pending bit of every queue are flops with reset (2 x 2,048 bits on Dual); the RAM
word is written whole by ``QOP_ENABLE`` before any field is used, so the RAM needs no
initialisation.

Cache organisation
------------------

The slot of descriptor ``i`` is ``i mod 16``. Because rings are 64-byte aligned and hold at
least 16 entries, the byte lane of descriptor ``i`` in a beat is ``i mod (beat bytes /
descriptor bytes)``, which equals the slot's low bits. Each direction's cache is therefore
built from single-lane RAM banks, one per descriptor lane of a beat:

============ ======= ============ ============== =========================================
cache        banks   bank width   bank depth     Dual total (Compact)
============ ======= ============ ============== =========================================
TX           4 (1)   128 bits     4,096 (128)    1,024 x 16 x 128 = 2 Mbit (16 kbit)
RX           8 (2)   64 bits      2,048 (64)     1,024 x 16 x 64 = 1 Mbit (8 kbit)
============ ======= ============ ============== =========================================

A returning beat writes all its lanes in one cycle (one row address, a write enable per
bank), so 4 TX or 8 RX descriptors land per cycle at 512 bits; a stream reads one
descriptor per cycle from the bank of its slot. Unaligned reads need no shifting: a lane is
written when its descriptor belongs to the read.

Other storage: the work list is an ``ebt_fifo`` of NumQ entries (RAM based on Dual,
2,048 x 11 bits); the tag table (32 tags: queue, first index, count, epoch, beat count, first
failure, eop mask) and the 32 x 32 age matrix are flops; output FIFOs are 8-entry flop FIFOs.

Engine
------

Every change of a queue's state is an event through one read-modify-write pipeline, one
event per cycle:

* s0: arbitration and RAM read. Fixed priority: configuration push (at most one per 8
  cycles; always taken the cycle after it arrives), retire; then round
  robin (``ebt_rr_arb``) among txdma request, rxdma request, work-list issue and doorbell.
  A source is eligible only when the FIFOs its event may push have room for it and the two
  events ahead of it; an issue also needs a free tag (taken at s0 from a priority encoder).
* s1: the RAM word, replaced by the result of the event that left s2 in the previous cycle
  when it is for the same queue (the RAM returns the old word on a same-cycle write). The
  issue size and the TX packet length are computed here: an issue or a txdma request is
  never selected right behind an event of its own queue (one cycle of spacing), so the word
  at s1 is already final for them.
* s2: the word again replaced by the result of the previous event when it is for the same
  queue; next state, write back (RAM and enable flops), outputs.
* s3: the work list. The queue's pending bit (flops, read and written only here, in event
  order) and the refetch rule below decide whether the queue is pushed.

Events at s2:

* ``QOP_ENABLE``: all indices zero, eopmap zero, configuration fields, enabled.
  ``QOP_DISABLE``, ``QOP_STOP``, ``QOP_SCRUB``: not enabled, new epoch, every outstanding
  read of the queue marked stale, a held error report cancelled; for ``QOP_DISABLE`` the
  drain acknowledgement is armed.
* Doorbell: ``prod`` = the doorbell's producer index (the latest, per qm's coalescing).
* Issue (work-list entry): ``n = min(8, prod - fetch, 16 - (fetch - first), descriptors to
  the ring end, descriptors to the next 4 KB boundary)``; when ``n > 0`` the reserved tag is
  activated with ``{queue, fetch, n, epoch}``, ``fetch += n`` and the read goes to the
  address stage (address ``base + (fetch mod 2^k) x size``, ``len`` from the first beat's
  offset plus ``n x size``); otherwise the tag is released. The pending bit is cleared.
* Retire (a read returned, in per-queue issue order): when the queue is enabled, not in
  error and of the read's epoch, ``valid += kept`` (kept = descriptors before the first
  failure), eop bits added; TX: one availability entry with the count of kept eop
  descriptors (whole packets) and each packet's large-send flag, expanded to one
  ``dfetch_txsched_avail`` event per packet on the queue's port; RX: one
  ``dfetch_rxdma_avail`` with the kept count. The large-send flag (``tso``) of a packet is
  the ``tso`` bit of its first descriptor, which may have come back in an earlier read: s1
  walks the read's kept descriptors in ring order (eop and tso masks rotated to the first
  index) and gives each packet the read completes the tso of the descriptor after the
  previous eop, the first packet as if the read began a packet; at s2, when the read does
  not begin a packet (``valid != cons`` and no eop cached at slot ``valid - 1``), the first
  packet takes the queue's ``open_tso`` instead. ``open_tso`` then becomes the tso of the
  packet the read leaves open. Reads carry at most 8 descriptors, so the entry holds 8
  flags in packet order. A failure sets
  ``err`` (no further fetch; reads already outstanding retire without effect) and fixes the
  error ``QERR_DESC_RD`` or ``QERR_BAD_DESC`` at index ``first + kept`` (= the new
  ``valid``). The report is sent at once only when no good work precedes the failing index
  (TX: eopmap empty, no whole packet cached; RX: ``cons = valid``); otherwise it is held
  (``held``, ``hcause``), see "Descriptor errors" below.
  TX: sixteen cached descriptors without an eop (``valid - cons = 16``, eopmap empty) is a
  packet longer than 16 descriptors: ``QERR_BAD_DESC`` at the packet's first index
  (``cons``), reported at once (no whole packet can be cached then).
* txdma request: stale answer when the queue is not enabled or the request's epoch differs
  (or, defensively, when no whole packet is cached); else the packet length is the distance
  to the first eop at or after ``cons`` (eopmap rotated by ``cons mod 16``, priority
  encoder), ``cons`` advances and the packet's eop bits are cleared; a stream job follows.
  When an error is held and the eopmap is now empty, the held report is sent.
* rxdma request: ``count`` descriptors from ``cons``; a stream job follows. When an error is
  held and ``cons`` now equals ``valid``, the held report is sent.

Both requests may send a report, so they are eligible only while the qerr FIFO has room
(as the retire already is).

After every event a queue needs a fetch when it is enabled, not in error, ``prod != fetch``
and either at most 8 slots are used (half the cache free) or, for TX, a slot is free and no
whole packet is cached. Without that second case a packet of 9 to 16 descriptors whose head
part is cached could never complete, because only its own consumption frees slots. A queue
that needs a fetch and is not pending is pushed on the work list and marked pending; the
issue event clears the bit and pushes the queue again at the tail if it still needs a fetch
(round robin among queues).

``first`` is ``cons``, or, when a stream still has to read slots of the queue, the first of
them: the stream of the queue's direction keeps its waiting jobs in flops and answers the
engine's query (at s1, for the queue of the issue) with the first index of the oldest job
of that queue (the current job's next slot first). A consumed slot is thus free for the
refetch rule at once, but no read reserves it before the stream has read it, so a returning
beat can never overwrite a descriptor still to be streamed; no event is needed to free
slots.

Tags, placement and retirement
------------------------------

Tags ``0 .. desc_rd_outst - 1`` (32 Dual, 8 Compact), all distinct among outstanding reads.
R beats (no ready) are registered once; the next cycle the tag's entry gives the lanes of
the beat that belong to the read (from the first index mod lanes and the beat number) and
the cache row ``{queue, slot / lanes}``; beats of different tags may interleave in any order.
Each tag collects, by slot, the eop and tso bits of its kept TX descriptors.
The first error beat (SLVERR or DECERR) fixes the kept count at the read's first descriptor
in that beat; the first zero-length TX descriptor fixes it at that descriptor; beats from
the failing one on are not written. The last beat marks the tag done.

Reads of one queue must retire in issue order so that ``valid`` only crosses contiguous
returned slots: at activation a tag's age-matrix row records every outstanding tag of the
same queue; a done tag retires when its row is empty (priority encoder), and its column is
cleared when it retires. A stale tag (queue disabled since the issue) retires without an
engine event; its beats were not written. The engine also drops a retire whose epoch is
not the queue's.

Descriptor errors
-----------------

The architecture's rule for an error response on a descriptor read is that descriptors of
beats before the error are kept and used and the queue stops at the failing index. qm
answers an error report with ``QOP_STOP`` (new epoch), which stops new work in every unit:
dfetch empties the cache (a later request of the old epoch gets a stale answer), txsched
grants no further packet of the queue, rxdma selects no further frame of it. Work already
taken goes on (:doc:`interfaces`, "Queue configuration push"): on TX every job granted
before the stop runs to its end, a large send whose probe was granted before it with all
its segments. A report sent as soon as the failing read retires would therefore discard
the good descriptors of the same batch that no request has taken yet. dfetch holds the
report back instead:

* at the failing retire the queue gets ``err`` (no read is issued beyond the failing index
  from then on, the refetch rule and the issue size both check it) and the good
  descriptors are made available as usual;
* TX: the report is sent when txdma has asked (``txdma_dfetch_desc_req``) for every whole
  packet before the failing index, i.e. by the request that empties the eopmap.
  Descriptors of a partial packet before the index (no eop before it) can never form a
  packet; they are not waited for. With no whole packet cached the report is sent at once;
* RX: the report is sent when rxdma has read every cached descriptor before the failing
  index, by the request that makes ``cons = valid``. rxdma reads descriptors only for
  frames, so the report is released only once frames have taken the buffers before the
  failing index; until then the queue keeps receiving into them.
  The failing read's availability event is marked ``last`` (sent even when it adds no
  descriptor), so rxdma knows that no more will come: a head frame that needs more buffers
  than are left takes the rest and is dropped (:doc:`unit_rxdma`, "Stops and
  descriptor-read errors"), which releases the report;
* the report carries the cause and the failing index (``valid``). qm's stop then finds the
  good work taken; the stream answers the requests already accepted (it does not check
  epochs), so the descriptors reach txdma and rxdma;
* a disable, stop (an error of another unit) or scrub in the meantime cancels the held
  report: the queue is being shut down anyway.

A zero-length TX descriptor (``QERR_BAD_DESC``) follows the same path (the packets before
it are sent).

In the full block: dfetch knows when txdma has asked for a packet's descriptors (RX: when
rxdma has read them), not when the packet has left or the frame has been written. When the
report is released every whole packet before the failing index has been asked for, so its
job was granted and its descriptors reach txdma; the stop ends none of them: txdma keeps
the queue's epoch and a large send's segmentation context, txsched keeps granting the
send's continuations, txoff keeps its live send. Each packet is sent with its completion, a
large send with every segment (a failed one ends with its completion, as any failed send);
on RX each frame that took a buffer before the failing index is written with its
completion. qm makes the error visible only after its drain engine has seen the stop
through (inter-unit interfaces page, "Error reports"): the acknowledgement of the txsched
instance of the queue's port (every job of the queue back, no large send in progress) or of
rxdma (every frame selected before the stop retired), then cmpl's drain of the queue's
completions and their interrupts. So when Q_STATUS first shows the error and the function
event is raised, that work is done, and an enable or a disable written then finds none of it
in flight. A stop that comes from another unit's error report (a completion-write error, for
example) finds no held report: a job granted before it whose descriptor request reaches
dfetch after it is answered stale (the cache is gone) and is flushed without a completion.

Disable, stop and drain acknowledgement
---------------------------------------

A disable, stop or scrub ends the queue's current enable at once: the cache is logically
empty (the next enable restarts every index), late data of its reads is discarded (stale
tags, epoch check), and requests carrying the old epoch get a stale answer. qm handles one
disable at a time; ``dfetch_qm_qack`` is sent when no read of the queue is outstanding
(stale ones included, parallel compare over the tag table), the stream of its direction is
idle and its direction's availability FIFOs are empty (so that no late availability event
can reach a re-enabled queue).

Choices where the specification leaves room:

* ``QOP_STOP`` clears the cache like a disable (abort on disable or stop); the error report
  that causes it is held until the good descriptors are used (section "Descriptor errors").
* A too-long packet is reported at its first descriptor's index.
* The descriptor index returned with each response is the 16-bit ring index.
* An rxdma request for a disabled queue is still answered with ``count`` responses (the
  response has no stale flag); rxdma drops them.
* RX refetch uses the half-free rule only. It cannot stall a queue that has descriptors
  posted, for every frame the RX buffer delivers and every buffer size the specification
  allows: rxdma asks for a frame's descriptors once its cached count covers the frame, and
  a frame of at most 1,536 bytes (oversize frames are delivered truncated to that) in
  buffers of at least 2^8 bytes needs at most ``ceil(1536 / 256) = 6``. A queue with
  ``prod != fetch`` fetches whenever ``fetch - cons <= 8``; when it does not, at least 9
  slots are reserved from ``cons``, and once its reads have returned (they always do, or
  the queue enters error) at least 9 descriptors are cached and not yet asked for, which
  covers any frame. A stall needs a frame of 10 or more buffers, that is buffers under
  154 bytes. Slots a stream still has to read make an issue find no room (it is released
  and the queue listed again), never a stall: the stream empties them without an event.
  The unit test proves the rule at the smallest buffers with the largest frames (section
  "Verification").
* An RX queue whose read error is held (see "Descriptor errors") with fewer good
  descriptors before the failing index than its head frame needs is not covered by the
  refetch rule; the availability marked ``last`` lets rxdma take the rest (dropping that
  frame), so ``cons = valid`` is reached and the report is sent.

Latency and throughput
----------------------

* Doorbell accepted to AR valid on an idle unit: 10 cycles on Dual (engine s0-s3, RAM work
  list, engine s0-s2, address stage, AR FIFO), 8 on Compact (flop work list); measured by
  the unit test. Budget: 12 in dfetch.
* Last R beat to availability valid: about 6 cycles (R register, tag update, retire
  selection, engine s0-s2, availability FIFO); not measured at unit level.
* R beats: one per cycle, any interleaving, no stall (no ready).
* Engine: one event per cycle. An RX descriptor taken one per request costs about 1.4
  events (the request, one eighth each of issue, retire and an eight-descriptor doorbell),
  so the engine carries about 0.7 descriptors per cycle; 128-byte frames on both ports need
  169 M/s = 0.34 per cycle. The unit test measures 0.52 per cycle (one descriptor per
  request over 12 RX queues, doorbells of 8, its rxdma model keeping at most 4 requests
  open). Doorbells are taken one per cycle when the engine has nothing else; under full RX
  load about half the engine's slots remain for them.
* Streams: one descriptor per cycle per direction.

Timing notes: a generic-gate mapping with Yosys and abc (two-input gates and multiplexers,
longest topological path) of the unit's RTL of commit 3e03b9f gives 57 levels for the unit
(s1: stream query, forward multiplexer and the five-way minimum of the issue size) and 52
for the tag table (retirement priority encoder to the age-matrix update); the s2
read-modify-write loop (forward multiplexer, 16-bit adds) is shorter. On ASAP7 the unit
alone meets the 2.0 ns clock after fanout buffering on both configurations (Dual ``make
synth-units SYN_CFG=dual``, commit db37cc4, +250.9 ps; Compact ``make synth
SYN_CFG=compact SYN_UNIT=dfetch``, commit e62def8, +210.6 ps) and passes its Compact layout
(``make pnr SYN_CFG=compact``, commit fa509fe; implementation page, "Results").

Verification
------------

Unit tests ``dv/unit/dfetch`` (Dual) and ``dv/unit/dfetch_compact`` (Compact), one
testbench ``tb_dfetch.sv``; seeds 1-4 pass on both (seeds 1-20 on commit b871cdd, whose
testbench has no RX case with too few good descriptors). The testbench models are written from
the interface and host-interface pages:

* host memory with TX and RX rings on 12 TX and 12 RX queues (all 8 + 8 on Compact), ring
  sizes 16 to 64, bases just below 4 KB boundaries; a driver writes descriptors (TX whole
  packets of 1 to 16 descriptors) and rings doorbells;
* an AXI memory model: random AR ready, data captured when the read is accepted, latency 4
  to 64 cycles, beats of ready reads sent in random order (out of order across tags and
  beat-interleaved); it checks distinct tags, no 4 KB crossing, no read past the ring end,
  descriptor alignment and the function;
* txsched, txdma and rxdma models: availability counted per queue (never more than 16),
  requests with random counts, every descriptor checked against the ring content in ring
  order, eop on the last of each packet, stale answers only for disabled queues;
* disables of busy queues (with reads in flight), drain acknowledgement only when no read
  of the queue is outstanding, re-enable with a new ring at the same place in memory so that
  late data would be caught;
* scrubs of busy queues (a function-level reset whose drain timed out sends ``QOP_SCRUB``
  with reads in flight and enables the queue again without an acknowledgement): a queue's
  reads in flight at its scrub are answered 700 to 800 cycles later, after the new enable's
  reads of up to 24 descriptors have filled the same cache slots; every descriptor of the
  new ring must still be the one written (at least one scrub with late beats per run; Dual
  seed 1: 3 scrubs, 6 late beats);
* an error response on a beat in the middle of a read on a TX and an RX queue, a
  zero-length descriptor, and a 17-descriptor packet (the consumer models read these queues
  slowly, so that good work is still cached when the error returns): the reported cause and
  index are checked; when the report arrives exactly the whole packets (TX) or descriptors
  (RX) before the failing index have been made available and all of them have been asked
  for by the consumer model; the stop follows within 2 to 13 cycles, as qm's would, and the
  consumer model must then have received exactly those descriptors (ring content and
  order); no read of the queue may be issued 300 cycles after the failing read completed.
  Against the unit without the held report this fails on every seed tried (1-16 Dual, 1-8
  Compact);
* a held report cancelled by a disable, on one TX and one RX queue whose consumer model
  stops taking work at the error (TX packets of one descriptor there, so that good work
  precedes the failing index): no report may follow, the drain acknowledgement comes and
  the queue is enabled again; at least one cancel per run is required;
* doorbell-to-AR latency on an idle unit (<= 12) and RX descriptor throughput (>= 0.34 per
  cycle), after a stretch of 16-descriptor read-outs with 4-cycle memory latency that would
  expose a slot refilled before it was streamed;
* the large-send flag on every TX availability event: the driver sets ``tso`` at random on
  every descriptor (a third of them), and the flag of each announced packet must be the one
  of its first descriptor, in ring order per queue (also while a queue is closing); packets
  of up to 16 descriptors are split over several reads, so first descriptors often return
  in an earlier read than their eop; both flag values must occur (Dual seed 1: 665 events
  checked, 222 set);
* RX refetch with the largest frames in the smallest buffers: a phase of 24,000 cycles in
  which the rxdma model asks for 6 descriptors at a time (a 1,536-byte frame in 256-byte
  buffers) and only once 6 are available, as rxdma does, while the host posts 1 to 7
  descriptors per doorbell on rings of 16 to 64 entries placed just below 4 KB boundaries
  (reads cut at ring ends and 4 KB), half with 60-cycle and half with 4-cycle memory
  latency. A queue with 6 or more descriptors posted and not yet asked for must get its next
  frame within 3,000 cycles, and every posted descriptor must be taken at the end (Dual seed
  1: 4,003 frames, Compact 3,700).

At the top level the flag reaches the schedulers in every TX test; tx_basic (Dual and
Compact, seed 1) and perf_tx (Dual and Compact, seed 1) pass with it.

A few planted faults were run against the test (kept count off by one, no age ordering,
drain acknowledgement ignoring outstanding reads, no 4 KB clipping, the stream query
ignored): each fails it. Two for this revision: every read taken as beginning a packet
(the first packet's flag from the read, not from ``open_tso``) fails the flag check; a
refetch threshold of 4 slots instead of 8 stalls a queue in the refetch phase (5 cached, 6
needed), which the stall check reports. Marking
tags stale on disable (the engine's ``stale_valid`` never set) was not caught by the
disable case, where the acknowledgement waits for every read and the late beats land before
the new enable's; the scrub case above catches it on both configurations, seeds 1 to 4
(a descriptor of the old ring delivered at index 0 of the new one).

* an RX read error held while the consumer's head frame needs more than the good
  descriptors before the failing index: the consumer model stops taking at the error and,
  once an availability marked ``last`` has arrived, asks for the rest in one request as
  rxdma does; the report must then come with the checks above (at least one such rest
  request per run). Every RX availability of zero descriptors must be marked ``last``, and
  ``last`` must come at most once per enable and only on a queue whose read failed.

Not tested at unit level: back-pressure on
``dfetch_qm_qerr`` longer than a few cycles,
several queues disabled at once, a stop from another unit while an error
report is held (same path as the disable), timing and area.
