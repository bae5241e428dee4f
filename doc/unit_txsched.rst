Transmit scheduler (txsched)
============================

``ebt_txsched #(Cfg, Port)`` (``rtl/txsched``), one instance per Ethernet port, decides which
TX queue sends its next packet: per-function token buckets limit each function's rate,
deficit-weighted round robin (DWRR) by bytes shares the port among functions, and round
robin shares a function's turn among its queues. Each grant is one job to txdma: a packet, a
*probe* (a packet that may be a large send, holding a segmentation-context credit) or a
*continuation* (the next segment of a large send in progress). Channels are those of
:doc:`interfaces` (sections "Queue configuration push", "Descriptor cache", "Transmit path",
"Large sends (TSO)", "Register bus"); registers ``TXS_*`` are in :doc:`registers`.

Files: ``ebt_txsched_pkg.sv`` (widths, search record), ``ebt_txsched.sv`` (top:
configuration register, credits, job FIFO, jobs in flight, drain acknowledgement),
``ebt_txsched_regs.sv`` (register target), ``ebt_txsched_func.sv`` (token buckets and DWRR),
``ebt_txsched_queue.sv`` (per-queue state and the queue search), ``ebt_txsched_lsend.sv``
(large-send state per queue, context credits, grantable work per function),
``ebt_txsched_qcnt.sv`` (cached packet counts per queue in RAMs),
``ebt_txsched_qtab.sv`` (function and epoch per queue in RAMs),
``ebt_txsched_ffs.sv`` (two-level lowest-set-bit finder built from ``ebt_prio_enc``),
``ebt_txsched_dec.sv`` (two-level one-hot decoder of a queue number, for the bitmap writes),
``ebt_txsched_chk.sv``, ``ebt_txsched_lsend_chk.sv``, ``ebt_txsched_qcnt_chk.sv``,
``ebt_txsched_qtab_chk.sv`` and ``ebt_txsched_bind.sv`` (assertions).

Pipeline
--------

::

   dfetch avail --> registered (count, function read) --> count[q]++ , pk[f] or pt[f] ++ ,
                    elig[q] = 1 , flag[q][A mod 16] = tso , head_tso[q] = tso if q was
                    empty
                                               |
   fm_all_func_cfg enable, flr_active --> registered: func_on[f]
                                               |
   D   decision (ebt_txsched_func), from flops only: candidates = func_on, work not
       claimed by the decisions, searches and grants in flight (pk, plus pt while a
       context credit is free), tokens >= 0 or unlimited; DWRR decision; the decided
       function's claim decoded one-hot
        |
   R   range stage: range [txq_base, txq_base + txq_count) of the decided function (the
       registered copies of the range walk) and its start after last[f], 64:1
       multiplexers and the start compare; beside them the range's last queue (end - 1),
       the queue before the start (last[f]) and whether each pass is empty, into the
       search record
        |
   A   word choice over the grantable bitmap: first 32-bit word with a grantable queue in
       [start, end), else in [base, start); edge words masked; a second candidate word;
       registered: each candidate's word and pass, and from the search record the four
       edge words and their bit masks
        |
   B   the chosen words read again, masked by the edge masks of the edge words they are
       (compares of registered words beside the read), priority encoder -> queue; grant:
       elig[q] = 0 for two cycles, last[f] = q, credit taken; continuation if
       seg_active[q], else probe if head_tso[q] (a context credit taken); hold[q] = 1 for
       a probe or continuation; count, next packet's flag, function and epoch of q read
        |
   C   job FIFO push with the function and epoch read, seq++, queue into the in-flight
       FIFO; plain: count[q]--, pk[f]--; probe: count[q]--, pt[f] -= count[q] (the queue
       is held); plain or probe: head_tso[q] = flag of the next cached packet (the remaining
       packets move between pk[f] and pt[f] with it); continuation: pk[f]-- only (a
       configuration of the queue in this cycle overrides the count update, not the job)

   charge with hold (registered) --> hold[q] = 0; seg_more: seg_active[q] = 1, pk[f]++;
       else seg_active[q] = 0 and the queue's packets count again (in pt[f] if head_tso[q],
       else in pk[f]); ctx_rel or txdma_txsched_ctx_free: context credit + 1

   job FIFO (4) --> txsched_txdma_job

One decision per cycle enters the pipeline, so one grant per cycle is sustained. The
decision and the multiplexers of the decided function's range are in different cycles (D
and R): the decision needs only the selection of the cycle before, which its DWRR state
(current function, visit) and the one-hot claim of stage R already hold, so the split costs
one cycle of latency and no throughput. Stage R reads ``last[f]`` immediately before stage
A, as the single selection stage did, so the searches that start from a function's position
before its latest grant are still the two in stages A and B of the grant's cycle (the
two-cycle bit clear of "Queue search" covers them).

Per-queue and per-function state
--------------------------------

=================== ============================== =======================================
state               size (Dual)                    storage
=================== ============================== =======================================
enabled on the port 1,024 x 1                      flops (reset)
live (enabled or    1,024 x 1                      flops (reset)
stopped)
eligible bitmap     1,024 x 1 (32 words of 32)     flops (reset)
cached packets      1,024 x 5 (0..16), as          ``ebt_txsched_qcnt``: 6 ``ebt_ram_1r1w``
                    announcements A and packet     of 128 x 40 (8 queues a word; A and D,
                    grants D (5 bits each, modulo  three copies each); count-not-zero
                    32)                            bitmap 1,024 x 1 in flops (reset)
function and epoch  1,024 x (6 + 4)                ``ebt_txsched_qtab``: 2 ``ebt_ram_1r1w``
                                                   of 128 x 80 (8 queues a word)
large-send flag of  1,024 x 16 (by announcement     ``ebt_txsched_qcnt``: 2 ``ebt_ram_1r1w``
each cached packet  number modulo 16)              of 128 x 128 (8 queues a word; ports S
                                                   and G)
head_tso            1,024 x 1                      flops (reset)
seg_active          1,024 x 1                      flops (reset)
hold                1,024 x 1                      flops (reset)
work per func pk    64 x 15 (plain, continuations) flops (reset)
work per func pt    64 x 15 (possible large sends) flops (reset)
context credits     5 bits (Compact 2)             flops (reset to Cfg.tso_ctx)
last queue per func 64 x 10                        flops (reset)
tokens, deficit     64 x 26 each, signed bytes     flops (reset)
TXS settings        64 x (24 + 1 + 24 + 16) + 16   flops (reset to the register defaults)
jobs in flight      32 x 10 + valid bits           flops
=================== ============================== =======================================

No flop array is over 4,096 bits and none is searched by a loop: the queue search is the
two-level bitmap search below, the function search a priority encoder over 64 candidates.
On the ASAP7 mapping each ``ebt_ram_1r1w`` of Dual is one ``fakeregfile_128x64`` tile
(count copies) or two (function and epoch copies, large-send flag copies): 14 macros per
instance; on Compact (8 queues) they are flops.

Per-queue tables in RAM, each read one cycle before the stage that uses it:

* Count. Two events change a queue's count in one cycle (an availability, +1, and a grant's
  count update, -1, of another queue) and a RAM has one write port, so the count is kept
  as two counters modulo 32: A (announcements, written only by the availability) and D
  (packet grants, written only by stage C); count = A - D, exact since a count is at most
  16. Three readers need a count in the same cycle: port S (the availability or the
  configuration, which never share a cycle: the availability is not ready in the
  configuration's read cycle), port G (stage B reads for stage C) and port H (the charge is
  read on entry for its registered stage), so each of A and D has three copies, all written
  with the same word: the writer reads its own copy, changes one entry and writes the word
  into the three, so the entries of every configured queue agree in all copies (their
  initial contents need not). A configuration sets A and D of its queue to zero; it uses D's
  write port, so the search in stage B in the configuration's read cycle grants nothing
  (a miss). A read of a word written in the read cycle takes the written word (forward);
  every count is the one before the writes of the cycle that uses it, so the same-cycle
  cases below are those of combinational reads. The count-not-zero bitmap
  (flops) is written with each update: 1 by an availability, ``count - 1 != 0`` by a grant
  (an availability of its queue in the same cycle included), 0 by a configuration.
* Large-send flags. Each cached packet's ``tso`` (from its announcement) is kept in a ring of
  16 flags per queue, entry ``A mod 16`` for the packet announced when A had that value, so
  the cached packets of a queue (announcement numbers D to A - 1, at most 16) have distinct
  entries. The ring is written only by the availability, with its A word (port S reads the
  flag word with the count, sets the entry, writes the word into both copies the next cycle,
  forwarded to a read of the word in the write cycle as the count words are), and read by
  port S (its own copy, for the write) and port G (stage B, for stage C: the entry
  ``(D + 1) mod 16`` of the granted queue, the flag of the packet after the one granted).
  Entries are never cleared: an entry is read only for a cached packet, which was announced,
  so written, after the queue's last configuration.
