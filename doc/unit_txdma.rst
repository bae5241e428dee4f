Transmit DMA reader (txdma)
===========================

``ebt_txdma`` (``rtl/txdma``, one instance shared by the ports) turns each scheduler job into
the bytes of a packet or of one segment of a large send: it asks dfetch for a packet job's
descriptors, keeps a large send in a segmentation context and cuts one segment per job, reads
the buffers over AXI in reads of at most 1 KB, places the returning beats in the port's
reorder ring, and drains every port in job order as a meta record followed by the packet
realigned to byte lane 0 (a continuation segment's payload to its lane). Channels are those
of :doc:`interfaces` (sections "Transmit path", "Large sends (TSO)", "Descriptor cache",
"AXI clients", "Queue configuration push" and "Error reports"); the descriptor format is in
:doc:`host_interface`.

Files: ``ebt_txdma_pkg.sv`` (internal records), ``ebt_txdma.sv`` (top: per-port segment and
error queues, queue epochs and hold bits, error report output), ``ebt_txdma_jobs.sv`` (job
intake, pending jobs, job and buffer queues, charges), ``ebt_txdma_col.sv`` (descriptor
collector and probe end, stage ``fin``), ``ebt_txdma_ctx.sv`` (segmentation contexts: valid
bits, send fields, cursors, descriptor RAM, lookup, frees by queue operations),
``ebt_txdma_cut.sv`` (segment cutter of continuation jobs), ``ebt_txdma_rd.sv`` (read walker,
tags, AR, read-data placement), ``ebt_txdma_drain.sv`` (one port's in-order drain, meta rebuild
and ring), ``ebt_txdma_pack.sv`` (one port's byte packer), ``ebt_txdma_fbusy.sv`` (per-function
transmit work for the reset drain), ``ebt_txdma_chk.sv``, ``ebt_txdma_jobs_chk.sv``,
``ebt_txdma_col_chk.sv``, ``ebt_txdma_ctx_chk.sv``, ``ebt_txdma_drain_chk.sv``, ``ebt_txdma_fbusy_chk.sv`` and
``ebt_txdma_bind.sv`` (assertions).

Block diagram
-------------

::

   txsched_txdma_job[p] --> rr_arb --> desc request reg --> txdma_dfetch_desc_req
                               |
                               +--> pending jobs FIFO (port, job)
   dfetch_txdma_desc_rsp --> rsp_s0 --> collector --> fin --+--> job queue[p] (meta, count)
                                           |                +--> charge[p]
                                           +--> buffer queue[p] (addr, len, func)
                                           +--> contexts: alloc (prio_enc), rows (1r1w RAM)
   continuation at the pending head --> cut: look, cut, emit --> eo --> buffer queue[p]
                                        |  (context fields, cursor, rows)  +--> charge[p]
   qcfg (DISABLE, SCRUB, ENABLE) --> contexts --> txdma_txsched_ctx_free[p]
   buffer queue[p] --> w0[p] (per-port cursor) --> rr --> w1 (beats) --> w2 (issue)
                                                              |   tag bitmap + prio_enc
                                                              |   reorder space[p]
                                                              +--> AR reg --> txdma_axi_ar
                                                              +--> segment queue[p]
                                                              +--> tag table (port, position)
   axi_txdma_r --> r_s0 (tag lookup) --> r_s1 --> ring RAM[p] write, arrived bit, error bit
   job queue[p] + segment queue[p] --> drain[p] --> meta reg (k, offset, lane rebuilt)
                                                     --> txdma_txoff_meta[p]
                                          +--> ring read --> pack[p] --> txdma_txoff_*[p]
   drain[p] error --> qerr FIFO[p] --> rr --> txdma_qm_qerr

Job intake and descriptors
--------------------------

Jobs of the ports are taken round robin (``ebt_rr_arb``), one per cycle at most. A port's job
is eligible when its job queue has a free entry counted from acceptance (depth
``Cfg.tx_jobs_port``, the scheduler's credit count, so a job is never refused for want of an
entry) and its buffer queue has room for 16 buffers beyond the jobs still pending
(``interfaces``: txdma reserves room for 16 descriptors per request; a continuation's pieces
use the same room). The request register holds the descriptor request until dfetch takes it;
a small FIFO keeps every pending job (packets and continuations), since responses come back
in request order and jobs finish in that order. A continuation sends no descriptor request.

Responses have no ready, so a packet job is not taken while a continuation is pending: its
responses could otherwise arrive while the continuation is being cut. The continuation is cut
as soon as the jobs before it have their responses, so this costs a packet job a few cycles
only while the other port's large send is between two segments.

The collector registers each response (``rsp_s0``) and, per job, keeps the first descriptor's
offload fields and ring index, counts the descriptors and the buffers of non-zero length, and
sums the lengths. The sum saturates at the field's maximum: a packet too long for the 18-bit
length is far over the maximum frame and txoff drops it as too long. At the ``last`` (or
``stale``) response it pushes the job into the port's job queue with the finished meta
(``len``, ``desc_count``, ``first_idx``, offload fields; ``flush`` for a stale response) and
sends the charge on ``txdma_txsched_charge`` (stage ``fin``, one cycle later; see "Large
sends" for the fields of a probe). Every job gets exactly one charge, in job order: a stale
packet job is charged zero bytes. Every non-zero buffer goes to the port's buffer queue (32
entries, flops); zero-length buffers (a descriptor error that dfetch reports) make no read.

Large sends
-----------

Contexts. ``ebt_txdma_ctx`` keeps ``Cfg.tso_ctx`` contexts per port (Dual 16, Compact 2):
per context a valid and a live bit (flops, reset), the send's fields (queue, epoch, function,
first index, descriptor count, checksum and VLAN flags, VLAN tag, raw offload bytes) and its
cursor (payload bytes left, descriptor, offset in that descriptor's buffer) in flops, and the
send's descriptors (address and length, 80 bits) in one ``ebt_ram_1r1w`` row each: 16 rows
per context, 512 rows on Dual (40,960 bits), 32 on Compact. A free context is the lowest clear
valid bit of the port (``ebt_prio_enc``); a continuation finds its context by comparing its
queue and epoch with the port's live contexts (16 compares, no RAM search).

Descriptor decode. The offload request is read from the packet's first descriptor in
either layout of the host interface page: ``tun`` (byte 10 [6:5]) = 0 is the plain layout
(``hdr_len`` = byte 11, ``mss`` = bytes 12-13); ``tun`` != 0 is the tunnel layout
(``hdr_len`` = byte 11 x 2, ``mss`` = bytes 12-13 [13:0], ``iip_csum`` and ``il4_csum`` =
byte 13 [6] and [7]). Contexts and the job queue keep the raw bytes and ``tun``
(``txd_off_raw_t``); the functions ``txd_raw_hdr``, ``txd_raw_mss``, ``txd_raw_iip`` and
``txd_raw_il4`` (``ebt_txdma_pkg``) decode them where the limits, the cut and the meta need
them. The meta carries ``tun``, ``iip_csum``, ``il4_csum`` and the 9-bit ``hdr_len`` to
txoff; ``tun`` = 3 is passed on (txoff drops the packet as malformed; a large send with it
is refused here).

Probe. A probe whose first descriptor has ``tso`` allocates a context at that first response
(one is always free: the scheduler's context credits never exceed the free contexts) and
writes every descriptor of the packet into the context's rows as it arrives. Only the first
segment's bytes go to the buffer queue: the first ``hdr_len + mss`` bytes of the packet
(fewer when the packet ends first). A buffer that crosses that point passes its first part,
and the point becomes the cursor (descriptor, offset); later buffers make no read. If the
first descriptor already fails the limits on ``mss`` and ``hdr_len``, no read is made at all.
The end of the probe (stage ``fin``, after its last response) checks the limits of the
specification: ``mss`` at least ``TSO_MIN_MSS``, ``hdr_len`` at least ``TSO_MIN_HDR``,
``hdr_len + mss`` (+ 4 with ``vlan_ins``) at most ``Cfg.max_frame_bytes``, at least one
payload byte, and a total length that fits the 18-bit field (``TSO_MAX_SEND`` is its largest
value, so the check is the sum's overflow); for a tunneled send (``tun`` != 0, below) also
``tun`` 1 or 2, ``hdr_len`` at least ``TSO_MIN_HDR_TUN`` (104) and ``hdr_len`` (+ 4 with
``vlan_ins``) within the transmit offload pipeline's tunnel window (``tx_win_bytes``: Dual
256, Compact 128, as built). Outcomes, with their charge:

* not a large send, or a stale response: as a packet, charge with ``hold`` and ``ctx_rel``;
* outside the limits: one meta with ``tso_bad`` and no data (reads already made are
  discarded by the drain), the context freed, charge of the packet's length with ``hold``
  and ``ctx_rel``;
* a ``QOP_DISABLE`` or ``QOP_SCRUB`` of the queue since the grant, or a ``QOP_ENABLE`` that
  follows a stop directly (seen as a changed epoch, looked up with the last response, or as
  such a queue operation in the last two cycles): the send is dropped here, since no later
  operation would free its context: flush meta, context freed, charge of zero bytes with
  ``hold`` and ``ctx_rel``. A ``QOP_STOP`` keeps the epoch and ends nothing here: the probe
  goes on to one of the outcomes below and its send runs to its end;
* a send of one segment: the first segment's meta (``seg``, ``seg_first``, ``seg_last``),
  context freed, charge of its bytes with ``hold`` and ``ctx_rel``;
* otherwise the context becomes live with bytes left = length - ``hdr_len`` - ``mss``;
  charge of ``hdr_len + mss`` with ``hold`` and ``seg_more``.

A packet job (not a probe) whose first descriptor has ``tso`` holds no context credit; the
specification's scheduler never grants one, and txdma refuses it with ``tso_bad`` (no read,
no ``hold``, no ``ctx_rel``).

Continuation. ``ebt_txdma_cut`` takes a continuation at the head of the pending queue: one
cycle looks the context up, the next reads its fields and cursor, cuts ``pay = min(mss,
left)`` (bytes left minus ``mss`` with its sign, both sums in parallel), sends the charge
(``hdr_len + pay``, ``hold``, ``seg_more`` unless this is the last segment, else ``ctx_rel``
and the context freed) and reads the cursor's descriptor row. Then one row per cycle becomes a
piece: from the cursor's offset (zero after the first row) up to the segment's end; a row with
no bytes left is skipped. The address is added in a stage of its own (``eo``) before the piece
enters the buffer queue as a buffer of its own, so the read walker splits it at 1 KB like any
buffer. The end test compares the row's length with bytes-left-plus-offset, computed a cycle
earlier, so that only one compare follows the RAM. At the segment's end the cursor is written
back (same descriptor, offset after the piece) and the job-queue entry is pushed with its
piece count. A continuation that finds no live context of its queue and epoch is stale:
flush meta, charge of zero bytes with ``hold`` only.

The charge of a segment leaves three cycles after the continuation reaches the head of the
pending queue, long before its data: with 500-cycle reads the reads of the next segments are
issued while the earlier segments' data is still outstanding (64 reads on Dual).

Failed sends. A send fails at a payload read error in one of its segments (seen by the drain)
or at txoff's report that its first segment failed there (``txoff_txdma_fail``: header check,
source check; registered once). Either sets the context's failed bit, if the context is live
and its send's first ``seq`` (kept in the context) is the one named: a report for a send that
has ended, whose context may already hold another send, changes nothing. The cut of the next
continuation of a failed context reads nothing: it pushes the send's end into the job queue (a
continuation without data, meta ``seg_end`` and ``seg_last``; ``txd_job_end`` tells it from the
entry, so the job queue keeps its 128 bits), sends a charge of zero bytes with ``hold`` and
``ctx_rel`` (no ``seg_more``: the scheduler ends the send) and frees the context. The drain
sends that meta after the reads of every earlier job of the port, so txoff's completion of the
send, requested at that job, follows every read of it. The send's payload error, deferred to
that end, is reported once txoff has taken the meta (a last segment with data reports it at its
last beat, after its meta too), so the report and qm's ``QOP_STOP`` after it follow the send's
end into txoff; the stop frees no context here and forgets no send in txoff, so the end
completes the send in either order. A failed send whose end is cut before a stop that comes
from another error of the queue (a completion-write error, for example) ends the same way,
with its completion. Segments cut before the failure was known are read and sent as usual
(txoff drops them). A failure after the last segment's cut changes nothing: that segment is the send's
last job.

