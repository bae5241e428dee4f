Transmit DMA reader (txdma)
===========================

``ebt_txdma`` (``rtl/txdma``, one instance shared by the ports) turns each scheduler job into
the packet's bytes: it asks dfetch for the job's descriptors, reads the buffers over AXI in
reads of at most 1 KB, places the returning beats in the port's reorder ring, and drains every
port in job order as a meta record followed by the packet realigned to byte lane 0. Channels
are those of :doc:`interfaces` (sections "Transmit path", "Descriptor cache", "AXI clients",
"Queue configuration push" and "Error reports"); the descriptor format is in
:doc:`host_interface`.

Files: ``ebt_txdma_pkg.sv`` (internal records), ``ebt_txdma.sv`` (top: per-port segment and
error queues, queue epochs, error report output), ``ebt_txdma_jobs.sv`` (job intake,
descriptor collector, job and buffer queues, charges), ``ebt_txdma_rd.sv`` (read walker, tags,
AR, read-data placement), ``ebt_txdma_drain.sv`` (one port's in-order drain and ring),
``ebt_txdma_pack.sv`` (one port's byte packer), ``ebt_txdma_chk.sv``,
``ebt_txdma_jobs_chk.sv``, ``ebt_txdma_drain_chk.sv`` and ``ebt_txdma_bind.sv``
(assertions).

Block diagram
-------------

::

   txsched_txdma_job[p] --> rr_arb --> desc request reg --> txdma_dfetch_desc_req
                               |
                               +--> pending jobs FIFO (port, job)
   dfetch_txdma_desc_rsp --> rsp_s0 --> collector --+--> job queue[p]  (meta, buffer count)
                                                    +--> charge[p]
                                                    +--> buffer queue[p] (addr, len, func)
   buffer queue[p] --> w0[p] (per-port cursor) --> rr --> w1 (beats) --> w2 (issue)
                                                              |   tag bitmap + prio_enc
                                                              |   reorder space[p]
                                                              +--> AR reg --> txdma_axi_ar
                                                              +--> segment queue[p]
                                                              +--> tag table (port, position)
   axi_txdma_r --> r_s0 (tag lookup) --> r_s1 --> ring RAM[p] write, arrived bit, error bit
   job queue[p] + segment queue[p] --> drain[p] --> meta reg --> txdma_txoff_meta[p]
                                          +--> ring read --> pack[p] --> txdma_txoff_*[p]
   drain[p] error --> qerr FIFO[p] --> rr --> txdma_qm_qerr

Job intake and descriptors
--------------------------

Jobs of the ports are taken round robin (``ebt_rr_arb``), one per cycle at most. A port's job
is eligible when its job queue has a free entry counted from acceptance (depth
``Cfg.tx_jobs_port``, the scheduler's credit count, so a job is never refused for want of an
entry) and its buffer queue has room for 16 descriptors beyond the requests still open
(``interfaces``: txdma reserves room for 16 descriptors per request). The request register
holds the descriptor request until dfetch takes it; a small FIFO keeps the job of every open
request, since responses come back in request order.

The collector registers each response (``rsp_s0``) and, per job, keeps the first descriptor's
offload fields and ring index, counts the descriptors and the buffers of non-zero length, and
sums the lengths. The sum saturates at the field's maximum: a packet too long for the 18-bit
length is far over the maximum frame and txoff drops it as too long. At the ``last`` (or
``stale``) response it pushes the job into the port's job queue with the finished meta
(``len``, ``desc_count``, ``first_idx``, offload fields; ``flush`` for a stale response) and
sends the charge (``func``, ``bytes``) on ``txdma_txsched_charge`` the next cycle. A stale job
gets no charge. Every non-zero buffer goes to the port's buffer queue (32 entries, flops);
zero-length buffers (a descriptor error that dfetch reports) make no read.

Reads
-----

Each port has a read cursor (``w0``: address, bytes left, function). The ports' cursors take
turns (round robin) for the shared read pipeline, one read per cycle:

* ``w0``: the read runs from the cursor to the next 1 KB address boundary or to the end of the
  buffer, whichever is first. A read that stops at a 1 KB boundary cannot cross a 4 KB one.
* ``w1``: beats = (lane + bytes + beat - 1) / beat, with lane = address mod beat; the bytes of
  its first beat (``min(bytes, beat - lane)``) and of its last beat.
* ``w2``: issue when a tag is free (priority encoder over a flop bitmap of
  ``Cfg.tx_rd_outst`` tags), the port has reorder space for the read's beats, and the AR
  register is free. The read's beats are reserved at the port's ring allocation pointer (in
  issue order), the tag table records ``{port, position}``, and a segment record (lane, beats,
  bytes of the first and last beat, end of buffer) goes to the port's segment queue.

Port isolation: a port's cursor takes part only while its ring has room for three maximum
reads (``w1``, ``w2`` and the new one: 48 of 512 beats on Dual) and its segment queue for three
records. A port whose txoff has stopped taking data therefore stops only its own reads; the
other port's reads go on through the shared stages. On Compact (one port) the check is off.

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
reaches the head of its queue: the job is flushed when its response was stale, it has no bytes,
its queue's epoch differs from the job's (the queue was disabled, stopped or scrubbed since the
grant), or a payload error of the same queue has already been reported in this epoch. It sends
the meta (``flush`` set for a flushed job), then walks the job's reads through the ring, one
beat per cycle as the beats arrive. A flushed job's beats are released without output, so
late data of a stale job is discarded and its space reused only after it has arrived.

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

The error bits of a packet's beats are ORed as the drain reads them. The last beat of a packet
with an error carries ``err``; the packet is still drained whole and in order (txoff drops it
and writes the error completion). With that last beat the drain pushes ``{rx 0, qid,
QERR_PAY_RD, idx = first descriptor}`` into the port's error FIFO (it waits for room) and sets
the queue's hold bit, so later jobs of the same queue and epoch are flushed and the queue is
reported once; the ports' FIFOs are merged round robin onto ``txdma_qm_qerr``. The hold bit is
cleared by the queue's next ``QOP_ENABLE``. Other queues are not affected. A payload error on
a flushed job is not reported (its queue is already disabled or stopped).

Queue state
-----------

From every TX ``qm_all_qcfg`` push (registered, applied two cycles later) txdma keeps the
queue's epoch (1,024 x 4 flops) and clears the hold bit on ``QOP_ENABLE``. The drains read
both combinationally by queue number.

Latency and throughput
----------------------

* Grant to descriptor request: 1 cycle. First response to its first AR valid: 6 cycles
  (response register, buffer queue, cursor, ``w1``, ``w2``, AR register). Measured in the unit
  test from idle: grant to first AR 10 cycles, 3 of them in the descriptor model; budget 12.
* R: one beat per cycle, always (500 M beats/s of the 390 M the two ports need).
* Drain: one beat per cycle per port, plus about three cycles per job (meta decision, meta
  handshake, possible carry beat): a 1518-byte frame takes at least 27 cycles of the 61.5 its
  line time allows.
* Outstanding reads: 64 on Dual (about 33 needed at 500-cycle latency), 8 on Compact.
  Measured (unit test, 1518-byte frames on both ports, memory answering after 500 cycles, no
  back-pressure): 48.0 core cycles per frame per port on Dual (line rate needs 61.5 including
  preamble and gap), 165.7 on Compact (25 Gb/s needs 246).
* Small packets: about 4 to 5 cycles per one-beat packet per port; the specification sets no
  small-packet transmit target.

Timing notes (500 MHz)
----------------------

The longest paths expected: the drain's beat decision (segment-queue head, arrived bit of the
read position through a 512-way select, last-beat compare, ready of the packer) fanning out to
the arrived-bit clear and the ring read enable; the cursor selection (select of the port's
64-bit address, 11-bit subtract, 16-bit compare); and the epoch lookup (1,024-way select of 4
bits and a compare). Each is a few logic levels over a register-to-register cycle; none has
been timed yet.

Assertions
----------

``ebt_txdma_chk``: descriptor request, AR and qerr held until ready. ``ebt_txdma_jobs_chk``:
the buffer queues and job queues never refuse a push (the reservations hold, and the job
reservation count stays within the queue depth); a response arrives only for an open request;
job ready only with valid. ``ebt_txdma_drain_chk`` (each port): meta and data held until
ready; keep contiguous from lane 0 and full on every beat but the last; ``err`` only with
``last``; an error report always has room; a buffer end belongs to the job being walked. The
common cells' checkers cover the FIFOs, slices and arbiters.

Tests
-----

``dv/unit/txdma`` (Dual) and ``dv/unit/txdma_compact``: 600 random jobs per port (1 to 16
buffers of random address and length: 1-byte buffers, a few zero-length ones, 900 to 2,100
bytes, buffers starting just below a 1 KB or 4 KB boundary), random back-pressure on every
channel (25 %), a descriptor model (4 % stale responses), an AXI memory model (latency 4 to 80
cycles, a random ready read served per beat, so tags return out of order and interleave; AR
checked for tag uniqueness, the 1 KB and 4 KB rules and the outstanding limit), SLVERR on one
middle beat of reads in an error region holding one buffer of 5 % of the packets, queue
disable/enable under traffic and a qm model that stops a queue with a new epoch on its error
report; every AR is checked to start at a buffer's address or 1 KB boundary and to carry the
job's function. Expected values come from the generated packets: each port's bytes (the buffers
concatenated), keep, err on the last beat, meta fields, flush (stale, no bytes, epoch changed
when the drain decided, or an earlier error in the epoch; a decision within two cycles of an
epoch change accepts either), charges in order, and one error report per errored packet. On
Dual, port 0's txoff stops taking data for 6,000 cycles and port 1 must complete at least 100
jobs meanwhile (it completes about 180; with the isolation check removed it completes 11).
``dv/unit/txdma_perf`` and ``txdma_compact_perf``: the throughput and grant-to-AR measurements
above, checked against 98 % of line rate and 12 cycles. Seeds 1 to 10 pass on both
configurations; the suite runs seed 1.

Not tested here: interaction with the real dfetch, txsched, axi and txoff (top-level tests),
reset in the middle of traffic, and a ring mapping to single-port banks.

Choices made where the specification is open
--------------------------------------------

* A stale job's meta has ``len`` 0 and ``desc_count`` 0, and gets no charge.
* The meta of the next job may precede the last data beats of the previous one (above).
* Zero-length buffers are skipped; a packet with no bytes is sent as a flush meta.
* After a reported payload error, further jobs of the queue in the same epoch are flushed
  rather than sent, until the queue is enabled again.