* Function and epoch. Written by ``QOP_ENABLE`` of this port in the configuration's read
  cycle (the word read on port S, the entry replaced, written into both copies the next
  cycle). Port S gives the function of the availability's queue (its work count) and of a
  configured queue (whose work leaves), port G the function and epoch of the queue granted
  in stage B for its job in stage C, which also gives the count update's function. A
  charge's function is the job's (``txdma_txsched_charge.func``): a held queue is not
  enabled again before its job's charge (a stop or disable writes no table entry), so it is
  the queue's (the checker asserts it).

The availability is registered on entry and the configuration a second time (after the
push register of ``ebt_txsched``), so that their count reads are issued a cycle ahead; a
configuration is applied two cycles after the push, within the eight the interface allows.

A queue of this port becomes enabled and live with ``QOP_ENABLE`` whose ``port`` is ``Port``
(count zero, function and epoch stored); every TX configuration sets the queue's count to
zero, clears its eligibility bit and ``head_tso``, and cancels a grant of that queue in the
same cycle. ``QOP_DISABLE`` and ``QOP_SCRUB`` disable it at once: not enabled, not live,
``seg_active`` clear, its function's work reduced by the queue's share. ``QOP_STOP`` stops
new work only: the queue is no longer enabled (no availability is counted, no packet or
probe granted) but stays live, and ``seg_active`` and ``hold`` are kept, so a large send in
progress (a probe or continuation held, or ``seg_active``) gets its continuations to its
end, each granted with the job's function and the epoch of the queue's enable, which txdma
keeps across the stop. Its function's work loses the queue's packets and keeps its
continuation (one in ``pk`` while ``seg_active`` and not held). A probe's charge that comes
after the stop with ``seg_more`` still sets ``seg_active``; the send's last charge leaves
the stopped queue with no work. The stop's acknowledgement waits for that end ("Credits,
jobs and drain"), so qm's disable after it finds the send over; a scrub that comes during
the stop (a function-level reset) ends what is left. A job
granted in the cycle before a configuration's (stage C in its cycle) still leaves: after a
disable or scrub txdma finds it stale, after a stop it runs. ``hold`` is kept by every
configuration: the held job's charge still comes (one charge per job) and clears it; after
a disable the next enable follows the drain acknowledgement, which is after that charge.
Availability events of a queue that is not enabled are accepted and dropped (its cache was
cleared). The availability channel is not ready in the configuration's read cycle.

Token buckets
-------------

Tokens are signed byte counts per function. A refill walk visits one function per cycle and
adds ``TXS_RATE`` bytes, capped at ``TXS_BURST``, in three register steps: the walked
function's tokens, rate and burst are registered; the amount ``min(rate, burst - tokens)``
is computed in the next cycle (``burst - tokens`` and ``burst - tokens - rate`` side by side);
it is added to the function's current tokens in the cycle after, so a charge in between is
kept and the sum never exceeds the burst. A function is walked again only ``NumFunc`` cycles
later (at least three, checked at elaboration), after its refill was written. A walk starts
every ``TXS_PERIOD`` cycles (a period shorter than the function count stretches to it). A
charge from txdma subtracts the
packet's bytes (saturating) from a limited function's tokens; a refill and a charge of the
same function in one cycle are combined. A function with negative tokens is not a
candidate unless ``TXS_RATE.unlimited`` (the reset value) is set. The long-run rate of a
backlogged function is ``TXS_RATE / TXS_PERIOD`` bytes per cycle; a burst smaller than the
rate times the time the function waits for a credit loses tokens at the cap.

DWRR among functions
--------------------

Each function has a signed deficit. The current function keeps the grant while it is a
candidate and its deficit is positive. Otherwise the next candidate after it (cyclically,
itself last) is visited: its quantum ``TXS_WEIGHT`` is added to its deficit, and it is
granted in the same cycle if the deficit is then positive. For timing the decision only
reads flags: deficit > 0 (from the deficit flops), deficit + quantum > 0 (a flag per
function, recomputed the cycle after each deficit write and refreshed by the refill walk)
and tokens >= 0. The deficit of a visited function and the charges (registered on entry)
are written one cycle after the decision; until then the visited function's flag is kept
in a register. Charges arrive after the grant
(txdma reads the descriptors first) and may take the deficit negative; a negative deficit is
repaid by the quanta of later visits, so service by bytes follows the weights over time.
The charge lag lets a function take a few more packets than its quantum in one turn (at most
the credits), which is repaid in its next turns. A search that finds no queue (miss) makes
the next decision move past the function.

Queue search
------------

Queues of function ``f`` are ``[txq_base, txq_base + txq_count)`` of ``fm_all_func_cfg[f]``;
the search starts after ``last[f]``, the function's last granted queue (the range's base when
that is outside the range). Stage A computes, for the 32 words, "has an eligible queue in
[start, end)" (whole words from the OR of each word; the start and end words
masked) and the same for [base, start); the first word of the first pass, else of the
second, is the candidate, and a second candidate word (the next in the same order). Stage B
reads the candidate words from the bitmap again, masks each with the bit range of its pass
in it, and takes the first set bit of the first non-empty one.

The bit range is not derived from the word encoders' outputs. The range stage puts into the
search record the range's last queue (``end - 1``), the queue before the start (``last[f]``;
it is used only when the start is not clamped to the base) and two flags, range not empty
and pass 2 not empty (start != base), so that stage A starts from flops with no add or
compare. Stage A registers, beside each candidate's word and pass, the search's four edge
words (start, end, base and the one before the start) and their bit masks (bits from the
start, to the end, from the base, to the queue before the start), all decoded from the
search record alone. Stage B compares each candidate word with the two edge words of its
pass, beside the word read, and applies the mask of each edge that it is (both when the
pass's first and last queue are in the same word); a word that is no edge is searched
whole. The result is the bit range that the encoders' outputs give, found one cycle later in
the computation and not in series with the encoders.

The two searches behind a grant started from ``last[f]`` as it was before that grant. A
granted queue's bit is therefore cleared at grant and set again two cycles later (if it
still has packets), so those searches cannot grant it again and the round-robin order is
kept; an availability event in those two cycles is folded into the re-set. A grant needs a
non-zero count, and the count is decremented in stage C, before the queue can be granted
again, so a queue is never granted more packets than dfetch announced. Searches and grants
not yet counted (stages A, B, C and the work-count change register) are subtracted from the
function's packet count when the
function is selected.

Large sends
-----------

The rules are those of :doc:`interfaces`, section "Large sends (TSO)", per queue ``q``:

* ``head_tso[q]``: the queue's oldest cached packet not yet granted (its *head*) is a large
  send, by the flag of its announcement. It is written by an availability of ``q`` that finds
  no packet cached (after the grant update of its cycle): the announced packet is the head,
  ``head_tso[q] = tso``; by the count update of a packet grant (plain or probe, stage C): the
  flag of the next packet, ring entry ``(D + 1) mod 16``, when the queue has a packet left,
  else ``tso`` of an availability of ``q`` in the same cycle, else 0; and cleared by every
  configuration push. A packet grant of ``q`` is a probe (``job.probe``) exactly when
  ``head_tso[q]`` is set, and takes one of the port's ``Cfg.tso_ctx`` context credits (Dual
  16, Compact 2; reset to that value); any other packet grant is plain (no credit, no hold),
  whatever the queue's other cached packets are. The grant is in stage B and ``head_tso`` is
  written in stage C; the queue's eligibility bit is clear for the two cycles after its grant
  (below), so no search sees the old head's flag after the head has moved on.
* ``seg_active[q]`` is set by a charge with ``seg_more`` of a live queue (enabled or
  stopped; a stop in the charge's cycle keeps it live) and cleared by a charge without it
  and by every configuration but ``QOP_STOP``. While it is set the queue's grant is a
  continuation (``job.cont``), which takes no packet count and no credit.
* ``hold[q]`` is set by a probe or continuation grant and cleared by the job's charge (which
  has ``hold``); a held queue is not grantable, so a send's segments are granted one at a
  time, each after the previous one's charge, and the queue's next packet only after the
  last segment.
* Context credits return on ``ctx_rel`` of a charge and on ``txdma_txsched_ctx_free`` (a
  pulse; both may come in one cycle). Charges and pulses are registered on entry.