Queue operations. A ``QOP_STOP`` frees no context and ends no probe: the send in progress
keeps its context and its epoch, the scheduler keeps granting its continuations, and its last
segment (or the end of a failed send) frees the context with ``ctx_rel`` as without the stop.
A ``QOP_DISABLE`` or ``QOP_SCRUB`` of a queue frees its live context on the push's port and
pulses ``txdma_txsched_ctx_free`` of the port one cycle after the push's stage ``s0``, unless
the same cycle's cut frees it as the last segment or as the end of a failed send (its charge
carries ``ctx_rel``). qm also enables a queue in error state without a disable; such a
``QOP_ENABLE`` frees a live context the stopped queue still holds in the same way, on
whichever port it is (the enable may name another), so that the new enable's first large send
never shares the queue number with it and its credit returns; after a disable no context of
the queue is live at its enable. A context of a probe still collecting is not live; the probe
end drops the send when a disable, scrub or enable came since the grant (above). So each
context returns exactly one credit, and a queue owns at most one live context.

Where the descriptors live. The architecture keeps a large send's descriptors in dfetch's
descriptor cache until its last segment. This design copies them into the segmentation
context instead, as the probe's responses arrive: dfetch's interface stays one request per
packet, its cache slots are freed as they are read (so its refetch and cache accounting need
no large-send state), and a continuation needs no request to dfetch, so its charge and its
first read follow the grant within a few cycles. The cost is the context RAM (80 bits x 16
descriptors per context) and the rule that a packet job is not taken while a continuation is
pending (above).

