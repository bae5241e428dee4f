Queue manager (qm)
==================

The queue manager owns every queue's configuration, producer index and enable, drain and
error state. It is the register target ``qm`` (offsets 0x000-0x03F of every function page),
translates function-relative queue numbers, coalesces doorbells toward the descriptor
fetcher, sends completion-ring doorbells to cmpl, and sequences enable, disable with drain,
error stop with drain and the function-level reset scrub through the queue configuration
push. Sources: ``rtl/qm`` (file list ``rtl/qm/qm.f``).

Modules
-------

================== ==========================================================================
module             function
================== ==========================================================================
ebt_qm             front end (register decode, function table, QSEL, ownership, DB_DROPPED,
                   CQDB), error-report arbiter, instances below
ebt_qm_ctx         context pipeline c0-c2, tag CAM, line RAM, qcfg and fn_err FIFOs
ebt_qm_miss        miss queue, miss handler, victim choice, context SRAM and its clearing
ebt_qm_drain       disable FIFO, stop-pending bitmaps (two ``ebt_bitmap_rr``) and the drain
                   sequence of disables and error stops, one queue at a time
ebt_qm_flr         function-level reset walk over a function's queue ranges
ebt_qm_notify      pending bitmaps (two ``ebt_bitmap_rr``), producer index RAM, fetch output
ebt_qm_pkg         queue context, register words, context operations, field functions
ebt_qm_chk,        concurrent assertions (handshakes, qcfg gap, credited FIFOs, one tag
ebt_qm_ctx_chk,    match, fill of an uncached key, error stops' context rules, the drain
ebt_qm_drain_chk,  engine's states and handshakes, the walk inside the function's ranges),
ebt_qm_flr_chk     bound in ``ebt_qm_bind``
================== ==========================================================================

Clock and reset ports are ``core_clk`` and ``core_rst_n``; every other port is named as in
:doc:`interfaces`.

Front end
---------

Two stages. ``s0`` holds the accepted request, reads the function table entry and the
function's QSEL (both flops) and classifies it: TXDB/RXDB, CQDB, queue window read or write,
or a local register (QSEL, DB_DROPPED, write-only and read-only words). QSEL is written when
``s0`` advances, so the next request already uses it. ``s1`` checks ownership: the function
is enabled and not in function-level reset, the relative queue is below the function's count
and ``base + rel`` is below the queue count; the absolute queue is ``base + rel``. A doorbell
or window access that fails is ignored and counts in the function's DB_DROPPED (32-bit, flops,
one shared incrementer). Every request but an owned window read is answered from ``s1``
(posted; doorbells are answered at once). An owned window read is answered by the context
pipeline and holds the bus (``regs_qm_req_ready`` low) until its answer, so answers stay in
request order. Doorbells flow at one per cycle.

Queue context and cache
-----------------------

The context (``ebt_qm_ctx_t``, 207 bits): descriptor ring base and log2, completion ring
base and log2, moderation timer and count, vector, TX port, RX buffer log2, producer index,
state (disabled, enabled, draining, error), drained, error flag, cause and index, epoch and
the function that enabled the queue. State enabled with the error flag set is "stopping": an
error was recorded and its stop has not yet ended. All 2 x ``num_txq`` contexts are in a single-port SRAM
(``ebt_ram_1rw``, 2,048 x 207 on Dual), cleared to "disabled" in the 2,048 cycles after reset
(the front end waits).

The cache has 32 entries, fully associative: tags ``{rx, queue}`` with valid bits in flops
(the CAM), dirty and referenced bits in flops, the lines in a 32 x 207 ``ebt_ram_1r1w``.
Every operation on a context goes through one in-order pipeline:

- ``c0``: the operation is registered and compared with the 32 tags;
- ``c1``: the line RAM is read at the matching way;
- ``c2``: the word (forwarded from the previous cycle's write when the same way was written,
  since a 1r1w RAM returns the old word) is modified and written back; outputs leave from
  here (register answer, producer index and pending bit, qcfg push, fn_err, disable request).

Operations: doorbell, window read, window write (Q_CTRL included), error report, drain
start and done (``COP_DSTART``, ``COP_DDONE``), stop start and done (``COP_SSTART``,
``COP_SDONE``), scrub, and the miss handler's evict and fill. The requesters are prioritised
miss handler > error reports > drain engine > front end; the pipeline itself never stalls.