Grantable bitmap: ``live and not hold and (seg_active or (elig and count > 0 and (not
head_tso or credit free)))``, a bitwise expression over the 1,024 queues (``count > 0`` is a
flag per entry of the count array); stage A's word summaries and stage B's re-read use it.
``elig`` is set only for an enabled queue and cleared by every configuration, so it implies
enabled: a stopped queue is grantable for its continuations only, and the bitmap has the
depth it had with the enable bit in place of the live bit. Every condition of a grant is in
the bitmap, so stage B takes the first set bit with no per-queue read after its search (the
large-send kind of the found queue is read through the candidate word, a 32:1 multiplexer on
the bit index); the checker asserts each condition at every grant (live, enabled for a
packet or probe, count or send in progress, not held, credit for a probe, kind). Using
it, so with no credit left the queues whose next grant would be a probe are skipped while
every other queue (plain packets, continuations) is scheduled as usual. A probe in stage B
sees the credit count after the previous cycle's grant, so two probes never share one
credit.

Work per function: a queue counts, by its state, nothing while held, one continuation in
``pk`` while mid-send (stopped or not), its cached packets in ``pt`` while ``head_tso`` (its
next grant needs a credit), else its cached packets in ``pk`` (none for a stopped queue: its
count is zero and no availability is counted); a packet grant that moves the head to a packet
of the other kind moves the remaining packets from one count to the other. Every event
(availability, count update, charge ending a hold, configuration) adds the change of its
queue's share; events of one cycle on the same function are summed. The changes are
registered and added one cycle later (the event's state reads and the per-function sum are
in different cycles), so a grant's decrement is claimed for one more cycle after stage C. A
function is a candidate when ``pk`` plus (with a credit free) ``pt`` exceeds its decisions,
searches and grants in flight and not yet counted (stages R, A, B, C and the change
register, at most five; counts saturated at 6 for the compare). Other events reach the
counts one cycle later than their queue's state; a count that lags behind a disable or a
probe can cost the function a miss, never a wrong grant. A function whose queues are all
held, mid-send between segments or waiting for a credit is therefore not selected, so it
neither costs search slots nor collects DWRR quanta for visits that would find nothing.

Same-cycle hazards handled: an availability of a queue granted in the same cycle or in its
count-update cycle (the share moves with the count after that update); a charge and an
availability of one held queue (the packet is counted at the charge); a charge and a stop of
one held queue (a charge with ``seg_more`` makes the stopped queue mid-send and counts its
continuation, a charge without it counts nothing, since the stop took the packets). A
configuration in the
count-update cycle of a grant cannot happen (stage B grants nothing in the
configuration's read cycle); the work-count logic for it (the share before the grant leaves)
is kept. A charge with hold in the count-update cycle of its own grant cannot happen (the
job passes the job FIFO and txdma first); the checker asserts it.

The large-send checker asserts the stop rule: every grant is of a live queue and every packet
or probe grant of an enabled one; the live bits cover the enabled ones and every
``seg_active``; a stopped queue has no cached packet, eligibility bit or ``head_tso``, and
its send, once its charge is back, is grantable; the cycle after a stop the queue is live and
not enabled with ``hold`` and ``seg_active`` as before it (or, with its hold charge in the
stop's cycle, released with ``seg_active`` from the charge's ``seg_more``).

Other traffic behind large sends
--------------------------------

Large sends are preempted at segment boundaries; the bound on how long another function's
packet waits behind them follows from the job credits and DWRR:

* A job's credit returns only when its frame's last beat has left on the port (or the job
  was dropped or flushed), and a port's jobs leave in grant order, so at most
  ``tx_jobs_port`` jobs (Dual 32, Compact 8) are between grant and port at any time.
* When function B's packet becomes grantable while function A's sends keep the port full,
  A keeps the turn only while its deficit is positive. With the credits all held, grants
  come one per returned credit, so each of A's charges (under 50 cycles after its grant)
  lands before A's next grant, and A takes at most ``ceil(TXS_WEIGHT / segment wire
  bytes)`` more segments before B is visited: one for weights up to one segment, two for
  the reset weight of 2,048 bytes at MSS 1,460.
* B's packet then leaves after the at most ``tx_jobs_port - 1`` jobs granted before it.

Segment time: the wire time of one full segment at line rate, header, FCS, preamble and
inter-frame gap included; at MSS 1,460 with a 54-byte header, 1,538 bytes: 61.5 core cycles
on Dual (100 Gb/s), 246 on Compact (25 Gb/s). The wait of a packet is its doorbell-to-first-
beat time at the MAC less that of the same packet on an idle port. Bound, with equal weights
of 2,048 bytes: at most ``tx_jobs_port + 2`` segment times, Dual 34 (2,091 cycles), Compact
10 (2,460 cycles), which is less than one 64 KB send (45 segments). The test tx_tso_wait
measures it with one function sending 64 KB sends continuously from two queues and another
function sending 64-byte packets on the same port, and asserts it: with ``make test``
(tx_tso_wait, seed 1) the longest wait over 100 packets was 1,513 cycles, 24.59 segment
times, on Dual (mean 23.20) and 1,698 cycles, 6.90 segment times, on Compact (mean 5.64),
the sends keeping the line 99.91% and 99.79% busy. These figures agree with the derivation
above (a reading, not a measurement of the parts): up to ``tx_jobs_port`` jobs granted
ahead (Dual 1,968 cycles, Compact 1,969) plus A's segments of its turn, less the small
packet's own payload read (500 cycles of memory latency), which the idle latency contains
and a full port hides behind the jobs ahead.

Credits, jobs and drain
-----------------------

A decision is allowed only when ``jobs in flight + searches in flight < tx_jobs_port`` and
the job FIFO (8 entries) has room for it and the searches ahead (stages R, A, B and C; the
grant then always finds both).
``seq`` increments by one per grant. The queue of every granted job is kept in a FIFO of
``tx_jobs_port`` entries in seq order; ``txoff_txsched_credit`` removes the oldest.