Reads
-----

Each port has a read cursor (``w0``: address, bytes left, function). The ports' cursors take
turns (round robin) for the shared read pipeline, one read per cycle:

* ``w0``: the read runs from the cursor to the next 1 KB address boundary or to the end of the
  buffer, whichever is first. A read that stops at a 1 KB boundary cannot cross a 4 KB one.
* ``w1``: beats = (lane + bytes + beat - 1) / beat, with lane = address mod beat; the bytes of
  its first beat (``min(bytes, beat - lane)``) and of its last beat.
* ``w2``: issue when a tag is free (priority encoder over a flop bitmap of
  ``Cfg.tx_rd_outst`` tags), the port has reorder space for the read's beats, the AR
  register is free and the read pacing allows it (below). The read's beats are reserved at the port's ring allocation pointer (in
  issue order), the tag table records ``{port, position}``, and a segment record (lane, beats,
  bytes of the first and last beat, end of buffer) goes to the port's segment queue.

Port isolation: a port's cursor takes part only while its ring has room for three maximum
reads (``w1``, ``w2`` and the new one: 48 of 512 beats on Dual) and its segment queue for three
records. A port whose txoff has stopped taking data therefore stops only its own reads; the
other port's reads go on through the shared stages. On Compact (one port) the check is off.

Read pacing: R carries at most one beat per cycle, so reads issued faster than that gain
nothing, and with a memory that serves any ready read (whole bursts in any order, or beats of
different IDs interleaved, both legal AXI) they delay the oldest job: its beats then compete
with those of every read issued after it, while the drain waits for it in job order. ``w2``
keeps ``pace_owed``, the beats issued that the cycles since have not covered (plus the read's
beats at issue, minus one per cycle, never below zero), and issues only while it is at most
``TXD_PACE_SLACK`` (4 beats). Reads then leave at one beat per cycle on average, and a job's
reads are ready at the memory about when the beats of the reads before them are through. A
read of up to 1 KB is never split by it, and one-beat reads still issue one per cycle. It
is a 5-bit counter on Dual (7 on Compact) and a compare on the issue condition.

The AR carries ``tag`` (the client tag; AXI ID = ``{1, tag}``), the address as it is (the
first beat may be partial), ``len`` = beats - 1 and ``func`` (AxUSER). A tag is freed by its
read's last beat.

Read data
---------

R has no ready: one beat per cycle is always taken. ``r_s0`` registers the beat and looks its
tag up: the ring position is read and advanced by one in the same cycle (beats of one tag
return in order; beats of different tags interleave freely). ``r_s1`` writes the beat into the
port's ring RAM and sets the position's arrived bit and error bit (SLVERR or DECERR).

Reorder ring
------------

One ring per port of ``Cfg.txrob_bytes`` (32 KB Dual, 8 KB Compact): 512 beats in an
``ebt_ram_1r1w`` of ``data_w`` bits each (Dual: two 512 x 512 RAMs; Compact: one 512 x 128).
Per cycle a ring sees at most one write (R path) and one read (drain), always at different
positions (a position is read only after its arrived bit is set, and written only while it is
reserved and not yet read). The arrived and error bits are 512-bit flop arrays per port.
Reorder space is a counter per port: minus the beats of each issued read, plus one per beat
the drain releases.

Drain and realignment
---------------------

Per port, jobs leave in job order. For each job the drain decides flush one cycle after the job
reaches the head of its queue: the job is flushed when it is stale (response, continuation or
dropped send), it has no bytes, its queue's epoch differs from the job's (the queue was
disabled or scrubbed since the grant), or a payload error of the same queue has already been
reported in this epoch. It sends the meta (``flush`` set for a flushed job; ``tso_bad`` only
when not flushed), then walks the job's reads through the ring, one beat per cycle as the
beats arrive. A flushed or refused job's beats are walked first and released without output,
and its meta follows (state ``DR_SKIP``): late data of a stale job is discarded and its space
reused only after it has arrived, and a refused send's ``TXS_TSO_BAD`` completion, which txoff
requests at that meta, never precedes the answer of a read made for it. A job whose queue gets
an epoch-changing push (``QOP_ENABLE``, ``QOP_DISABLE`` or ``QOP_SCRUB``, at the push stage
``s0``) in the cycle it is taken or while its beats are walked, that is, after its meta was
decided with the old epoch, is walked to its end as usual but its last beat carries
``flush`` (never ``err``): txoff drops it whole with no completion, as the host interface
says of a job flushed by a queue disable or function-level reset (cmpl keeps the queue's
enable epoch through a disable until its drain, so a completion asked for it would be
written), and it is not
reported. This is also the case of a job whose payload reads were held past its function's
reset time-out: its late data never leaves on the port. Only a read answered with an error
makes ``err``.