Misses. An operation that misses, or that hits while an older operation of the same queue is
in the miss queue (8 entries, flops, searched by key), enters the miss queue; younger hits of
other queues keep flowing (hit under miss). One miss is handled at a time: the head is
replayed; if it still misses, the handler picks a victim, issues ``COP_EVICT`` for it and
reads the head's context from the SRAM in the same cycle; the eviction invalidates the tag
at ``c0`` and reaches ``c2`` with the line's latest contents (operations older than the
eviction have already written it; younger ones compare against the invalidated tag and
miss), where the line is written back if dirty. ``COP_FILL`` then installs the tag at ``c0``
and applies the head operation to the SRAM word at ``c2``. Because eviction and fill are
operations of the same in-order pipeline, a hit and an eviction of the same line cannot lose
an update. A miss costs about ten cycles.

Replacement: a free way first; otherwise not recently used with a clock hand: the victim is
the first way at or after the hand whose referenced bit is clear (the bit is set by every
operation that uses the way); when every way is referenced, all bits are cleared and the
hand's way is taken. The hand moves past the victim.

Credits keep the pipeline stall-free: a keyed operation enters only while the miss queue has
room for every operation in ``c0``-``c2`` plus itself; an operation that may push (Q_CTRL,
error, drain start, stop start and done, scrub) enters only while the qcfg FIFO, the fn_err
FIFO (8 entries each) and the disable FIFO (16) have room for every such operation in flight
or waiting in the miss queue. The stop-pending set is a bitmap, never full: an error report
needs no other room.

Doorbells and coalescing
------------------------

An applied doorbell writes the producer index into the context and into a 2 x ``num_txq`` x
16-bit producer index RAM of ``ebt_qm_notify`` and sets the queue's bit in the TX or RX
pending bitmap (``ebt_bitmap_rr``, 1,024 bits each on Dual, round-robin search). A set for a
queue that is already pending, or waiting in the bitmap's grant register, adds nothing. A
granted queue's producer index is read from the RAM when the notification is formed (with
forwarding of a same-cycle write), so the latest index is delivered; TX and RX grants
alternate. One notification per queue is pending; a doorbell that arrives after the
notification was formed (held in the output register for dfetch) makes the next one.

A doorbell to a disabled, draining, stopping or stopped queue is ignored and not counted. Enabling a
queue writes producer index zero into the RAM, so a notification left over from the queue's
previous life carries no stale work.

Ordering of configuration before work: the fetch notification and the CQDB to cmpl are only
formed while no qcfg push is queued, being credited or sent less than 8 cycles ago, so a
queue's ``QOP_ENABLE`` reaches dfetch and cmpl before its first doorbell.

Enable, disable, drain, error
-----------------------------