Drain acknowledgement. A ``QOP_DISABLE`` or ``QOP_STOP`` of a TX queue whose ``port`` is
``Port`` arms it; a push of another port's queue arms nothing. The queue stops being
scheduled in the cycle the push is applied (a stopped queue keeps its send's
continuations, "Large sends"). ``txsched_qm_qack`` is sent when no entry of the in-flight
FIFO holds the queue (parallel compare), that is when every job granted for it has left
txoff, and, for a stop, when besides the queue has no large send in progress:
``seg_active`` and ``hold`` both clear, so every continuation of the send has been granted
and the last one's charge is back; with the in-flight compare the acknowledgement of a
stop therefore follows the credit of the send's last segment. The send state is read from
``seg_active | hold`` (``send_map`` of ``ebt_txsched_lsend``) by a 1,024:1 multiplexer
from the ``ack_qid`` flops into a flop, so it is one cycle old; that only delays the
acknowledgement, since a stopped queue is granted no probe and its send, once over, does
not start again. A disable clears ``seg_active`` itself and its acknowledgement does not
use the read (a held job's charge only clears ``hold``), so it keeps its timing: the
acknowledgement leaves in the cycle after the first cycle, from the third after the push,
in which no job of the queue is in flight, 4 cycles after the push for a queue with none;
a stop of an idle queue is acknowledged as fast. One acknowledgement is pending at a time,
since qm handles one disable or stop at a time; a push that arms while one is pending
(possible once a scrub has ended qm's wait for it) replaces it: the pending one may still
leave in the cycle the push is registered, never after, and the new one is not
acknowledged in its arming cycle, so each push gets at most one acknowledgement.

Registers
---------

The instance answers its port's window ``0x880 + 0x20 * Port``: ``TXS_RATE`` (+0x0),
``TXS_BURST`` (+0x4), ``TXS_WEIGHT`` (+0x8) of the function in the request's ``func`` (FSEL),
``TXS_PERIOD`` (+0x10) of the port. Other offsets read zero. Requests are always accepted and
answered one cycle later; strobes count as all ones; a function number at or above the
function count reads zero and ignores writes.

Choices where the specification leaves room:

* txsched takes ``fm_all_func_cfg`` (queue ranges, function enable, FLR in progress) besides
  the channels of the instance summary table: a function that is disabled or in FLR is not
  scheduled, from the cycle after the flag changes (the enable and reset flags are
  registered so that the decision starts from flops; a decision or search already in
  flight may still grant, and fm's drain follows the queue scrub, long after).
  txsched has no output to fm: fm's drain of a function takes its transmit work from txdma
  (the transmit DMA reader's page, "Function-level reset"). The ranges
  are copied by a walk (one function per cycle, 64 cycles per round);
  the PF changes a function's range only while the function has no enabled queue.
* A function's packet count follows the function each queue was enabled with (qcfg); the
  search uses the range of ``fm_all_func_cfg``. Both must agree (qm checks ownership); a
  queue outside its function's range is never found, and the resulting misses only cost
  that function its turns.
* A refill period shorter than the function count stretches to it.

Latency and throughput
----------------------

* Availability accepted to job valid on an idle port: 9 cycles by the pipeline (availability
  register, eligible and work-count change, work count, decision, stages R, A, B and C, job
  FIFO; the count and table reads take the availability register and stage C). With dfetch's
  ~6 cycles from the last R beat this fits the 16-cycle budget from descriptor return to
  grant.
* One grant per cycle sustained: measured 1.00 grants per cycle with 256 eligible queues of
  one function (Dual) and with 8 queues (Compact), credits returned at once (the unit
  tests' "round robin and rate" scenario, ``make build/unit/txsched/result`` and
  ``build/unit/txsched_compact/result``).
* 1518-byte frames at 100 Gb/s need one grant per ~60 cycles per port; 64-byte frames one
  per ~7 cycles.
* Large sends: a charge that ends a hold (with ``seg_more``) to the next segment's job valid
  on an idle port: 8 cycles by the pipeline (charge register, flags and work-count change,
  work count, decision, stages R, A, B and C, job FIFO; the FIFO stage overlaps). One send
  therefore gets a segment per txdma charge latency plus about 6 cycles; at 1,514-byte
  segments and a charge latency under 50 cycles that is above the 25 bytes per cycle of a
  100 Gb/s port, so a single send can fill the line. Only a queue's large sends hold it (one
  job in flight per send, each segment after the previous one's charge); its other packets
  are plain grants whatever the queue cached before or after them, so a queue alternating
  large sends and small packets sends its small packets at the rate of a queue that never
  had a large send (plain grants back to back, no wait for a charge).
* Plain packets are unaffected: they need no credit and no hold (1.00 grants per cycle
  measured with large-send logic present).

Timing and size
---------------

Measured with ``make synth SYN_CFG=<compact|dual> SYN_UNIT=txsched`` (the unit alone with the
configuration's parameters, Port 0; slow corner, 2.0 ns core clock, every port with 20 % of a
period as input or output delay). Two figures per run: the netlist as synthesized
(``synth_report.txt``) and after ``repair_design`` fanout buffering
(``synth_report_buffered.txt``).

This version's RTL (implementation page, "Units of Single-25G Compact alone" and "Units of
Dual-100G Server alone"): Compact ``make synth SYN_CFG=compact SYN_UNIT=txsched`` on commit
8993f77, +771.4 ps as synthesized and +661.7 ps after buffering, 19,105 cells, 2,129 flops,
no macro, worst path the registered function (``d_f``) through the per-function work counts
into ``pt`` and ``pk`` (not run again with the stop's acknowledgement); Dual ``make synth
SYN_CFG=dual SYN_UNIT=txsched SYN_THREADS=1`` on commit 282ca13 (the stop's
acknowledgement), +271.1 ps as synthesized and +158.9 ps after buffering (TNS 0), 223,553
cells (241,176 buffered), 20,665 flops, 14 macros, area 30,349.1 um2, worst path after
buffering the current function register (``u_func.cur``) through the deficit update into
the deficits, as synthesized the context credit count (``ctx_cnt``) into ``hold``; on
commit 8465c9d, before it: +351.0 and +198.0 ps, 223,754 cells, 20,663 flops, the same
worst path after buffering. The acknowledgement's send-state read (``ack_qid`` through the
1,024:1 multiplexer into ``ack_send``) arrives at 775.7 ps after buffering (slack +1,205.1
ps; as synthesized +1,274.8 ps), the in-flight compare into ``ack_pend`` has +1,186.8 ps:
neither is near the worst paths, whose logic did not change and whose slack differs from
8465c9d's with the mapping of the changed netlist.

Design for 500 MHz (each step keeps the behaviour and one grant per cycle; unit tests and
the top-level runs listed under Verification):

* token refill in three register steps (values of the walked function registered, amount
  computed, amount added), so no cycle holds a 64:1 multiplexer, a subtract and the
  saturating add in series;
* stage A's second candidate word found beside the first (lowest candidate with another
  candidate below it, by a prefix OR) rather than by a second search after clearing the
  first;
* the candidates' bit ranges taken off stage A's word encoders ("Queue search"): the range
  stage computes the range's last queue, the queue before the start and the passes'
  emptiness, stage A registers the edge words and masks, and stage B compares the
  candidate word with the edge words beside its word read (the Dual path from the search
  record through the word choice and the encoders to the candidate bit range; about 150
  flops more per instance);
* every grant condition in the grantable bitmap, so stage B has no 1,024:1 read after its
  bit search (the grant-time guards are assertions of the large-send checker); the found
  queue's large-send kind is read through its candidate word;
* per-function work-count changes registered and added one cycle later, so the availability
  input's state reads and the per-function sum are in different cycles (one more claim, see
  "Large sends");
* the claims of the searches in flight (stages A, B, C and the change register) kept as
  one-hot function vectors moved along with the search (the selection's decoded on entry to
  stage A), so the next selection's candidates start from flops rather than from four
  function compares per function (the Dual path from stage A's valid bit through the DWRR
  decision to stage A's range and round-robin start);
* every per-queue bitmap (enabled, eligible, count not zero, ``head_tso``, ``seg_active``,
  ``hold``) and every per-function array (tokens, deficits, deficit + quantum flags, work
  counts ``pk`` and ``pt``, range copies, last queue) written entry by entry: each event's
  queue is decoded once into a one-hot vector (``ebt_txsched_dec``, two levels of at most 32
  outputs) and each entry takes the first matching event in the precedence of indexed
  writes (later writes first), so an entry has one multiplexer between its events and an
  enable, where an indexed write costs a decode, a merge and a hold multiplexer per bit and
  per event; the availability's and the configuration's work-count changes, which never
  share a cycle, are one registered source (three sources, not four), and the deficit +
  quantum refreshes of the entries written last cycle take the written deficits from
  registers, not from 64:1 reads (the quanta are read in the refresh cycle). The grants and
  counts are those of indexed writes in every cycle; see "Size of the flattened netlist"
  below;
* the function table's enable and reset flags registered (``func_on``), and the decision
  and the range stage split (D and R in "Pipeline"): the decision's candidates are all
  flops (registered flags, work counts, one-hot claims, token and deficit flags, the credit
  count), its result is registered, and the 64:1 multiplexers of the decided function's
  range and round-robin start and the start compare fill stage R alone (the Dual path from
  the function table and the credit count through the decision and those multiplexers into
  stage A). The range stage takes one claim more (five, counts saturated at 6) and one
  cycle of latency; one grant per cycle is kept.

Runs of the unit alone on the commits of these steps (``make synth SYN_CFG=<compact|dual>
SYN_UNIT=txsched`` unless noted below):

======= ======= ======================== ========= ========= ==================== ======= ======
commit  config  design                   WNS ps    WNS ps    worst path           cells   flops
                                         synth.    buffered
======= ======= ======================== ========= ========= ==================== ======= ======
dc6317c Compact large sends, none of the +280.5    not taken availability input   15,360  1,253
                steps above                                  to ``pk``
f08601f Compact refill steps, second     +537.9    +383.5    registered change    16,170  1,397
                candidate, guards in the                     (``d_f``) or ``pt``
                bitmap, work-count                           to ``pt``
                register
f08601f Dual    the same                 not       not
                                         finished  finished
3108582 Compact count and table RAMs,    +551.1    +443.3    registered change    18,093  1,757
                one-hot claims                               (``d_f``) to ``pt``
                                                             and ``pk``
d0c2e57 Dual    count and table RAMs (h) -265.9    -384.6    ``a_valid`` through  238,425 19,351
                                                             the claims, the DWRR
                                                             decision and the
                                                             range to stage A
3108582 Dual    count and table RAMs,    -195.7    -221.1    function table input 236,965 19,600
                one-hot claims (h)                           (enable) or credit
                                                             count through the
                                                             DWRR decision and
                                                             the range to stage A
31beff0 Compact decision and range stage +650.5    +514.9    registered change    20,550  2,083
                split, large-send flag                       (``d_f``) to ``pt``
                ring
31beff0 Dual    the same (flattened)     +172.1    -21.4     stage A: search      218,379 19,651
                                                             record through the
                                                             word choice to the
                                                             candidate bit range
8b4b8da Compact bit range off the word   +505.6    +401.5    registered change    19,621  2,074
                encoders                                     (``d_f``) to ``pt``
b73186f Compact entry-by-entry writes    +678.8    +569.6    visited function     18,338  2,121
                                                             (``vis_f``) through
                                                             the deficit read and
                                                             the quantum add to
                                                             ``deficit`` and
                                                             ``pq_d1``
b73186f Dual    entry-by-entry writes    +300.7    +168.2    charge's function    214,523 19,639
                (flattened)                                  (``chg_f``) through
                                                             the deficit read and
                                                             subtract to
                                                             ``deficit``
======= ======= ======================== ========= ========= ==================== ======= ======

The Compact rows of 8b4b8da and b73186f are ``nice -n 10 make synth SYN_CFG=compact
SYN_UNIT=txsched SYN_THREADS=2`` (8b4b8da: 21,094 cells after buffering, area 2,468.1 um2,
no macro; b73186f: 19,712 cells after buffering, area 2,331.1 um2 as synthesized, no macro;
in its netlist the visited-function register and the current function are one flop, both
loaded with the visit). The Dual run on 8b4b8da (``nice -n 10 make synth SYN_CFG=dual
SYN_UNIT=txsched SYN_THREADS=2``) was stopped in the flow's cell mapping before it
finished, on a host loaded far beyond its processors. The Dual row of b73186f is ``nice -n
10 make synth SYN_CFG=dual SYN_UNIT=txsched SYN_THREADS=2``, the flow's flattened mapping
(230,561 cells after buffering, 14 ``fakeregfile_128x64`` macros, area 29,338.9 um2, 1 hour
43 minutes of wall clock on the shared host, 30 minutes of processor time in Yosys): it
meets the 2.0 ns clock with 168.2 ps after fanout buffering, past the 100 ps margin; its
worst paths are the token-bucket and DWRR charge update (the charge's 64:1 deficit read and
the saturating subtract), not the queue search. The f08601f Compact row (the checkers are
not synthesized): area 1,983.7 um2, no macro, worst paths the per-function work-count
update: a registered change's function compared with every function, the sum of up to four
changes and the write of ``pk`` and ``pt`` (about 1.4 ns as synthesized, 1.6 ns after
buffering); the f08601f Dual run did not finish ("Per-queue tables in RAM").

(h): ``SYN_FLOW_ARGS="SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 ABC_AREA=1"``: the
flow's cell mapping module by module with its single-pass mapping script (``abc_area``:
choice computation, delay-driven mapping with area recovery, gate sizing against the
2.0 ns clock) in place of the five-pass script, which did not finish on the large-send
module in 21 minutes on the shared host. The clock and the delays are those of every run.
The report script's cell section does not read the hierarchical netlist (``Error 2204``, so
the target reports the unit as failed); cells, flops, macros and area of these rows are from
the flow's ``synth_stat.txt``.

The (h) runs with ``make synth-units SYN_CFG=<compact|dual> SYN_THREADS=2
SYN_UNITS=txsched`` (Dual with the (h) arguments): Compact on commit 3108582 2,247.8 um2,
no macro (8 queues: the RAM wrappers are flops). Dual on commit d0c2e57 30,558 um2 with 10
``fakeregfile_128x64`` macros (2,751.9 um2): large-send module 73,633 cells, function
selection 60,382, queue search 55,249, registers 26,548, count RAMs' logic 10,872, table
1,191. Dual on commit 3108582 (the one-hot claims) 30,499.9 um2 with the same 10 macros.
Its worst paths all end in stage A's search record: as synthesized from the function table
input (``fm_all_func_cfg``, enable and reset flags, 20 % of the period as input delay:
446 ps) through the candidate flags, the DWRR decision (64-way priority encoders,
``sel_func`` at 1,211 ps) and the range and round-robin start of the selected function
(64:1 multiplexers of ``rg_base``, ``rg_end`` and ``last_q``, the start compare: about 960
ps) to ``a_s``; after buffering from the credit count (``ctx_cnt``, through every
function's work sum) the same way; it misses the 2.0 ns clock by 221 ps after buffering.
The registered function table flags and the range stage (commit 31beff0 on) take the
decided function's range multiplexers out of the decision's cycle.

Commit 31beff0 (the decision and range stage split with the function table's flags
registered, and the large-send flag ring): Compact, ``make synth SYN_CFG=compact
SYN_UNIT=txsched``, +650.5 ps as synthesized and +514.9 ps after buffering (TNS 0), 20,550
cells (22,161 buffered), 2,083 flops, area 2,585.5 um2, no macro; its worst paths are the
per-function work-count update (a registered change's function to ``pt``). Dual, ``nice -n
10 make synth SYN_CFG=dual SYN_UNIT=txsched SYN_THREADS=2`` (the flattened mapping of the
stock flow): +172.1 ps as synthesized (TNS 0), -21.4 ps after buffering (TNS -105.4 ps),
218,379 cells (234,802 buffered), 19,651 flops, 14 ``fakeregfile_128x64`` macros, area
30,122.9 um2 (macros 3,852.6 um2), in 1 hour 27 minutes wall clock with a Yosys peak of 1.3
GB (the host shared with other builds and a layout run, load average 13 to 30 on 8 cores:
the cell mapping had about a third of a processor). The decision's path is not among the
worst paths; the five worst after buffering (-21.4 to -21.0 ps) are stage A alone: the
search record's start (``a_s``) through the decode of the start and edge words, the 32:1
word reads of the grantable bitmap and their masks, the candidate flags and the word
priority encoders, then the compare of the chosen word with the start and end words that
gives its bit range (``a_lo``, ``a_hi``) into ``b_lo`` and ``b_hi``: 21.4 ps short of the
period, 121.4 ps short of the 100 ps margin. Commit 8b4b8da takes the bit range off the
encoders' output (the third step above). Yosys's generic synthesis of commit 31beff0
(``synth -noabc`` of ``ebt_txsched``, Dual, with the RAM wrappers of the ASAP7 mapping,
flattened, before cell mapping) gives 192,608 cells, 115,469 of them 2:1 multiplexers, and
19,571 flops (commit 3108582: 192,038, 113,539 and 19,137): about the same multiplexer
count, and the flow's mapping finished on 31beff0 (why was not examined). By structure (an
estimate from the RTL of 31beff0, not a measurement): the function module's 64:1 reads of
tokens, deficits and settings (about 380 bits, 24,000 multiplexers) and their write ports
(7,000), the work-count update's four write ports over ``pk`` and ``pt`` with their 64:1
reads (16,000), the single-bit reads of the per-queue bitmaps at the events' queues (about
14 reads, 14,000) and their write ports (about 15, 15,000), stage A's and B's word reads of
the grantable bitmap (10,000) and the register target (about 10,000). The entry-by-entry
writes (commit b73186f) merge the availability's and the configuration's work-count
sources and take the deficit flags' refresh values from registers; not done: the TXS
settings in a RAM read by the refill walk (weights in flops), and each event's queue state
read once as a registered word rather than bit by bit.

Size of the flattened netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Dual unit is the slowest of all units in the flow's flattened cell mapping (its abc
script maps the whole unit as one network), and its size is set by multiplexers. Measured
with Yosys's generic synthesis of ``ebt_txsched`` (Dual, the RAM wrappers of the ASAP7
mapping as in ``syn/config.mk``, the read options of the flow's slang front end, ``synth
-flatten -noabc``, before cell mapping; multiplexers counted by the source file of each
cell, the bitmaps' word reads carry none), on commit 8b4b8da (indexed writes) and commit
b73186f (entry-by-entry writes):