The job queue holds the meta without its segment position (128 bits x 32 entries on Dual,
at the flop limit: the offload bytes 11 to 13 and ``tun`` are kept raw, 26 bits, and decoded
at the drain). The drain rebuilds it: ``lane`` = (``hdr_len`` + 4 with
``vlan_ins``) mod the beat for a continuation, else 0; ``seg_idx`` and ``seg_off`` from a
counter pair per context, zero on the first segment and advanced by one and by ``mss`` after
every segment of the context (every segment but the last carries ``mss`` payload bytes). The
counters are updated from the meta register the cycle after the job is taken, before the next
job can be taken. A continuation's data starts with ``fill`` = ``lane``; the packer keeps the
lanes below it clear (keep and data) on the job's first output beat.

The packer concatenates the reads without gaps. For a beat carrying ``n`` bytes from lane
``lo``, the drain computes ``fill`` (bytes already held for the current output beat, a 6-bit
running sum) and the rotation ``fill - lo``. Stages: ring read; rotation by multiples of 8
lanes; rotation by 0 to 7 lanes (with the mask of lanes below ``fill``); merge with the carry
register and emit; an ``ebt_reg_slice`` on the output. A beat that completes an output beat
emits it and leaves its wrapped lanes as the carry; the packet's last beat is emitted with its
keep, and when the packet's last input beat both completes a beat and leaves a carry, the
carry follows one cycle later as the last beat (the input stalls for that cycle). Lanes past
``keep`` are zero. Byte 0 of the packet is in lane 0 of its first beat.

The next job's meta may be offered as soon as the previous job's last ring beat is read, that
is, up to five cycles before that job's last data beat leaves; txoff pairs metas and data in
order (both channels are in job order).

Errors
------

The error bits of a packet's (or segment's) beats are ORed as the drain reads them. The last
beat of a packet or segment with an error carries ``err``; the packet is still drained whole
and in order (txoff drops it and writes the error completion). With that last beat the drain
pushes ``{rx 0, qid, QERR_PAY_RD, idx = first descriptor}`` into the port's error FIFO (it
waits for room) and sets the queue's hold bit, so later jobs of the same queue and epoch are
flushed and the queue is reported once; the ports' FIFOs are merged round robin onto
``txdma_qm_qerr``. The hold bit is cleared by the queue's next ``QOP_ENABLE``. Other queues
are not affected. A large send of the queue in progress when the hold is set keeps its
context through the stop that follows: its remaining segments are granted, cut and read, and
each is flushed (no frame, no completion) until its last one frees the context, or until the
queue's disable or scrub frees it first. A payload error on a flushed or refused job is not reported (its queue is
already disabled or stopped, or nothing of it is sent).

In a large send, a payload error in a segment that does not end the send (meta
``seg_last`` clear) is not reported there: the drain marks the send failed (``fail_*`` to the
contexts, section "Failed sends") and keeps a pending report per context, which the send's
last job makes (the end of a failed send once txoff has taken its meta, a last segment cut
earlier with its last beat); then the hold bit flushes the queue's later jobs and qm's
``QOP_STOP`` follows.
A report made at the failing segment would set the hold bit at once, which flushes the
queue's later jobs of the epoch, the send's end among them, so the send would end without its
completion; and a completion made then would come while the reads of the segments cut after
the failing one were still outstanding. Per context the drain keeps the
first segment's ``seq`` (the send's name in the failure report), the pending bit (cleared by
the next first or last segment of the context) and the failed send's queue and first
descriptor. A disable or scrub of that queue before the send's last job is taken (it flushes
the send's later jobs, and a continuation cut after it finds no context, so the send's end
may never come) makes the pending report due at once: the drain pushes it from the
context's copy before any other report and takes no job until it is pushed. qm records it
on the draining queue (cause, index and fm's count; :doc:`unit_qm`, section "Enable, disable,
drain, error") and ignores it on a scrubbed one. A queue's drain ends only with cmpl's
acknowledgement, which qm asks for after txsched's and dfetch's, so the report, pushed a few
cycles after the operation, reaches qm before the queue reads drained. The send's last job
reports even when a disable or scrub catches it during its walk (its frame then ends with
``flush``): the error was seen before the operation.

Function-level reset
--------------------

fm's reset drain of a function ``f`` waits for ``txdma_fm_tx_busy[f]`` (a level per function,
see :doc:`interfaces`, section "Function-level reset", step 3) to fall. It is high while
``f`` has transmit work that can still make a payload read or a frame, and nothing else:

* a job of ``f`` taken from its port's scheduler and still in the pending queue (waiting for
  its descriptor responses, or a continuation waiting for its cut);
* a buffer of ``f`` in a buffer queue or in a read cursor (``w0``), not yet cut into reads,
  until ``f``'s queue walk has ended (``fm_txdma_flr_walked[f]``, below), and a buffer
  pushed before ``f``'s last done (an older generation, below) until it is dropped;
* a read of ``f`` cut from its buffer (``w1``, ``w2``, the AR register, the axi unit's slice,
  outstanding on the port) until its last R beat has returned;
* a job of ``f`` that the drain took without ``flush`` (its meta went or goes to txoff, a
  refused large send included), until txoff returns its credit (``txoff_txdma_credit``, the
  pulse that also goes to txsched: the frame has left on the port or was dropped).

A job of ``f`` waiting in its port's job queue whose reads have all been answered is not
counted, wherever it waits: it either has been taken (above) or it is taken after ``f``'s
queue walk, which has changed the epoch of every queue of ``f``, and then the drain flushes
it at the head of the job queue (``flush`` meta, its ring beats released without output, no
completion in txoff): a job of a reset function queued behind another function's job whose
reads are held is discarded whole when it reaches the head, never sent in part. So ``f``'s
drain waits only for its own reads and its own frames, not for the order of the port's
ring. A job still in the scheduler's job FIFO at the walk is taken later and gets a stale
descriptor answer (or finds no context, for a continuation): it makes no read.