- Q_CTRL write 1 in state disabled or error: the configuration is checked (ring and
  completion ring log2 4..15, RX buffer log2 8..14). Valid: state enabled, epoch + 1,
  producer index 0, error cleared, ``QOP_ENABLE`` with the context's fields. Invalid: state
  error, cause ``QERR_BAD_CFG``, index 0, fn_err to fm, no push. In other states it is ignored.
  Q_STATUS reads the queue's real state: while the enable's ``QOP_ENABLE`` push is queued
  in the qcfg FIFO, or was sent less than ``QCFG_GAP`` (8) cycles ago, ``enable_pend`` reads
  one and ``enabled`` zero; from the ``QCFG_GAP``-th cycle after the push was sent (the
  cycle from which qm forms the queue's first fetch notification, when every unit holds the
  queue's configuration) ``enabled`` reads one and ``enable_pend`` zero. A window read
  compares its queue with the queued enable pushes (a shadow of the qcfg FIFO's keys, 8
  entries of flops) and with the push last sent while its gap runs: 9 compares of the
  11-bit key, no search. The pending time is bounded by the pushes ahead in the FIFO: at most
  ``QCFG_GAP`` cycles per queued push, 72 cycles with the FIFO full. ``enabled`` and
  ``enable_pend`` are never both one; both are zero in the states disabled, draining and
  error. A stopping queue reads as enabled (``enabled`` or ``enable_pend``) with error, cause
  and index zero.
- Q_CTRL write 0 in state enabled (stopping included) or error: state draining; the queue
  enters the disable FIFO. On a stopping queue the recorded error shows at once (the error
  flag stays set, Q_STATUS reads it) and fn_err ``{func, cause}`` goes to fm; the stop is then
  skipped if it has not started; if it has, its drain runs to its end without effect and the
  disable follows it. An enable while enabled, stopping or draining is ignored.
- Error reports from dfetch, txdma, rxdma and cmpl are arbitrated round robin. On an enabled
  queue without an error: the cause and index are recorded, hidden (the queue is stopping),
  and the queue's bit is set in the TX or RX stop-pending bitmap; no push and no fn_err yet.
  On a stopping queue: ignored (the first error is kept). On a draining queue without an
  error: cause and index recorded and fm notified at once, no push (the disable's epoch
  stands). Otherwise ignored.

Configuration registers can be written at any time; they take effect at the next enable.

Drain engine
------------

``ebt_qm_drain`` handles disables and error stops one queue at a time. Disables wait in the
disable FIFO (16 entries); stops wait in two ``ebt_bitmap_rr`` of ``num_txq`` bits (TX, RX),
like the doorbell bitmaps of ``ebt_qm_notify``; a set for a queue already in a bitmap's grant
register adds nothing. While idle the engine takes the FIFO head or a granted stop,
alternating when both wait (and TX with RX stops), into its own register (FIFO head and grant
registers are flops; the choice is registered), and pops that source. Then:

1. Start: ``COP_DSTART`` for a disable (if the queue is still draining: epoch + 1,
   ``QOP_DISABLE``), ``COP_SSTART`` for a stop (if the queue is still stopping: epoch + 1,
   ``QOP_STOP``, the only source of ``QOP_STOP``). A start that finds the queue otherwise (a
   disable or scrub intervened) is skipped and the engine is idle again.
2. Acknowledgements, counted only from the start's ``c2`` (the push leaves after it). A
   disable waits for dfetch's and that of txsched (only the instance of the queue's port
   counts) or rxdma; a stop waits for that of txsched of the queue's port or rxdma only
   (dfetch does not acknowledge stops).
3. cmpl's drain: request on ``qm_cmpl_drain``, wait for ``cmpl_qm_qack`` of the queue.
4. Done: ``COP_DDONE`` (if still draining: state disabled, Q_STATUS.drained) or ``COP_SDONE``
   (if still stopping: state error, the error shows in Q_STATUS, fn_err ``{func, cause}`` to
   fm, credited like every push).

So a stop's error shows only after the queue's unit has acknowledged the stop (no work of
the queue in flight there, its completion requests taken by cmpl) and cmpl has written and
answered every completion it held for the queue. A disable waits behind a stop under way and
vice versa. The engine adds about ten cycles to the units' drains (section "Latency and
throughput").

Function-level reset
--------------------

While ``fm_all_func_cfg[f].flr_active`` is set, every doorbell, CQDB and queue window access
of function ``f`` fails the ownership check in ``s1`` and is dropped and counted in
DB_DROPPED (reads answer zero). fm requests the scrub on ``fm_qm_flr_valid``,
``fm_qm_flr_func`` only once the table shows ``flr_active``; ``ebt_qm_flr`` takes one request
at a time (``fm_qm_flr_ready`` while idle) and latches the function's TX and RX ranges.

1. It waits until ``s1`` holds no owned operation of the function (none can enter any more),
   so every older doorbell and window write of the function is in the context pipeline
   before the walk.