============================ ============ ============
count                        8b4b8da      b73186f
============================ ============ ============
cells                        189,866      151,264
2:1 multiplexers             113,532      74,320
flops                        19,584       19,627
multiplexers, function       33,884       20,748
multiplexers, large sends    44,514       23,910
multiplexers, queue search   11,829       9,139
multiplexers, count RAMs     5,198        3,150
multiplexers, word reads     10,564       10,564
============================ ============ ============

With indexed writes, a write ``a[i] <= v`` of an array of flops becomes a decode, a bit merge
and a hold multiplexer per bit and per writing event (on 8b4b8da the work counts' four
sources alone take 22,920 multiplexers with their reads, the token and deficit writes
13,312, the six bitmaps' writes about 19,000). With the writes entry by entry the hold
multiplexer becomes the flop's enable and an entry has one multiplexer per event after the
first (flops: the two registered deficits of the flag refreshes, less the work counts'
fourth change register, 43 more in all). What remains by structure on b73186f: the ten word
reads of the 1,024-bit bitmaps (stage A four of the grantable bitmap, stage B two each of
the grantable, ``seg_active`` and ``head_tso`` bitmaps: 10,230), the function module's
64:1 reads of tokens, deficits, rates, bursts and quanta (about 17,000), the single-bit
reads of the per-queue bitmaps at the events' queues (13 reads, 13,300), the work counts
(reads 2,835 each of ``pk`` and ``pt``, writes 3,840) and the register target's reads
(4,095). Not done: the TXS settings in a RAM read by the refill walk, and the events'
bitmap reads as one registered word per event.

Per-queue tables in RAM
~~~~~~~~~~~~~~~~~~~~~~~

With the per-queue count, function and epoch tables in flops (commit f08601f), the Dual unit
alone does not finish the flow's final cell mapping (abc): it was stopped after about 1 hour
55 minutes, and in a run with ``SYNTH_HIERARCHICAL=1`` (cell mapping module by module) the
large-send module alone had taken 21 minutes (8.5 minutes of processor time on the shared
host) without finishing when stopped. Yosys's generic synthesis of that commit (``synth
-flatten -noabc`` of ``ebt_txsched``, Dual, the RAM wrappers of the ASAP7 mapping, before
cell mapping) gives 270,580 cells, 172,115 of them 2:1 multiplexers, and 33,152 flops: the
three tables have six combinational read ports each over 1,024 entries (about 92,000
multiplexers) and three write ports each. The design keeps them in RAMs ("Per-queue and
per-function state"): the same generic synthesis of commit 3108582 gives 192,038 cells
(113,539 multiplexers), 19,137 flops and 10 ``fakeregfile_128x64`` macros. What remains in
flops per queue is the six bitmaps (enabled, eligible, count not zero, ``head_tso``,
``seg_active``, ``hold``; 6,144 bits), read as single bits at the queue of an event
(availability, configuration, charge, re-set, count update) and as a whole by the grantable
bitmap and stage A.

The Dual paths to watch are those Compact does not have: stage B's bit search driving the
grant port's RAM addresses (count and table copies) and the grant fan-out (``elig``,
``hold``, ``last_q``), the 1,024:1 single-bit reads of the bitmaps behind the registered
availability, configuration and charge, and the 64-function selection into stage A.