``ebt_txdma_fbusy`` keeps two counts per function (9 bits each on Dual, 7 on Compact). The
work count: +1 for a job taken, a read cut from a buffer (every read), a job taken by a
drain without ``flush``; -1 for a pending job's pop, a read's last beat (``r_s0``), a credit
of a job that was taken without ``flush``. The buffer counts, one per generation (below):
+1 for a buffer pushed (descriptor response or cut piece) with that generation; -1 when such
a buffer leaves ``w0`` (its last read cut, or its rest dropped, below). A buffer whose last read is cut thus hands over to that read in
one event, both counts registered alike. Every event is registered once before the counts (the function decodes and the small adds
then start from flops); the pending pop is registered twice, so that the last piece a cut
pushes one cycle after its job's pop is counted before the job leaves the count, and no
count touches zero between the hand-overs. Per port a FIFO of ``tx_jobs_port`` entries
keeps ``{function, sent}`` of every job a drain takes, in job order; txoff's credits pop it,
one entry per credit. That is exact only because txoff returns its credits in job order,
flushed jobs included, at least one cycle after the job's meta (transmit offload page,
section "Completions and credits"): a flushed job's credit waits behind the earlier jobs
still in txoff, and a dropped job's behind the earlier frames still leaving on the port, so
the entry a credit pops is always that credit's own job, and a function's count never falls
while a job of it that was sent to txoff has not left txoff (its frame sent, or its dropped
frame released by the TX buffer reader). Credits that returned in the order the jobs finish
(a flush at its meta, a drop at its finalize) would pop another job's entry: a function's
count could then reach zero while its job was still in txoff, its drain end early, and that
job's completion (a read error, say) count in the function's new incarnation after the
statistics scrub. Credits naming their function would need a function per credit source in
txoff (three per cycle) and as many more decoders per function here; the in-order return
costs a one-bit FIFO per port in txoff and no change here. The level is the count's OR, from
flops: an event in cycle ``t`` shows at ``t + 2`` (``t + 3`` for a pop). The level is
``work != 0 || (current != 0 && !walked) || older != 0``, with ``current`` and ``older`` the
buffer counts of ``f``'s generation and of the one before, and ``walked`` the level from fm
registered twice (below).

Checked by assertions: ``ebt_txdma_fbusy_chk`` (no count below zero or past its maximum, a
credit only with a job recorded), ``ebt_txdma_rd_chk`` (no read cut from a buffer of a
function whose walk has ended or of an older generation than its function's; while a
function's walk has ended and its reset is active, every AR of it is one of the reads cut
before the walk ended, counted from the cuts and the AR handshakes) and, at the top level, ``ebt_tx_drain_chk`` (verification
page): it follows each port's jobs from txoff's meta to the finalize stage's drop or the
port's last beat with its own record of their functions, and asserts that
``txdma_fm_tx_busy[f]`` is high in every cycle in which a job of ``f`` is in txoff.
Because a read stays counted here until its last beat, the hand-over to the axi unit's
count needs no alignment: txdma's own count covers its reads in the axi unit's slice too.

Reset walk level (the function manager's page, section "Reset length bound"): without it a
buffer of ``f`` not yet cut into reads would wait for reorder space like any other; when the
port's ring is full of beats queued behind a job of another function whose reads are held,
that buffer, and with it ``f``'s drain, would wait for those reads or ``f``'s time-out. The
buffer may be at ``w0`` itself or in the buffer queue behind the other function's buffers,
so dropping it where it waits is not enough. Therefore:

* fm gives txdma ``fm_txdma_flr_walked[f]`` (a level per function, from flops), high from
  the end of ``f``'s queue walk (interface page, "Function-level reset", step 2: every queue
  of ``f`` has a new epoch) until done;
* ``ebt_txdma_fbusy`` keeps the buffers of a function (buffer queues and ``w0``, not yet
  cut) in a count of their own, apart from its jobs and reads (above);
  ``txdma_fm_tx_busy[f]`` leaves out the buffer count while the level is high, since such a
  buffer can no longer make a read or a frame (next item). It uses the level registered
  twice, so that a read cut from a buffer in the cycle before ``w0`` saw the level is in the
  work count when the buffer count is left out: the busy level never drops between the
  hand-over;
* every buffer carries its function's generation at its push (one bit per buffer queue
  entry); ``ebt_txdma_fbusy`` keeps a generation bit per function (flops), flipped in the
  cycle after ``fm_txdma_flr_walked[f]`` falls (done). Every buffer of ``f`` still queued
  or in ``w0`` at done was pushed before done, for a job of ``f``'s old incarnation (the new
  one has no job before done), so from done on it is of an older generation;