2. It issues ``COP_SCRUB`` for each TX queue of the range, then each RX queue (absolute
   queues below the configuration's count), to the context pipeline, where it competes with
   the front end: the two alternate when both wait, so other functions' doorbells and queue
   operations keep flowing. Error reports and the drain engine keep their priority.
3. ``COP_SCRUB`` at ``c2``: the context returns to its reset state (all zero: disabled, no
   configuration, producer index zero, no error, not drained) with the epoch advanced and
   the function recorded, and ``QOP_SCRUB`` is pushed. Pushes are credited like every other,
   so they leave at most one per ``QCFG_GAP`` cycles. Misses are served as usual (a scrub of
   a queue that was never cached costs a miss).
4. Misses may reorder scrubs of different queues; when the last one is applied (at least
   three cycles after its issue) the walk counts the pushes ahead of its own in the qcfg
   FIFO and pulses ``qm_fm_flr_done`` in the cycle that push is sent.

A disable or stop in progress of a scrubbed queue is abandoned: ``COP_DSTART`` and
``COP_DDONE`` act only on a queue still draining, ``COP_SSTART`` and ``COP_SDONE`` only on one
still stopping, so a disable or stop still waiting is skipped (no push) when its turn comes;
a scrub of the queue the engine is serving ends its wait for the acknowledgements (late
acknowledgements do not match the next queue, or are ignored); a completion drain already
requested from cmpl is still waited for (cmpl answers it). The abandoned disable or stop
ends without its done operation (no fn_err). The function may enable its queues again once
fm's reset is done.

The walk takes about one queue per ``QCFG_GAP`` cycles (the push rate): 2,048 queues of one
function at most (Dual), about 16,400 cycles; a function with 16 queues each way about 260.

Latency and throughput
----------------------

Counted as the unit test counts them (``make build/unit/qm/result``, its latency lines),
from the clock edge that accepts the request to the first edge that samples the result
valid: one more than the register stages (a posted write accepted at edge t is answered
valid after edge t+2, counted 3):

- Doorbell accepted to fetch request valid on a cached queue: 9 cycles. Budget doorbell to
  descriptor AR: 24 cycles in total.
- Register answers: posted writes and local reads 3 cycles; window reads 6 cycles on a hit,
  about ten more on a miss.
- Error stop (drain engine idle): the report taken to its ``QOP_STOP`` 11 cycles on a hit (23
  on Dual, where the queue's context misses); the queue's unit acknowledgement to cmpl's
  drain request 2; cmpl's acknowledgement to fn_err valid (the error visible in Q_STATUS) 6.
  The error's visibility waits in addition for the units' drain of the queue.
- Doorbells: one per cycle sustained on hits (64 doorbells in 64 cycles, the same run). Misses
  are served one at a time, about ten cycles each, while hits continue.

Timing notes: ``c0`` is a 32 x 11-bit compare and a priority encoder; ``c2`` is the
forwarding multiplexer, the register field logic and FIFO inputs; victim choice is two 32-bit
priority encoders in one cycle; DB_DROPPED is a 64:1 multiplexer and a 32-bit incrementer in
``s1``; the stop-pending bitmaps are set from ``c2`` as the doorbell bitmaps are, and the
drain engine registers its choice between the FIFO head and the bitmaps' grant registers.
Synthesis of qm alone on Compact (``make synth SYN_CFG=compact SYN_UNIT=qm``): 26,408 cells
(10 macros, 4,442 flops), worst setup slack +867 ps at the 2.0 ns period at the slow corner
(+848 ps after fanout buffering), on an input-to-output path (an error report's valid
through the ``c0`` arbitration to ``regs_qm_req_ready``).

Verification
------------

Unit tests ``dv/unit/qm`` (Dual) and ``dv/unit/qm_compact`` (Compact), testbench
``tb_qm`` with an independent model of the host programming model (ownership, contexts,
epochs, states). Checked:

- doorbells to foreign queues, beyond the count, of a disabled function and to owned queues
  that are not enabled (DB_DROPPED per function, no notification); a foreign window read
  reads zero and counts;
- configuration written through QSEL and the window and read back for every active queue,
  before and after heavy traffic; 72 active queues on Dual (more than the 32 cache entries):
  thousands of misses, dirty evictions and hits under a miss are counted and required;
- every notification carries an index written since the enable, never older than the one
  before; the latest index of every queue is delivered; coalescing with dfetch stalled (ten
  doorbells, at most two notifications); CQDB translation to cmpl;
- enable pushes field by field, invalid configurations (BAD_CFG, fn_err), enable of an
  enabled queue ignored;
- Q_STATUS.enabled and enable_pend: a Q_STATUS read issued right behind every Q_CTRL
  enable, and every window read-back, are checked against the cycle at which the queue's
  ``QOP_ENABLE`` push was seen: enable_pend must read one if the push plus ``QCFG_GAP``
  cycles was not reached by the answer, enabled one if it was reached by the issue, never
  both, both zero when the queue is not enabled; both states must be seen in the run;
- the testbench plays dfetch, txsched (each port) and rxdma for drains: dfetch and the
  queue's unit acknowledge every ``QOP_DISABLE``, the unit alone every ``QOP_STOP``, after
  random delays (or held back), with a stray acknowledgement of the other port's txsched
  first; a tracker checks that one disable or stop is under way at a time, that cmpl's drain
  request names it and follows its drain set's acknowledgements (a stop's without dfetch's),
  and that no fn_err comes before the model knows its cause (a stop's only after cmpl's
  acknowledgement of its drain);
- error stop from each of the five report sources, the engine idle: the error recorded
  hidden, ``QOP_STOP`` with the new epoch; while its acknowledgement is held back Q_STATUS
  reads enabled with no error, a second report, a doorbell and an enable are ignored, no
  fn_err, no cmpl drain request; released, Q_STATUS polled until the error shows (never
  before cmpl's acknowledgement), then fn_err with the cause, cause and index in Q_STATUS;
- a disable of a stopping queue whose stop waits behind another disable (fn_err and the
  error at once, the stop skipped: no ``QOP_STOP``, one ``QOP_DISABLE``); a disable of a
  queue whose stop is under way (fn_err at once, the stop's drain completes without a second
  notification, then the disable's own epoch and a second cmpl drain request); a stop left
  pending for a queue disabled, drained and enabled again before the engine reaches it (no
  push, no fn_err, the queue serves doorbells), which also checks the alternation of the
  disable FIFO and the stop bitmaps;
- stops and disables of 6 to 8 queues interleaved (stop, disable, stop then disable, disable
  then error) with random delays: per queue the allowed pushes with consecutive epochs, one
  fn_err per queue with an error, the final Q_STATUS;
- disable with randomly delayed acknowledgements, cmpl drain only after the drain set,
  drained status, re-enable;
- one doorbell per cycle, idle latency, qcfg pushes at least 8 cycles apart;
- function-level reset walk of function 1 with two of its queues being disabled and two
  stopping (stop acknowledgements held back: the walk starts with one stop under way, the
  other pending and the second disable queued), under random doorbells of other functions
  and of the function itself: exactly one ``QOP_SCRUB`` per queue of its ranges, with the
  epoch advanced (after the disable's or stop's own push when that one started first), no
  other push, no fn_err for the abandoned stops, the done pulse once and not before the last
  scrub push, the function's doorbells counted in DB_DROPPED, other functions' notifications
  correct, contexts read back in reset state, a queue enabled again at once and a later
  disable drained normally (the engine is free); and the walk of a disabled function's
  ranges.

Seeds 1 to 8 pass on both configurations with the error-stop steps (``+seed=N`` on the unit
builds). Planted faults, each on a copy of the tree and each caught on Compact seed 1 (the
last two on Dual as well): a stop's done issued without cmpl's drain (by
``ebt_qm_drain_chk`` and, with the checkers unbound, by the testbench: fn_err and the error
before cmpl's acknowledgement); a stop waiting for dfetch's acknowledgement (error never
shown); doorbells applied while stopping (by ``ebt_qm_ctx_chk``; unbound, by the stale
producer index in a notification and Q_PROD); no fn_err at a disable of a stopping queue;
Q_STATUS showing the error while stopping (unbound: the register read-back); a scrub not
ending a stop's wait (cmpl drain of a queue no longer under way); the disable FIFO not
alternating with the stop bitmaps; a pending stop acting on a queue enabled again; the
other port's txsched acknowledgement taken (Dual). Earlier: a copy that never reads the
enable as pending is caught on Dual seed 1; a fault in the walk (one queue past the TX
range) by ``ebt_qm_flr_chk``; three faults (no forwarding, no miss-queue ordering check,
fill not written) are each caught.

Not done or not tested
----------------------

- A fetch notification of a scrubbed queue already pending in ``ebt_qm_notify`` is still
  sent; dfetch ignores it for a disabled queue.
- The Compact configuration has 16 contexts, fewer than the cache entries: no eviction there.
- The race of a hit and an eviction of the same line is covered by random traffic and
  read-back, not by a directed case.
- More than 16 disables waiting for the drain engine (besides the one under way) hold Q_CTRL
  writes, and with them the function's register bus, until the engine takes the next one
  (disables are rare; one drain at a time as the interface specifies). Error reports never
  wait for room there: the stop-pending set is a bitmap.
- The engine matches an acknowledgement by queue, not by epoch: a late acknowledgement of an
  abandoned disable or stop that arrived after a new disable or stop of the same queue had
  started would be taken for the new one (it needs the function's reset, a new enable and a
  new error or disable of the queue within the old acknowledgement's delay; not tested).
- No formal proof of the drain engine or of the context rules; their checkers run in the
  unit and top-level simulations.