Flops, Dual, one instance: per-queue bitmaps 6,144; per-function state 11,472 (settings
4,176, tokens and deficits 3,328, work counts 1,920, range copies 1,408, last queue 640);
jobs in flight 352; the count and table write and forward registers about 220; pipeline
registers the rest. The TXS settings (4,160 bits) are read by the refill walk and by three
DWRR flag refreshes and could be a RAM read by the walk with the weights kept in flops (not
done).

Verification
------------

Unit tests ``dv/unit/txsched`` (Dual, Port 1) and ``dv/unit/txsched_compact`` (Compact,
Port 0), one testbench ``tb_txsched.sv``. On commit 376e508 (the stop's acknowledgement)
seeds 1 to 6 pass on both. On commit 37e5d9f seeds 1 to 10 pass on both
(``make build/unit/txsched/result`` and ``build/unit/txsched_compact/result``, then the
binaries with ``+seed=2`` to ``+seed=10``; on the loaded host 68 to 107 s a run on Dual, 4
to 7 s on Compact); seeds 1-20 pass on both on commit 952dc77. The
models are written from the specification (:doc:`interfaces`, "Transmit path" and "Large
sends (TSO)"):

* a dfetch model announces packets, each with its large-send flag (a per-queue share of the
  packets are large sends);
* a txdma model accepts jobs (70-90 % ready) and sends exactly one charge per job in job
  order 4-35 cycles later: a plain packet its bytes; a probe of a packet that is not a large
  send, of a refused send (``tso_bad``) or of a one-segment send ``hold`` and ``ctx_rel``; a
  probe of a longer send its first segment with ``hold`` and ``seg_more`` (a context is then
  busy); each continuation its segment with ``hold`` and ``seg_more``, the last one with
  ``hold`` and ``ctx_rel``; a stale job (its queue disabled or scrubbed since the grant, or
  a continuation whose context is gone) zero bytes, ``hold`` for a probe or continuation,
  ``ctx_rel`` for a probe. A disable or scrub of a queue whose send holds a context frees it
  with a ``txdma_txsched_ctx_free`` pulse 1-8 cycles later; a stop frees nothing and keeps
  the epoch, so the stopped queue's send goes on;
* a txoff model sends charged jobs in order at line rate (25 bytes per cycle Dual, 6
  Compact) and returns one credit per job;
* a qm model pushes configurations at most one per 8 cycles and, as qm's drain engine,
  waits for the acknowledgement of a disable or stop before its next disable or stop
  (the bulk disables between phases excepted). Every ``QOP_DISABLE`` and ``QOP_STOP`` of a
  queue of this port waits for one acknowledgement. An acknowledgement of a queue with none
  waiting, one while a job of the queue is in flight (the txdma model's jobs not yet
  charged and txoff's not yet credited) or, for a stop, one while its send is in progress
  (a send holding a context, or a probe or continuation of it not yet charged) fails the
  test; so does an acknowledgement missing 8 cycles after its queue became idle, the push
  applied and the job port empty. A scrub of the waiting queue ends qm's wait: its
  acknowledgement may then still come, until two cycles after the next disable or stop,
  which replaces it; in the bulk disables a newer push may replace one too.

Checks on every job: the queue is enabled on this port, function and epoch are the
queue's, seq is consecutive, the queue had an announced packet (continuations excepted),
jobs in flight never exceed ``tx_jobs_port``; a probe never leaves more probes outstanding
than ``Cfg.tso_ctx`` (probes accepted minus credits the model returned); a continuation only
for a queue whose send is in progress; no packet of a queue while its send is in progress
(every segment of a send before the queue's next packet); a large send never granted as a
plain packet. Scenarios:

* registers: reset values, write and read back, another function unchanged, unimplemented
  offset and the other port's window read zero;
* DWRR: four functions with weights 1:2:3:4 (1,024-byte quanta) and different packet sizes
  (64-256 to 1,000-1,518 bytes), one queue per function on the other port; byte shares within
  7 % of the weights, the line never idle;
* rate limit: a function limited to a fifth of the line next to an unlimited one: measured
  rate within 10 % of ``TXS_RATE / TXS_PERIOD`` (Dual 5.04 of 5.00 bytes per cycle; Compact,
  over a longer window, 1.17 of 1.20);
* drain: a queue disabled with jobs in flight: the acknowledgement comes only after their
  credits returned, and no job of the queue follows;
* stop and function off: a queue of plain packets stopped with jobs of it in flight gets no
  packet or probe once the jobs granted before the stop have left, is acknowledged after
  their credits returned, and is disabled before it is enabled again; a function disabled
  in the function table gets no job until it is enabled again, then it is scheduled;
* stop during a send (directed): the stop lands between two segments, while the probe waits
  for its charge (which then comes with ``seg_more``), while a continuation waits for its
  charge, and mid-send with a scrub (a function-level reset) before the send ends:
  continuations to the send's last segment, the stop acknowledged after that segment's
  credit (in the last case once the stale jobs have returned), no packet or probe of the
  stopped queue for 2,000 cycles while packets are cached, the other queue served, the
  disable acknowledged only with no job in flight, ``ctx_free`` only in the last case, no
  credit returned twice;
* stop acknowledgements (directed, ``tb_txsched_stop.svh``): a stop of an idle queue
  acknowledged at most 5 cycles after its push and in as many cycles as a disable of it
  (4 and 4 on both configurations); a stop of a queue with 1,400-byte packets in flight
  acknowledged after their last credit, within 8 cycles of it (3); a stop during a send
  with credits back at once and a charge latency of 60 cycles, between two segments and
  while its probe waits for its charge, so that the send is in progress for hundreds of
  cycles with no job of it in txoff (Dual seed 1: 512 and 580 cycles): acknowledged only
  after the send's last charge, within 8 cycles of it (5); a disable during a send with the
  function turned off between two segments (``seg_active`` set, no job of the queue in
  flight): acknowledged in as many cycles as the idle queue's disable (4); a stop of a queue
  with jobs in flight, then a scrub of it and a disable of the idle queue while the stop's
  acknowledgement is pending: the disable acknowledged once, in 4 cycles, the stop's
  acknowledgement replaced; on Dual a stop of a queue of the other port: no
  acknowledgement in 2,000 cycles;
* DWRR with large sends: the same four functions, every second queue sending large sends for
  half its packets (2 to 6 segments, one in ten refused): byte shares within the same 7 %
  (Dual seed 1: 0.0997, 0.2004, 0.3010, 0.3990), the line never idle;
* random mix: 16 rounds in which a queue (one with a send in progress when there is one,
  mostly while one of its jobs waits for its charge) is disabled, stopped (in a quarter of
  the rounds: acknowledged once the send ended, then disabled at a random time), stopped
  and scrubbed at a random time after the stop (a quarter: before or after the stop's
  acknowledgement; every stop must be acknowledged) or scrubbed, and enabled again, with
  random charge latency, segment counts (2 to 13) and refusals; stale
  jobs and ``ctx_free`` pulses occur on every seed; then twice a function-level reset of a
  function with a send in progress (``flr_active``: no job of the function from then on,
  its queues scrubbed, txdma frees the context, the queues enabled again once the reset is
  over); afterwards every credit is back in the model's count;
* every context in use: ``Cfg.tso_ctx + 2`` queues with long sends (60 segments Dual, 24
  Compact) beside plain queues of the same and of another function: all ``Cfg.tso_ctx``
  contexts are taken (so none was lost in the random mix) and never more, plain packets of
  both functions keep being granted while every context is held (Dual seed 1: 10 and 208 jobs
  in 20,000 cycles, Compact 23 and 57 in 10,930; the sending function's turns go mostly to
  its continuations, round robin by job among its queues), and every
  send completes once contexts free up;
* small packets beside sends: one queue kept backlogged, first with 64-byte packets only,
  then with one packet in eight a large send of 4 segments (charge latency 40 to 47
  cycles): the mean spacing of two back-to-back small packets of the queue (both plain
  jobs) must stay within 5 % (plus half a cycle) of the spacing without sends, and the model
  rejects a probe of a packet that is not a large send (Dual and Compact seed 1: 4.00 cycles
  in both phases, 87 and 83 sends);
* round robin and rate: one function with 256 queues (8 on Compact), every queue backlogged:
  every grant is the next queue of the range, and one grant per cycle (1.00 measured on
  both).
* announcement at a grant (``dv/unit/txsched/tb_txsched_races.svh``, as the next two): one
  function with several queues in one bitmap word (4 on Compact, 8 on Dual), each kept at one
  to three cached packets by one announcement per cycle to a random queue, credits back at
  once, the job port always ready: announcements often reach a queue in the cycles of its
  own grant. "Queue search" says the two searches behind a grant cannot grant its queue
  again, so two jobs of one queue are at least three cycles apart; every job is checked for
  it. The run fails unless at least 200 announcements arrived 1 to 4 cycles before their
  queue's job (the grant's cycles);
* announcement at an enable: one queue enabled alternately by two functions (its range moved
  while it is disabled, the other function left on with an empty range), its first packet
  announced so that it is accepted in the first cycle the availability channel is ready
  after the enable's configuration read cycle (every fourth time one to three cycles later).
  By the page's latencies (a configuration applied two cycles after the push, an
  availability applied the cycle after it is accepted) the packet counts for the function
  the queue was just enabled with, which has no other work: it must be granted within 300
  cycles. The run fails unless at least 30 of the 48 announcements were accepted in that
  first cycle (the cycle after the channel's not-ready cycle that follows the push).

Planted faults (each on a copy, Dual unless noted): a continuation taking a packet count
("granted more packets than cached"), ``seg_active`` not cleared by a configuration push (a
continuation after the re-enable), no hold at a probe or continuation grant (caught by the
checker's work-count range), probes never marked (a large send granted as a packet), the
``ctx_free`` pulse ignored (Compact: credits leak and the sends never drain) each fail the
test. The credit check is in the grantable bitmap, with the checker's probe-credit
assertion behind it; on commit 557b405, whose stage B also had a credit guard at grant,
removing both the guard and the bitmap's credit term failed the test.

Drain acknowledgement checks (``ebt_txsched_chk``, bound in the unit tests and at the top
level), against a reference of the ``QOP_DISABLE`` and ``QOP_STOP`` pushes of this port's
TX queues and a shadow of the jobs in flight (grant to credit): an acknowledgement is only
for such a push not yet acknowledged (``a_qack_armed``: the latest push from the fourth
cycle after it, the one it replaced until the second), never while a job of its queue was
in flight in the cycle before (``a_qack_idle``), for a stop never while the queue's
``seg_active`` or ``hold`` was set in either of the two cycles before (``a_qack_send``),
and it leaves in the cycle after the first cycle, from the third after the push, in which
no job of the queue is in flight and, for a stop, the queue had no send in progress in the
cycle before (``a_qack_prompt``). For a disable that is the rule of the unit before stops
were acknowledged, so every disable of every run checks that its timing is unchanged.
Planted faults (each on a copy, Dual seed 1, run with the checkers bound and again
without them): a stop acknowledged on its jobs in flight alone (the send condition
removed) fails ``a_qack_send`` in the random mix, and without the checkers the test (a
stop acknowledged with its send in progress); ``QOP_STOP`` not arming fails
``a_qack_prompt`` in "stop and function off"; ``hold`` left out of the send bitmap fails
the test in "stop acknowledgements" (the stop acknowledged while the probe, its credit
back, waits for its charge), with or without the checkers (which read the same bitmap); the
send condition applied to disables too fails ``a_qack_prompt`` in "stop acknowledgements"
(the disable between two segments acknowledged a cycle late), and without the checkers the
test (5 cycles against the idle queue's 4); the arming cycle not excluded fails
``a_qack_armed`` there (the replacing disable acknowledged twice), and without the
checkers the test (an acknowledgement with nothing waiting for it).

Planted faults of the scheduler without large sends (commit 3e03b9f): the drain
acknowledgement ignoring jobs in flight, a credit off by one and a visit granted without the
deficit check each fail the test. Two pass it: dropping the count check at grant (the
bitmap implies a non-zero count) and holding a granted queue's bit against availability
events for one cycle instead of two (the test's availability events never arrive in the
first cycle after a grant); "Races" below covers both.

Top level on commit dc6317c (the scheduler's large sends without txdma's side of the
rules; ``dv/tests/run_test.sh``): tx_basic on Dual and Compact (seed 1) and perf_tx on Dual
(seed 1: 99.96 % and 99.94 % of 100 Gb/s on the two ports) and Compact (seed 1: 100.00 %
of 25 Gb/s) pass. A large send at the top level needs txdma's side of the rules (charges
with ``hold``, ``seg_more`` and ``ctx_rel``, the context-free pulse): a probe charged
without ``hold`` leaves its queue held; there tx_tso and flr (Dual seed 1) fail (the send
completes with status TOO_LONG).

On commit e965611 (the first four timing steps of "Timing and size"): unit tests seeds 1-4
pass on both configurations (Dual seed 1: 1.00 grants per cycle with 256 queues, rate 5.09
of 5.00 bytes per cycle, 11 and 209 plain jobs while every context is held; Compact seed
1: 1.00 grants per cycle with 8 queues, rate 1.18 of 1.20); tx_basic on Dual and Compact
(seed 1, 153 frames rechecked each) and perf_tx on Dual (seed 1: 99.90 % and 99.85 % of
100 Gb/s) pass.

The host model cuts a packet into buffers of at least one byte each: a zero-length
descriptor is ``QERR_BAD_DESC`` by the specification and stops the queue, and a test then
waits for ring space for ever (a cut that clamps cut points to the packet's end gives an
empty buffer for about 0.5 % of multi-buffer packets of 42 to 200 bytes; tx_basic seed 2
on Dual, ``+pkts=300``, met one on commit e965611).

Checks against faults that leave a queue or a function without grants
(``ebt_txsched_lsend_chk``, ``ebt_txsched_chk``, bound in the unit tests and at the top
level):

* a shadow packet count per queue (announcements minus packet grants, cleared by a
  configuration) against the count array's zero flags, and the eligibility bit set for every
  enabled queue with packets except in the two cycles after its grant (a bit cleared and
  never set again leaves a queue that is never granted);
* when no work-count change is in flight, each function's ``pk`` and ``pt`` equal the sum of
  its queues' shares from the shadow counts and the queues' large-send state (a lost or
  doubled change is a count that drifts from the queues' real packets), and, with no search
  in flight, a function with a grantable queue is selectable;
* bounded wait: while a function that is on, within its rate and with unclaimed work can be
  selected (a credit and job FIFO room free), a grant follows within 16,384 cycles.

The unit tests run from a random initial state of every flop (as the top-level runs do).
On commit f08601f (the checks and the host model's cuts): both unit tests (``make
test-unit``, seed 1), tx_basic on Dual seed 1 (153 frames rechecked) and seeds 2 to 6 with
``+pkts=300`` (303 frames rechecked each, no assertion) and tx_basic on Compact seeds 1-3
(153 frames each) pass; tx_rate, tx_tso_rand, perf_tx and flr_random were not run on that
commit. Planted faults there (Dual, seed 1, each on a copy): an availability's work-count
change dropped when it meets a grant's change of the same function fails the test at cycle
430 (the work-share check: function 0 counted 46 packets, its queues held 79); the re-set
after a grant without the availability that arrives in its cycle passes it (the test's
availability events never arrive in that cycle), so there the eligibility check is
exercised only by the top-level runs; "announcement meets grant" (below) catches it.

Planted faults against tx_tso_wait (Compact, seed 1, each on a copy, on commit e402092,
before the count and table RAMs): the current function
kept while it is a candidate whatever its deficit (the DWRR deficit check of the stay
decision removed) fails the test (the first small packet under the sends is not at the MAC
100,000 cycles after its doorbell); a copy of the test with function A's ``TXS_WEIGHT`` at
65,535 bytes, outside the bound's equal weights, fails it with a longest wait of 12,038
cycles, 48.92 segment times (mean 23.85).
The scenario "announcement meets grant": one function with two queues kept at one or two
cached packets
by announcements at random moments, credits back at once, so that an announcement is often
applied in the count-update cycle of its queue's grant with one packet cached before it
(Compact seed 1: 5,062 jobs in 20,000 cycles; Dual seed 1: 5,065). The lsend checker
also compares every count read from the RAMs (availability, configuration, count update,
charge) with the shadow count, and every function read from the table, and the charge's
function at the end of a hold, with a shadow function per queue set by its enable, and the
one-hot claims with the stages' functions. On commit 3108582 (the count and table RAMs, the
one-hot claims): both unit tests (``make build/unit/txsched/result
build/unit/txsched_compact/result``, then the binaries with ``+seed=2`` to ``+seed=10``),
seeds 1-10 pass on both. Planted faults there (each on a copy, Compact seeds 1-3): the
forward of the announcement words or of the grant words removed fails (``a_cnt_avail``);
stage B granting in a configuration's read cycle fails (``a_d_port``); the grant's
count-not-zero update without the announcement of its queue in the same cycle passes every
seed without this scenario (Dual seeds 1-3 too) and fails with it (``a_count_shadow``); the
re-set after a grant without the announcement of its cycle fails (``a_elig_kept``). The
table's forward to port S removed passes these scenarios (no announcement comes in the
cycle after an enable's table write; dfetch announces a queue only after fetching for it);
"announcement at an enable" catches it ("Races" below).

Top level (``dv/tests/run_test.sh``, seed 1), on commit d0c2e57 (the count and table RAMs,
before the one-hot claims): Compact tx_basic (153 frames rechecked), tx_tso,
tx_tso_rand, tx_rate (port 0 shares 0.1416, 0.2852, 0.5732 for 1/7, 2/7, 4/7; limited
function 0.9982 of 1.0000 bytes per cycle), perf_tx (100.00 % of 25 Gb/s) and flr pass;
Dual tx_basic (153 frames rechecked), tx_tso, tx_tso_rand (2,093 frames and 70 large sends
rechecked), perf_tx (100.00 % and 100.04 % of 100 Gb/s on the two ports), tx_rate (port 0
shares 0.1428, 0.2861, 0.5710; limited functions within 0.34 %), flr and flr_random pass.
On commit 3108582: Compact tx_basic (153 frames), tx_tso, tx_tso_rand (1,045 frames and 42
large sends rechecked), perf_tx (100.00 %) and tx_rate (the same shares) pass; Dual was
not run on it (its testbench build took about 30 minutes on the shared host).

Large-send kind per packet and the decision split: the lsend checker keeps
a shadow flag per announced packet (by announcement number) and asserts that every packet
grant is a probe exactly when its packet was announced as a large send (``a_grant_large``)
and that ``head_tso`` of every enabled queue with packets is the flag of its oldest one
(``a_head_flag``); the claim of the range stage is checked as the others' (``a_claim_s2``),
and the top checker asserts that a decision selects only a function whose registered
enable and reset flags allowed it in the cycle before (``a_sel_on``). On commit 31beff0
both unit tests (``make build/unit/txsched/result build/unit/txsched_compact/result``, seed
1, then the binaries with ``+seed=2`` to ``+seed=8``) pass, one grant per cycle with 256
queues (Dual) and 8 (Compact). Planted fault (Compact, seed 1, on a copy): the head flag
kept set once a large send was at the head (``head_tso`` ored with its old value at a
packet grant, so a queue's later packets are probes) fails ``a_head_flag``; the mutation
row drawn on ``seg_map``, planted on ``head_tso``, fails ``a_cont_active``.

Top level on commit 31beff0 (``dv/tests/run_test.sh``, seed 1 unless noted; the Dual runs
without the checker's ``a_range_stage``): Compact tx_basic (153 frames
rechecked), tx_tso, tx_tso_rand (957 frames and 41 large sends rechecked), tx_drops,
tx_rate (port 0 shares 0.1425, 0.2858, 0.5717 for 1/7, 2/7, 4/7; limited function 0.9982 of
1.0000 bytes per cycle), tx_tso_wait (longest wait 1,706 cycles, 6.93 segment times, mean
5.71; the sends 99.81 % of the line), perf_tx (100.00 % of 25 Gb/s), flr, flr_random and
flr_stall pass; Dual tx_basic (seed 1, 153 frames; seed 2 with ``+pkts=300``, 303 frames),
tx_tso, tx_tso_rand (2,044 frames and 65 large sends), tx_drops, perf_tso (first beat 1,101
cycles after the doorbell, 45 segments at 100.10 % of 100 Gb/s), tx_rate (port 0
shares 0.1428, 0.2856, 0.5716; limited functions within 0.66 %), tx_tso_wait (longest wait
1,531 cycles, 24.89 segment times, mean 23.35; 99.91 % of the line) and perf_tx (100.00 %
and 100.01 % of 100 Gb/s) pass.

Races. Three faults that the scenarios above do not show, each planted on a copy of the
tree, the unit tests built and run there with the Makefile's rules (the one-cycle hold read
both ways):

* the grant-time credit guard and the count check at grant removed. The design has
  neither: every grant condition is in the grantable bitmap that stage B searches, so the
  faults are the design itself. Whether a race could need them (a credit taken, or the queue
  disabled or stopped, in the grant's cycle): the bitmap is computed in the grant's cycle
  from the credit count after the previous cycle's probe, a configuration of the queue in
  that cycle cancels the grant, and the count only falls in stage C. No input sequence tells
  the two apart: SymbiYosys proves on ``ebt_txsched_queue`` in the Compact configuration
  (``dv/formal/txsched_guard``, PDR, unbounded, every input free, reset low in the first
  cycle; ``make formal FORMAL_RUNS=txsched_guard:``, 3 assertions proved in about 15 s)
  that at every grant a probe finds a context credit and a packet grant a non-zero count,
  so a guard written with either condition never refuses a grant. The same run fails, as it
  must, on copies with the credit term, or the count and eligibility terms, taken out of
  the bitmap. An eqy comparison of the RTL with each guard written back does not close (its
  partitions cut at stage B's named nets and candidate registers, so a partition sees the
  grant without the bitmap it comes from). Dual is not proved (the same
  logic per queue bit, 1,024 queues);
* the availability's hold against a granted queue's bit kept for one of its two cycles.
  Kept for the first cycle only (the second dropped): equivalent, since the re-set of the
  second cycle already folds that cycle's availability into the bit; proved by the same
  run (an availability counted in its queue's re-set cycle finds the re-set writing one).
  Kept for the second cycle only (the first dropped):
  an announcement in the grant's count-update cycle sets the bit a cycle early and the
  search behind the grant grants the queue again; "announcement at a grant" catches it on
  Compact seed 1 (1,552 jobs one or two cycles after their queue's previous one) and on Dual
  seed 1 (1,061). It is a fault of the round-robin order, not of the rate: one grant per
  cycle is kept;
* the function and epoch table's forward to port S removed: an announcement accepted in the
  table's write cycle (the first ready cycle after the enable's read cycle) reads the
  queue's previous function. "announcement at an enable" catches it on Compact seed 1 and
  Dual seed 1: the lsend checker's ``a_func_avail`` fires first; with the checkers
  not bound (Compact), the test's own wait (the packet of the newly enabled function never
  granted).

On commit f99169a the design passes seeds 1 to 3 of both unit tests with these scenarios
(Compact seed 1: 15,910
jobs in the announcement-at-a-grant scenario, 9,706 announcements 1 to 4 cycles before
their queue's job, no job too soon; 36 of 48 enable announcements in the first ready cycle;
Dual seed 1: 18,939 jobs, 9,438 such announcements). The
scenarios time their stimulus from the unit's ports only. A hold of one cycle costs no
grant rate (with either fault the round-robin scenario still measures one grant per cycle);
the test checks the spacing of a queue's grants instead.

Not tested at unit level: search misses
from inconsistent queue ranges, token saturation limits, timing and area.