* ``w0`` takes a buffer (or the rest of one) without a read when its function's level is
  high, was high in the cycle before (done's own cycle, before the new generation shows), or
  the buffer's generation is not its function's: it passes ``w1`` and ``w2`` as a segment
  record with ``no_beats`` set (one more bit in ``txd_seg_t``; no tag, reorder space, pacing or AR, only a slot in the port's segment
  queue), with its buffer end. The port's eligibility at ``w0`` then does not ask for
  reorder space (Dual; Compact has no such check). The drain consumes such a record without
  reading the ring and without freeing a position; the job ends with ``flush``. Every job of
  ``f`` taken by the drain after the walk is flushed (its epoch is old), so nothing of it is
  sent and no error is reported; a job of ``f`` already taken with its old epoch whose last
  record is such a record gets a last beat of one byte (content unused) with ``flush``
  (never ``err``), and txoff drops it whole with no completion, as for a job whose queue
  gets an epoch-changing push while it is walked. A job with a dropped buffer is never reported as a payload error.

``f``'s drain then waits only for its own reads, its jobs taken and its jobs in txoff; its
buffers are dropped whenever they reach ``w0``, during the reset or after its done (after
the other function's reads return): every read of ``f``'s old incarnation is cut before the
walk ends and issued before done (its answer may come later), and no buffer of it makes a
read after done. On Compact (one port, no eligibility check at ``w0``) a buffer of ``f`` in
the buffer queue waits while a read of another function waits at ``w2`` (for a tag, reorder
space, the AR register or the pacing) and the shared stages hold behind it; it can reach
``w0`` after done, and is dropped there. The older generation's buffers stay in ``f``'s
level until dropped: a next reset of ``f`` that starts while one of them still waits behind
another function's held reads waits for it (or ends by its time-out), so the generation bit
never flips back while a buffer two generations old waits. A reset that ends by its
time-out has no such guarantee (its own reads may be outstanding at its done as well). The
top-level test flr_ring (Dual) fills port 0's ring with the withheld payload reads of one
function, queues another function's packets behind them and resets the second one: its done
comes within the bound, its timeout bit clear, while the reads are still withheld. Compact is not tested that way: its 8 read tags run out
before its ring fills, and a read waiting for a tag at ``w2`` holds the shared stages.

Queue state
-----------

From every TX ``qm_all_qcfg`` push (registered, applied two cycles later) txdma keeps the
queue's epoch (1,024 x 4 flops; a stop keeps the epoch so that the jobs granted before it
finish and a large send in progress gets its remaining segments) and clears the hold bit on
``QOP_ENABLE``. The drains read epoch and hold combinationally by queue number; the
collector reads the epoch with a probe's last response. The registered push also frees the
queue's live context (above).

Latency and throughput
----------------------

* Grant to descriptor request: 1 cycle. First response to its first AR valid: 6 cycles
  (response register, buffer queue, cursor, ``w1``, ``w2``, AR register); the same for a
  large send's first segment. Last response to charge: 2 cycles (``fin``, charge register).
  A continuation at the head of the pending queue to its charge: 3 cycles; to its first piece
  in the buffer queue: 4 cycles. Measured in the unit test from idle: grant to first AR 10
  cycles, 3 of them in the descriptor model, for a packet and for a large send's probe;
  budget 12.
* R: one beat per cycle, always (500 M beats/s of the 390 M the two ports need). Reads are
  issued at the same rate on average (read pacing, section "Reads").
* Drain: one beat per cycle per port, plus about three cycles per job (meta decision, meta
  handshake, possible carry beat): a 1518-byte frame takes at least 27 cycles of the 61.5 its
  line time allows.
* Outstanding reads: 64 on Dual (about 33 needed at 500-cycle latency), 8 on Compact.
  Measured (unit test, 1518-byte frames on both ports, memory answering after 500 cycles, no
  back-pressure, reads paced): 47.9 and 48.0 core cycles per frame on ports 0 and 1 on Dual
  (line rate needs 61.5 including preamble and gap; ``make build/unit/txdma_perf/result``,
  seed 1), 167.2 on Compact (25 Gb/s needs 246).
* Large send (unit test, one send of 64 KB of payload at MSS 1460 behind a 54-byte header in
  three buffers, memory answering after 500 cycles, the scheduler model granting the next
  continuation 4 cycles after each charge): 26.2 cycles per 1514-byte segment on Dual (line
  rate needs 61.5 for a 1538-byte line frame), 165.6 on Compact (246 needed); 45 segments.
  The reads of the following segments are issued while the earlier segments' data is
  outstanding, up to the 64 tags. With port 1 sending 1518-byte frames at the same time
  (Dual): 46.3 cycles per segment on port 0 and 47.7 per frame on port 1 (both ports share
  the read pipeline and the R channel, one beat per cycle); the send's grant to first AR is
  then 10 cycles on seeds 1, 3, 5, 6 and 10 of ``txdma_perf`` and 30 on seeds 2, 4, 7, 8 and
  9, over the budget of 12: when the job intake takes a 1518-byte frame of port 1 one cycle
  before the send, the send's one-beat header read waits in the shared read pacing behind
  that frame's reads (7 and 16 beats; README known issues). Compact: 167.1 cycles per
  segment.
* Large send at the top level (Dual, memory answering after 500 cycles, MAC at line rate;
  ``make test``, the ``.ci/run`` of commit 36c5e2d): with the read pacing the first beat
  leaves 1,103 cycles after the doorbell when the memory answers whole bursts of ready reads
  in any order (perf_tso) and 1,106 when it interleaves the beats of all ready reads
  (tx_tso); the 45 segments leave at 100.00% of line rate (perf_tso). Unpaced, the reads of
  the first 20 or so segments (as many as the port's 512
  reorder beats hold) would be issued within a few hundred cycles, become ready together and
  be served in any order, and the in-order drain would wait for each segment's oldest read
  (section "Reads", read pacing).
* Small packets: about 4 to 5 cycles per one-beat packet per port; the specification sets no
  small-packet transmit target.

Timing (500 MHz)
----------------

This version's RTL (implementation page, "Units of Dual-100G Server alone" and "Units of
Single-25G Compact alone"): Dual ``make synth SYN_CFG=dual SYN_UNIT=txdma SYN_THREADS=1`` on
commit 8465c9d -399.8 ps as synthesized and +219.7 ps after fanout buffering (281,251 cells,
43,550 flops, 72 macros), worst path the cut's state (``u_jobs.u_cut.ct_state``) into the
context rows' register-file read address; Compact ``make synth SYN_CFG=compact
SYN_UNIT=txdma`` on commit 8993f77 +665.1 ps and +599.9 ps (47,944 cells, 8,503 flops, 10
macros). The figures below are of the RTL of commit 1438f6f (without failed-send ends,
flushed last beats and deferred error reports), ``make synth-units SYN_CFG=dual
SYN_UNITS=txdma`` and ``SYN_CFG=compact``: the unit alone with the configuration's
parameters, slow corner, ideal clocks, 20% of the 2.0 ns
period as input and output delay on every port; WNS as synthesized (OpenSTA, high-fanout nets
unbuffered) and after fanout buffering (``repair_design -pre_placement``, fanout 16, wire
load models, no placement), the second being the one that says whether the logic depth fits.
Cells, flops and area as synthesized (after buffering in brackets); the macros are the reorder
rings and the context rows.

============ ========= ========= ================== ====== ====== ==================
config       WNS ps    WNS ps    cells              flops  macros area um2
             synth.    buffered
============ ========= ========= ================== ====== ====== ==================
Dual         -281.5    +326.8    255,939 (281,761)  39,815     72 53,610 (56,078)
Compact      +780.0    +653.8    45,802 (50,015)     8,139     10 8,692 (9,024)
============ ========= ========= ================== ====== ====== ==================

Both meet the 2.0 ns core clock after buffering; no path has negative slack there. Since
buffering alone removes every failing path of Dual, its
negative figure as synthesized comes from unbuffered high-fanout nets. Worst paths on commit
1438f6f:

* Dual, after buffering: the cutter's state register through the selects of the cutting
  stage (port and context of the row read, the context's cursor) into the read address of the
  context-row RAM (eight register-file tiles). Most of its delay is the buffer tree of the
  state decode, which selects the cursor fields of all 32 contexts; the logic itself is about
  ten gates.
* Dual, as synthesized: a drain's read pointer, as one unbuffered net into the 512-way select
  of the arrived bit (about 1.06 ns at the first inverter, fanout 38), then the beat decision
  into the reorder-space counter of the read walker. After buffering it is not among the five
  worst paths of the report (all five end at the context-row RAM's read address).
* Compact, after buffering: the registered response through the first-segment clip of the
  collector (first-segment target, room, crossing test, piece) into an entry of the port's
  buffer queue. As synthesized: a drain's read pointer through the beat decision into its own
  increment.

The same logic of commit 1438f6f with the collector inside another module gave on Dual
-231.3 ps as
synthesized and +145.5 ps after buffering, with the same two worst paths, and 2,431 cells
fewer: a single run's figure is no more precise than about 180 ps of worst slack.

Other deep paths expected from the structure, timed only within the figures above: the drain's
beat decision (segment-queue head, arrived bit of the read position through a 512-way select,
last-beat compare, ready of the packer) fanning out to the arrived-bit clear and the ring read
enable; the cursor selection (select of the port's 64-bit address, 11-bit subtract, 16-bit
compare); the epoch lookup (1,024-way select of 4 bits and a compare); the probe end (compares
of registered values; the queue-state lookup is done a cycle earlier); the cut (16-way select of
the context, an 18-bit subtract and a parallel add, select into the charge register); the emit
stage (RAM output, one 18-bit compare and a 16-bit subtract; the 64-bit address add has its own
stage ``eo``, and the RAM read enable does not depend on the compare); the drain's per-context
counters are updated a cycle after the job is taken, from registers.

Assertions
----------

``ebt_txdma_chk``: descriptor request, AR and qerr held until ready. ``ebt_txdma_col_chk``:
a response arrives only for an open request and never while a continuation is at the head;
the probe end never both makes a context live and frees it. ``ebt_txdma_jobs_chk``: the
buffer queues and job queues never refuse a push (the reservations hold, and the job
reservation count stays within the queue depth); the buffer queue and the job queue have one
source per cycle; job ready only with valid; one charge per job in job order (the charge's
queue and ``hold`` are those of the oldest uncharged job of the port, ``ctx_rel`` never for
a plain packet nor with ``seg_more``, a probe's charge always with one of them); a large-send
probe always finds a free context; a context is made live or freed only while allocated, and
a cut only on an allocated context; a freed-context pulse follows an allocated context; a cut
reads only rows below the send's descriptor count; the cut of a failed send ends it (the
context freed, a last entry without data or pieces, a charge of zero bytes with ``ctx_rel``
and no ``seg_more``), and only a failed send's cut makes such an entry.
``ebt_txdma_fbusy_chk``: no function's work count goes below zero or past its maximum
(updates of the cycle included), a port's sent FIFO never refuses a job, and no credit
comes without a job in it. ``ebt_txdma_drain_chk`` (each port): meta
and data held until ready; a discarded job (flush, refused, no bytes) sends nothing: every
last beat closes a job whose meta announced data; the meta's lane is (``hdr_len`` + 4 with ``vlan_ins``) mod the beat
for a continuation and 0 otherwise; keep is one contiguous run reaching the top lane on every
beat but the last, full on every beat but a job's first and last; a job's first beat starts
exactly at its meta's lane (clear below it, set at it), later beats at lane 0; ``err`` and
``flush`` only with ``last``, never both; a dropped buffer's job ends with ``flush``; the end
of a failed send is a last continuation without data; a payload error deferred to a send's
end is not reported where it is seen; outside a beat walk only the end's report (after its
meta) or a report made due by a disable or scrub is pushed; an error report always has
room; a buffer end belongs to the job being walked. The common cells' checkers cover the
FIFOs, slices and arbiters.

Tests
-----

``dv/unit/txdma`` (Dual) and ``dv/unit/txdma_compact``: a scheduler model grants 600 new
packets per port and the continuations of their large sends, within the port's job credits
and context credits, with the queue hold after each probe and continuation until its charge.
Plain packets have 1 to 16 buffers of random address and length (1-byte buffers, a few
zero-length ones, 900 to 2,100 bytes, buffers starting just below a 1 KB or 4 KB boundary);
a quarter of them are probes. 30 % of new packets are large sends: header 54 to 130 bytes,
MSS 64 to 1,388 (odd ones included), 1 byte to 64 KB of payload, the whole split over 1 to
16 unaligned buffers (some of zero length), random VLAN insertion; 10 % of them break one
limit (MSS, header length, frame size, no payload, total length). Now and then a continuation
is granted to a queue without a send (stale) and a large send without a probe (refused).
Random back-pressure on every channel (25 %), a descriptor model (4 % stale responses), an AXI
memory model (latency 4 to 80 cycles, a random ready read served per beat, so tags return out
of order and interleave; AR checked for tag uniqueness, the 1 KB and 4 KB rules, the
outstanding limit, and for starting at a buffer's address, a 1 KB boundary or a segment's
first payload byte, with the job's function), SLVERR on one middle beat of reads in an error
region holding one buffer of 5 % of the packets and sends (so an error can fall in any
segment of a send), disables and scrubs under traffic followed by enables, and a qm model that
stops a queue on its error report. Expected values come from the generated packets and the
specification's cut rule: each port's bytes (the buffers concatenated, a segment's bytes from
``hdr_len + k x mss``), the lane of each first beat and keep clear below it, err on the last
beat of each packet or segment that touches the error buffer, every meta field (segment
fields, context number stable over a send), flush (stale job, continuation or dropped send,
no bytes, epoch changed when the drain decided, or an earlier error in the epoch; a decision
within two cycles of an epoch change accepts either), every charge in order (bytes, ``hold``,
``seg_more``, ``ctx_rel``; a continuation may be stale only once its send's context was freed,
and must be within six cycles of that; a send may be dropped only after a queue operation
since its grant, and must be when that operation was in force at its end), one error report
per errored packet or segment, and the context credits (never above ``Cfg.tso_ctx``, counting
``ctx_rel`` and ``txdma_txsched_ctx_free``, all back at the end). A txoff credit model
returns one credit per job (at its flush or refused meta, or after its last beat) in job
order after a random delay, and the scheduler model grants within those credits; every R
beat of a read requires ``txdma_fm_tx_busy`` of the read's function (the AR's ``func``)
to be set, and at the end, with every credit back, no function may show transmit work. A
packet whose queue got an enable, disable or scrub from two cycles before its decision on is
allowed to end with ``flush`` and without its error report (the rule above); the test does
not require it to, since it cannot tell when the drain read the packet's last beat (top
level: ``flr_pair +payload``); any other job must end with ``err`` exactly when one of its
reads was answered with an error, and never with ``flush``. A failed send whose error is
still pending at a disable or scrub of its queue may report it then (the test cannot tell
whether the drain had walked the failing segment; top level: ``tso_err_disable``). Failed
sends: a txoff model reports a quarter of the first segments that do not end their send as
failed, 0 to 40 cycles
after their last beat, and one report in ten names a job number that is not the send's. A
send may end (a zero charge with ``ctx_rel``, then a meta with ``seg_end`` and no data) only
after a segment of it touching the error buffer was cut or a report of it was made, and must
from six cycles after the report (one after the error's last beat leaves) on; its end meta,
and the last beat of a send's last segment, must find no read of the send outstanding, and
no read of a send may be issued after them (each AR is traced to its packet or send by its
start address); a refused send's meta must find its reads answered; the error report of a
failed segment that does not end its send is expected with the send's last job. A run fails
when it sees no such report or no send ended at a cut, and when it sees too
few large sends, segments, refused sends or stale continuations. On Dual, port 0's txoff
stops taking data for 6,000 cycles and port 1 must complete at least 100 jobs meanwhile (it
completes about 220). ``dv/unit/txdma_perf`` and ``txdma_compact_perf``: the throughput and
grant-to-AR measurements above for 1518-byte frames, then one 64 KB send at MSS 1460 on port
0 while port 1 sends 40 more frames (Dual), each checked against 98 % of line rate and 12
cycles. ``txdma`` and ``txdma_compact`` pass seeds 1 to 4 (1 to 24 on Dual); ``txdma_perf``
fails its 12-cycle check on seeds 2, 4, 7, 8 and 9 (above; ``txdma_perf_s2`` is a listed
known failure); the suite runs seed 1 of each and seed 2 of ``txdma_perf``.

Faults planted by hand to check the test (each caught on seeds 1 to 3): the lane without the
VLAN tag, the cursor not advanced after a segment, no keep clearing below the lane, the emit
end test off by the offset, the segment offset counter advanced by the header length, and the
probe end ignoring a changed epoch (caught by the drop rule on seeds 2 and 3). A context
freed both by its last cut and by a queue operation in the same cycle (the cut's precedence
over the operation's ``txdma_txsched_ctx_free`` removed) did not occur with the random
disables alone; the scheduler model also aims a disable at the continuation of each
send's last segment on port 0, issued 0 to 23 cycles after its grant (cycling), and the
run prints how many queue operations met their context's last cut (seed 1: 3 on Dual, 1 on
Compact; seeds 1 to 5: 3 to 4 on Dual, 0 to 2 on Compact). With the precedence removed, the
credit count fails ("context freed twice" or "context credit returned twice") on Dual seeds
1 to 5 and Compact seeds 1, 3 and 4 (seed 5: ``a_alloc_found``; seed 2, where no operation
met a last cut, passes); the design passes seeds 1 to 5 on both, and the perf runs.

Faults planted in the reset drain's work count (copies, ``dv/unit/txdma_compact``, seed 1): a
read cut from a buffer that goes on not counted (caught by the check of the function's busy
level at an R beat), and every credit counted down, flushed jobs' included (caught by the
checker's underflow assertion). A third, jobs sent to txoff not counted at all (the drain then
does not wait for the function's frames in txoff), passes the unit test (which checks the
level only at R beats and at the end). Every reset test checks that no frame of the reset function's old incarnation ends on a TX wire after its done, and
flr_txbuf resets a function whose frames wait in txoff with none of its reads in flight:
with the fault planted on a copy (the sent job's count-up and the credit FIFO's busy bit
tied to zero) it fails on Compact seeds 1 to 3 by that check (verification page, "Faults
the tests did not catch"). With the generation left out of ``w0``'s drop (a copy), the
top-level flr_cmpl_late on Compact seed 24 stops on ``a_no_read_old_gen`` of
``ebt_txdma_rd_chk`` in the cycle ``w0`` takes a buffer of function 2 pushed before its
done, 26 cycles after that done.

Not tested here: interaction with the real dfetch, txsched, axi and txoff (top-level tests),
reset in the middle of traffic, and a ring mapping to single-port banks.

Choices made where the specification is open
--------------------------------------------

* A stale job's meta has ``len`` 0 and ``desc_count`` 0; its charge has zero bytes.
* The meta of the next job may precede the last data beats of the previous one (above).
* Zero-length buffers are skipped; a packet with no bytes is sent as a flush meta.
* After a reported payload error, further jobs of the queue in the same epoch are flushed
  rather than sent, until the queue is enabled again.
* A refused large send (``tso_bad``) is charged the packet's length; a send dropped at its
  probe end by a queue operation is charged zero bytes and sent as a flush meta.
* A stale continuation's meta carries only the job's fields (queue, function, epoch, seq) and
  ``flush``; a flushed meta never has ``tso_bad``.
* A packet job (not a probe) whose first descriptor has ``tso`` is refused with ``tso_bad``:
  it holds no context credit.
