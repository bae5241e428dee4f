Completion and interrupt engine (cmpl)
======================================

cmpl writes every TX and RX completion into its queue's completion ring in ring order with
the phase bit, combines completions into 64-byte lines, moderates interrupts per queue by
count and timer, and sends MSI writes only after the write responses of the completions they
report. It is also the register target ``cmpl`` (0x100-0x1FF: the 16 MSI vectors of each
function). Sources: ``rtl/cmpl`` (file list ``rtl/cmpl/cmpl.f``). Clock and reset ports are
``core_clk`` and ``core_rst_n``; every other port is named as in :doc:`interfaces`.

Modules
-------

==================== ========================================================================
module               function
==================== ========================================================================
ebt_cmpl             moderation tick, configuration hold, input arbitration, instances
ebt_cmpl_qstate      per-queue state pipeline p0-p3, state RAM, timer RAM and rotating scan
ebt_cmpl_wc          skid FIFO and its function tags, write-combining lines (w0), flush
                     selection (f0, f1)
ebt_cmpl_wr          burst issue, tags, burst queue, AW/W sequencer, responses, retire, errors
ebt_cmpl_msi         vector table and its clear walk, mask and pending, register requests,
                     interrupt engine
ebt_cmpl_drain       completion drain of one queue
ebt_cmpl_fscrub      function scrub of a function-level reset (waits for its work, vectors)
ebt_cmpl_pkg         state, operations, interrupt records, vector word
ebt_cmpl_chk,        concurrent assertions (AW/W/qerr handshakes, strobes, held push, credited
ebt_cmpl_sub_chk,    FIFOs, outstanding bound, per-function counts and scrubs, skid FIFO tags,
ebt_cmpl_fn_chk,     vector clear walk and reset values, no interrupt after a drain, the
ebt_cmpl_wc_chk,     drain's end, w0 evicts a line only while no line is leaving), bound in
                     ``ebt_cmpl_bind``
ebt_cmpl_fscrub_chk,
ebt_cmpl_msi_chk,
ebt_cmpl_drain_chk
==================== ========================================================================

Pipeline
--------

One operation per cycle enters the state pipeline, by priority: a held configuration push
(``qm_all_qcfg`` has no ready; it waits in a register for one cycle), a moderation timer
expiry, a drain request, a CQDB, then completion requests (round robin among the TX ports and
RX). An operation other than a configuration push enters only while the skid FIFO (8
entries) has room for every operation in p0-p3 that may reach it and itself, so p0-p3 never
stall. A configuration operation (``QOP_ENABLE``, ``QOP_SCRUB``) reads and writes only the
queue's state word and timer entry at p0 and p1 and ends at p1: it takes no skid FIFO slot
and is not counted, so the held push enters in the cycle after it arrived whatever the
state of the write path (once the RAMs are cleared after reset), even while w0 is stalled by
other functions' late write responses; the next push, ``QCFG_GAP`` cycles later, never finds
the register full. While the RAMs are being cleared (2 x ``num_txq`` cycles after reset) a
push waits in the register, and a second push in that time overwrites it (no test pushes
that early). The other pushes change nothing in cmpl and are taken from the register
without an operation. ``ebt_cmpl_chk`` asserts that a held push is taken in that cycle once
the clear has ended and that no push arrives while one is held; ``ebt_cmpl_sub_chk`` that a
configuration operation never leaves p1.

Completion requests. Each source's request is first decoded against ``flr_active`` of its
own function (one function-table lookup per source, in parallel). A request of a function in
reset is dead: it is taken (its ready high) in the cycle it is presented, whatever the
pipeline's room, the other operations and the arbiter's choice, and discarded; dead requests
of several sources are taken in the same cycle. Only live requests reach the round-robin
arbiter, which grants one of them when it can enter (room, no higher operation); a live
request that waits for room holds the arbiter's choice, but never a dead request of another
source. The arbiter stays fair among the live requests (the priority moves past the winner
only when its request is taken). A request whose function enters reset while it waits
becomes dead and is taken in that cycle, and the arbiter moves on to the next live one.

====== ======================================================================================
stage  work
====== ======================================================================================
p0     read the queue's state word (``ebt_ram_1r1w``, 2 x ``num_txq`` x 127 bits)
p1     modify and write back; the word is forwarded from the previous cycle's write when the
       same queue was written (the RAM returns the old word), so back-to-back completions of
       one queue need no bubble. A completion of the enable epoch takes the producer index,
       gets its phase (``!prod[cq_log2]``: 1 on the first pass, toggling at each wrap) and
       counts for moderation; other epochs and disabled queues are discarded.
p2     entry offset in the ring, low 20 bits of the line address
p3     upper bits of the 64-byte line address
wl     tag lookup: the skid FIFO's head key compared with every open line; the hit vector
       is registered with the operation into the w0 register
w0     combining (from the w0 register)
f0     pick one line to flush; read its four entry banks
f1     the line's entries to the burst queue; AW and W follow
====== ======================================================================================

State word: enable, enable epoch, function, ring base and log2, vector, moderation count and
timer, producer index, armed, completions since the last interrupt, timer running. Of the
configuration pushes only ``QOP_ENABLE`` (new ring, producer 0, phase 1, armed) and
``QOP_SCRUB`` (cleared) change it: cmpl keeps the enable epoch through a disable or stop, so
the queue's in-flight work still completes. The drain request closes the queue at p1
(section "Drain"). Both RAMs are cleared in the 2 x ``num_txq`` cycles after reset.

Latency: completion request to AW on an idle block is 10 cycles (measured; budget 12), one
of them the tag lookup wl.

Write combining
---------------

``Cfg.wc_lines`` lines (64 Dual, 4 Compact) keyed by queue: tag CAM and metadata in flops
(line address, entry mask, first index, function, age, forced-flush, attached interrupt,
predecessor), the entries in four 128-bit bank RAMs, one per slot of the line. A completion
joins its queue's open line when the line address matches, else opens a free line (the
matching line, if any, is closed and flushed first). A line leaves when:

- it is full (slot 3 written), which includes the ring end (rings are at least 16 entries and
  64-byte aligned, so a line never crosses the ring end);
- an interrupt fires on it, a drain asks for it, or a completion finds no free line (the
  lowest line not already leaving is forced out; the completion waits);
- the flush timer expires (two steps of 128 cycles: 128 to 256 cycles after the line opened);
- the write path is idle (burst queue empty and nothing entering it), so an idle block adds
  no latency.

Lookup stage and its hazard rule. The tag compare (the incoming key against the 64 line
tags on Dual) is done at wl, in the cycle the operation leaves the skid FIFO, and its hit
vector is registered; w0 uses only registered inputs for the hit. Between the compare in
cycle t and its use at w0 in t+1 the lines can change in two ways only, both handled without
a bubble:

- a line stops being live (flushed at f0, or closed by w0 when a completion opens the next
  line of its queue): the registered vector is masked with the current live bits at w0;
- the operation at w0 in cycle t opens a line (the only way a line opens): its key is
  compared with the key leaving the FIFO in t (one compare), and if equal and w0 opened a
  line, that line is added to the vector at t+1 (forwarding).

A line's tag changes only when it is opened, which needs it not valid, so a registered hit
is never a stale tag. An operation stalled at w0 (no free line, or an interrupt with no room
in its wait FIFO) keeps its corrected vector; nothing opens a line while w0 is stalled.
Consecutive completions of one queue therefore still take one cycle each at w0. The lookup
adds one cycle to the latency of every completion and interrupt; the skid FIFO credit is
unchanged (the w0 register only adds room).

Forced lines go first, then expired ones, then idle flushes. Lines of one queue leave in ring
order: a line opened while an older line of its queue is still waiting is held until that one
has left. A line is one burst from its first to its last entry: on Dual one 512-bit beat with
16-byte strobes per entry; on Compact one beat per entry (a partial line is a shorter burst).

Bandwidth: on Dual at 128-byte frames on both ports, 169 M completions/s are 0.34 per cycle;
the pipeline takes one per cycle (measured 1.000 with short write responses). Spread over 64
queues, each queue has a completion only every 190 cycles or so, about the flush timer, so
lines leave with one or two entries, and with interrupts forcing lines out often with one:
by Little's law one-entry bursts at 0.34 per cycle with about 210 cycles from AW to write
response need about 72 in flight. Dual keeps up to 128 completion and MSI writes outstanding
(``cmpl_wr_outst``, all 7 tag bits of cmpl's AXI IDs), 128 / 210 = 0.61 bursts per cycle
whatever the entries per line; the payload and completion beats of 128-byte frames (2 + 1
per frame without combining) then need about one W beat per cycle, and when the write channel
is busy the lines fill. A completion that finds no free line forces the lowest line not
already leaving out and waits, but forces none while another line is already leaving (full,
closed, forced, evicted or discarded): it takes that line's place. A stalled completion thus
forces one line out, not one per stalled cycle, and a saturated write path does not leave
every line with one entry. Measured (``dv/unit/cmpl``, "write rate" step: 20,000 completions
of 64 queues in random order offered at 0.335 to 0.339 per cycle, 200-cycle responses, no
interrupts firing and no payload writes; ``make build/unit/cmpl/result``, seeds 1 to 4):
accepted at the offered rate, 1 waiting at the end. The step does not reach a
saturated write path (that needs interrupt fires forcing lines out and payload beats on the
write channel): with 32 outstanding writes it gives 0.338 as well.

Measured at top level (perf_rx on Dual, seed 1: 100,000 UDP frames of 128 bytes on the wire at
the line rate of both ports, 0.338 frames a cycle, over 64 queues of 16 functions, vectors
masked, writes answered 200 cycles after their last W beat, the driver sweeping every 128
cycles and re-arming each queue that had completions; ``dv/tests/run_test.sh perf_rx 0 1``,
with ``+mod_count=C +mod_timer=T`` for the other two rows; the writes are counted by kind
while the frames are offered, 295,995 cycles; no MSI write, the vectors being masked):

=================  ======  ===========  ==========  ========  =========  =======
moderation         drops   completions  completion  entries   W beats a  verdict
                           a cycle      writes      a write   cycle
=================  ======  ===========  ==========  ========  =========  =======
count 32, timer 8  0       0.336        65,499      1.525     0.897      passes
count 4, no timer  49,772  0.161        12,201      3.920     0.367      fails
count 1, no timer  84,882  0.043        11,564      1.093     0.128      fails
=================  ======  ===========  ==========  ========  =========  =======

Every drop was at admission (STATS_FN_RX_DROPS), none in the port RX FIFOs. Two bounds:

- The write channel carries one beat a cycle. A 128-byte frame is two payload beats, so at its
  line rate 0.676 beats a cycle are payload and 0.324 are left for completion and MSI beats,
  0.96 a frame: with masked vectors the completion writes must carry at least 1.04 entries
  on average (1.525 at count 32, 0.897 beats a cycle in all, 0.676 of them payload); with an
  MSI for every frame (count 1, vectors unmasked) a frame needs four beats, at most 0.25 frames
  a cycle, 74% of the line. At counts 1 and 4 the channel carried 0.128 and 0.367 beats a
  cycle: it was not what held them.
- A line leaves only while the wait FIFO of interrupts attached to lines (8 entries) has
  room, and an entry stays until the write responses up to its burst are in, about 205 cycles
  (200 after the last W beat, plus issue and retirement): about 8 / 205 = 0.039 line writes a
  cycle while every line carries an interrupt. With count 1 or 4 and no timer a re-armed queue
  fires at its first or fourth completion and the fire forces its line out, so almost every
  line leaves with an interrupt: the 0.039 and 0.041 completion writes a cycle measured are
  that bound (11,564 and 12,201 in 295,995 cycles), the completions a cycle that rate times
  the entries a write (at most 4, so at most about 0.16 a cycle). By this bound line rate at
  128-byte frames needs on average at least about 8.7 completions per interrupt fire.

The requirements' figure fixes no moderation; of the settings run it is met at count 32 and
timer 8 ticks only. Other counts and timers, unmasked vectors at line rate and other seeds are
not run.

Compact has 4 outstanding writes: 4 x 4 / 200 cycles, about 40 M completions/s with full lines and 10 M with single
entries, the limit the architecture states for Compact; its unit test measures 0.805 per
cycle with 2-cycle responses (``make build/unit/cmpl_compact/result``, seeds 1 to 4). Compact's 4 lines combine well for up to
two busy queues; with more, lines are forced out early to make room.

Writes, tags, responses
-----------------------

At most one burst is issued per cycle (an MSI before a line). Each takes the next issue
sequence number (16 bits); its AXI tag is the sequence modulo ``Cfg.cmpl_wr_outst`` (128 on
Dual: the 7 tag bits of cmpl's AXI IDs, checked at elaboration; 4 on Compact), and no more
than that many are outstanding, so tags are unique. The tag table (function, queue, index,
MSI flag) and the response and orphan bitmaps hold one entry per tag in flops; the retire
logic reads one entry per cycle at the retire sequence and a write response writes one, so
no search over the table is made. Bursts retire in issue order once
their response is in; ``retire_seq`` is the first sequence without a response. A response
with SLVERR or DECERR reports ``cmpl_qm_qerr`` (``QERR_CMPL_WR``, index of the burst's first
entry) once per queue until the queue is enabled again, or, for an MSI, pulses
``cmpl_fm_msi_err_valid`` with the function. AxUSER's function (``func`` of the AW) is the
function that enabled the queue.

Interrupts
----------

Moderation per queue. A queue is armed when enabled. An armed queue fires when
``mod_count`` completions (0 means 1) have been placed since it was armed, or ``mod_timer``
ticks (256 cycles) after the first of them (0: no timer), whichever comes first; firing
disarms it. A CQDB with the arm bit re-arms a disarmed queue by the re-arm rule of
:doc:`host_interface`: with ``w = prod - cons`` (completions placed and not covered by the
consumer index), ``w >= max(mod_count, 1)`` fires at once (the interrupt still waits for the
write responses of those completions); ``0 < w`` below it sets the count to ``w`` and starts
the timer at the re-arm when ``mod_timer`` is not zero (the interrupt comes when the timer
expires or the count is reached, whichever is first; without a timer only the count fires
it); ``w = 0`` waits armed with the count at zero, so count and timer start from the next
completion. A CQDB without the arm bit, or to an armed queue, changes nothing.

Timers: a timer RAM entry per queue ``{running, start tick, limit}`` is written by p1; a scan
reads one entry per cycle and requests a timer expiry operation for an expired one (p1 checks
the state again, so a stale entry does nothing). Resolution: a sweep takes 2 x ``num_txq``
cycles (2,048 cycles = 8 ticks on Dual, 16 cycles on Compact); an interrupt by timer comes
between ``mod_timer - 1`` and ``mod_timer + 9`` ticks after the first completion on Dual.

MSI after the completions' write responses: a fire attaches the interrupt to the queue's open
line (which is forced out); when the line leaves, the interrupt waits with that burst's
sequence number. With no open line, the queue's completions are all in bursts already issued,
and the interrupt waits with the last issued sequence. Waiting interrupts are in two FIFOs (8
each); the head is eligible once ``retire_seq`` has passed its sequence, i.e. every burst up to
it has its response. The engine takes unmask sends first, then function events, then the two
FIFOs: a masked vector sets its pending bit; otherwise the vector's address and data are read
and the MSI is one beat with the 4-byte strobe at the address.

Vectors: address (bits [1:0] ignored) and data in a single-port RAM (``num_func`` x 16 x 94
bits), mask (reset 1) and pending in flops. After every reset (power-up or core reset) a
clear walk writes zero into every word of the RAM, one per cycle: ``num_func`` x 16 cycles
(1,024 on Dual, 64 on Compact), so MSI_ADDR_LO, MSI_ADDR_HI and MSI_DATA read their reset
value 0. During the walk ``regs_cmpl_req_ready`` is low (a register request waits, and the
register unit's answers behind it), the engine picks nothing and a vector scrub does not
start; the first request is answered 3 cycles after the walk (67 cycles after the reset's
release on Compact, measured). ``ebt_cmpl_msi_chk`` asserts the walk's length, that nothing
is taken or answered during it, and that a read of an address or data word not written since
reset or its function's scrub returns zero. Register requests are served one at a time and
take the RAM before the engine. Writing MSI_CTRL mask 0 on a pending vector clears pending and
sends it. Function events (``fm_cmpl_fn_msi``) follow the same mask rules and wait for
nothing.

Function-level reset
--------------------

While ``fm_all_func_cfg[f].flr_active`` is set, cmpl drops every piece of ``f``'s work
that has not reached AXI, wherever it waits, so that nothing of ``f`` waits for another
function's writes:

- a completion request of ``f`` is taken and discarded at the input, in the cycle it is
  presented (section "Pipeline": a dead request goes past the arbiter, so ``txoff`` and
  ``rxdma`` are never held back, even while another source's live request waits for room);
  a completion or interrupt of ``f`` that reaches w0 is dropped there;
- a combining line holding entries of ``f`` is discarded (one line per cycle, in parallel
  with the flush selection, without a burst, a tag or a sequence number), with the
  interrupt attached to it; a line's discard flag is registered from ``flr_active`` of its
  function, so a line is discarded at most ``wc_lines + 2`` cycles after ``flr_active``
  rises;
- an interrupt of ``f`` waiting in either wait FIFO for its write responses is marked dead
  (a flag per entry, registered from ``flr_active`` of its function, sticky): a dead entry
  at a FIFO's head is popped without waiting for ``retire_seq`` and without the engine, and
  a dead entry behind a live one is popped when it reaches the head, after the reset too,
  and never sent;
- an interrupt of ``f`` picked by the MSI engine (queue interrupt, function event, unmask)
  is dropped, neither written nor made pending; one already read from the vector RAM and
  offered to the write path is withdrawn;
- an operation of ``f`` between the state pipeline and w0 (p2, p3, the skid FIFO with the
  lookup at its head, the w0 register) carries a dead flag, set in any cycle in which
  ``flr_active`` of its function is set while it is there (p2 and p3 in
  ``ebt_cmpl_qstate``; beside the skid FIFO one function tag and one dead flag per slot,
  written and read with the FIFO's push and pop, each slot compared with ``flr_active`` of
  its own function every cycle; then the w0 register), and sticky: w0 drops a dead
  completion or interrupt even after the reset has ended. A completion placed before the
  reset (its state read before the queue's ``QOP_SCRUB``) and held there behind a stalled
  w0, by other functions' writes, for the whole reset is thus never written to the old
  ring. The function scrub does not wait for these stages: they may be held by other
  functions' writes (the skid FIFO is in order), and every operation of ``f`` in them at
  the scrub request has been there for at least the three cycles of ``flr_active`` that
  precede it (asserted in ``ebt_cmpl_fn_chk``), so it is already flagged. Queue scrubs
  (``QOP_SCRUB``) come only within their function's reset, so the same flags cover them.
  ``ebt_cmpl_fn_chk`` asserts that no operation of a function that was between p1 and w0
  when its scrub was answered places an entry or an interrupt at w0.

Bursts already given a tag (in the burst queue or on AXI) finish normally.

Outstanding bursts per function. The write path counts, per function, the bursts that hold a
tag and have no write response yet (``Cfg.cmpl_wr_outst`` at most: 8 bits on Dual, 3 on
Compact; flops): plus one when the burst enters the burst queue (line or MSI, the function
of the burst), minus one at its write response (the function recorded with its tag), so
the count does not depend on the in-order retire of other functions' bursts.
``ebt_cmpl_chk`` asserts that no count goes below zero or above ``cmpl_wr_outst`` and that
the counts add up to the bursts in the burst queue and on AXI.

Function scrub (``ebt_cmpl_fscrub``). A request ``fm_all_flr_scrub_valid`` with
``fm_all_flr_scrub_func`` (and the timeout flag ``fm_all_flr_scrub_tmo``) is taken in any
cycle into a pending bitmap; requests of different functions run at once:

1. a round-robin arbiter over the pending functions (registered grant) starts one vector
   step at a time: it waits until no line holds an entry of the function and the MSI engine
   holds no interrupt of it (both bounded: at most ``wc_lines + 2`` cycles after
   ``flr_active`` rose, and 3 cycles), then the MSI unit waits for its register side to be
   idle, sets the 16 mask bits, clears the 16 pending bits, and writes zero into the 16 RAM
   words (address and data) one per cycle, holding register requests and engine picks back
   for those cycles. A vector therefore returns to its reset state (masked, not pending,
   address and data zero);
2. the function then waits, concurrently with every other function, until its count of
   outstanding bursts is zero (one bit per function, registered), or not at all when the
   request carried the timeout flag;
3. a priority encoder over the functions that have finished (registered) pulses
   ``cmpl_fm_scrub_done`` with ``cmpl_fm_scrub_done_func``, one per cycle.

The scrub of ``f`` thus lasts its own bursts' write responses, plus at most ``NumFunc``
vector steps of ``wc_lines + 30`` cycles, plus ``NumFunc`` cycles; it never waits for a
burst of another function. A request of a function whose scrub is still pending is not made
(fm makes one per reset); ``ebt_cmpl_fscrub_chk`` asserts it, that no request is lost (every
request is answered once, for its function) and that the answer comes only after the
function's count reached zero or with the timeout flag.

``QOP_SCRUB`` of a queue clears its state word (disabled) and stops its timer, so later work
of the old epoch is discarded and the ring restarts at the next ``QOP_ENABLE``.

Drain
-----

``qm_cmpl_drain`` is taken into the state pipeline behind the queue's completions: it takes
priority over completion requests at the input, but qm sends it only after the queue's
acknowledgements, and those follow cmpl's take of each of the queue's completions (txoff
returns a job's credit, and rxdma counts a frame as retired, only once its completion
request has been taken), so no completion of the queue waits at the input when the drain
arrives, however long cmpl has had no room. At p1 it
closes the queue: its state word is written disabled, disarmed, with the count and the timer
cleared, and its timer entry stopped. A completion, a re-arm (CQDB) or a timer expiry of the
queue that enters after the drain finds the queue disabled: the completion is discarded
(the queue is drained; its ring restarts at the next ``QOP_ENABLE``) and nothing fires, by
count, re-arm or timer, whether the queue was disabled from its enabled or from its error
state (``QOP_STOP`` changes nothing in cmpl). Every interrupt fired before the drain is ahead
of it in the pipeline, so no interrupt of the queue follows the acknowledgement: it is sent
before it, or not at all. ``ebt_cmpl_drain_chk`` asserts that no interrupt of a queue fires
from its acknowledgement until its next enable.

At w0 the drain forces the queue's open line out; the engine then waits until no line holds
the queue, until every interrupt queued before that point has left the MSI engine, and until
every burst issued by then has its response, and pulses ``cmpl_qm_qack``. It waits for older
work of other queues too (bounded by the outstanding writes).

The interrupt wait notes the push counts of the two wait FIFOs (16 bits each) and ends when
each FIFO's pop count is at or past its note and the engine is idle. "At or past" is
``popped - noted`` modulo 2^16 in the lower half, per FIFO, latched once seen: the two FIFOs
are served independently (the engine takes the line-attached FIFO first), so one count may
run far past its note while the other has not reached its own, and the engine is busy in
most cycles under load; the end therefore needs neither equality nor both counts at their
notes in one cycle. At the note a count is 0 to 8 (the FIFO's depth) ahead of its pop
count, and a pop count grows by at most one per cycle, so the first cycle it is at or past
is the cycle it equals the note, and that is latched; the compare is decided while the
distance is between -8 and 0, unambiguous for any counter of more than 4 bits.
``ebt_cmpl_drain_chk`` asserts the distance bound and that the wait ends in the cycle after
as many entries as each FIFO held at the note have left it with the engine idle. The write
response wait compares sequences the same way (``retire_seq`` at or past the noted issue
sequence, with at most ``cmpl_wr_outst`` bursts outstanding).

Verification
------------

Unit tests ``dv/unit/cmpl`` (Dual) and ``dv/unit/cmpl_compact`` (Compact), testbench
``tb_cmpl``: an AXI memory model with random AW/W back-pressure, responses delayed at random
(0-150 cycles) and out of order, and error injection by address range; a model of the rings
and moderation written from the host programming model. Checked:

- every completion entry written is its queue's next one in ring order, at the right address
  with the request's entry and the expected phase across several wraps (rings of 16-64
  entries); stale-epoch requests are never written; bursts never cross 4 KB; tags unique;
  outstanding within ``cmpl_wr_outst``; no partial strobe inside an entry;
- W before AW: 300 completions with the model taking W beats before their AW (as an AXI4
  subordinate may; the axi unit itself takes W only after the AW grant), AWREADY 20% of
  cycles: every entry written once, in ring order, with its interrupts, and at least one W
  beat taken before its AW;
- combining with the write channel blocked for 200 cycles: 64 completions of four queues
  leave in at most 26 bursts on Dual (19 to 21 measured), 32 of two queues in at most 16 on
  Compact (9 to 12 measured);
- ordering monitor: at each MSI's AW, every completion of its queue up to the firing one has
  had its write response; count moderation on 70 queues, re-arm with nothing waiting and with
  completions waiting, CQDB without arm, timer moderation (not earlier than the timer, and
  sent), masked vector sets pending and sends on unmask, function events masked and unmasked;
- the re-arm rule case by case on one queue (count 4, timer 3 ticks; "at once" checked within
  300 cycles, the timer not earlier than its ticks): ``w`` above the count fires at once;
  ``0 < w`` below it starts the timer at the re-arm and fires at expiry; ``0 < w`` then the
  count reached by later completions before the timer; ``w = 0`` after unreported
  completions waits armed and counts from the next completion; an arm of an armed queue does
  nothing; without a timer ``0 < w`` below the count waits until the count is reached;
- an interrupt fire meeting the flush of its queue's line: on four queues, a re-arm with the
  count already waiting (fires at once) is issued from 12 cycles before to 12 cycles after a
  completion of the queue, which opens a line that the idle write path flushes in the next
  cycle; every fire must send its interrupt (within 300 cycles) after the responses of the
  completions it reports. On a copy with ``w0_attach`` taken from the unmasked hit (the
  flush of the hit line not masked for an interrupt at w0), interrupts are lost at offset
  -10 on Dual and 0 on Compact, seeds 1 to 3; the design passes seeds 1 to 3 on both;
- function-level reset of function 1: with ``flr_active`` its completion requests are taken
  and never written, its queue interrupt and function event not sent while other queues'
  completions are written; a ``QOP_SCRUB`` of its queue; the scrub pulse acknowledged once;
  all 16 vectors read address and data zero, mask set, pending clear (one of them pending at
  the reset);
  another function's vector unchanged; old-epoch work of the scrubbed queue discarded and the
  queue restarting at its next enable (interrupts by count and by re-arm);
- reset isolation: function 3's write responses held while function 2 resets, with an
  interrupt of function 2 waiting in the FIFO behind function 3's and lines of function 2
  that cannot be issued: function 2's scrub is answered within its bound (its own write
  responses, 150 cycles at most in the model, plus ``wc_lines + 30 + NumFunc + 20``) while
  function 3's responses are still held, its vectors read their reset state, and after the
  release none of its discarded completions is written and its vector is not made pending;
  then two scrubs at once, function 3 with its own bursts held and function 2 with none:
  function 2 is answered, function 3 not within 1,000 cycles, and then within the bound after
  the release; with the timeout flag function 3 is answered while its bursts are held, and
  their error responses after the reset are not reported; one answer per request, naming its
  function; an MSI of function 2 read from its vector and waiting for a tag (every tag held
  by function 3's bursts) when function 2's reset begins is never written, and the engine
  sends again after the release;
- two interrupts of one queue waiting at the same time: count 1, the first completion's write
  response held, a re-arm with nothing waiting, a second completion answered before the first;
  both interrupts are sent, back to back once the first response is in, and no third one;
- completion write error reported once with the queue and an index of the failing burst; MSI
  write error reported with the function;
- drain not acknowledged while completions are held, acknowledged after all their responses;
  the drained queue (closed) is enabled again for the later steps;
- idle latency (10 cycles), sustained acceptance (1.000 per cycle Dual), 169 M/s with
  200-cycle responses on Dual.
- reset race in flight (``dv/unit/cmpl/tb_cmpl_flr_race.svh``, as the next): 24 times a
  completion of function 1 (its count 1, so it fires) is accepted on an idle block and
  ``flr_active`` rises 0 to 2 cycles later, while the completion is in the state pipeline
  (it reaches w0 about five cycles after it is taken, AXI ten): it has not reached AXI, so it
  is never written and its interrupt never sent; then the queue and function scrubs, the
  function's vectors programmed again and the queue enabled again, and its next two
  completions written as usual. The step fails unless every time the completion was taken
  with nothing of the queue on AXI;
- reset race held: the write channel blocked, completions of function 0 (Dual: functions 0
  and 4 to 19, RX queues) fill the lines, the burst queue and the skid FIFO until one of
  them is no longer taken for 64 cycles; a completion request of function 1, alone on its
  source, is not taken either (64 cycles); when ``flr_active`` of function 1 rises it must
  be taken within 8 cycles with the pipeline still full ("taken and discarded at the input
  arbiter"), and it is never written; once the channel opens, every completion of function 0
  is written in ring order. Three times; the step fails unless all three requests were
  taken at the reset. One request per episode on the held source; a request of the
  function in reset on a second source while a live request of another function waits for
  room (taken at once, as dead requests go past the arbiter) is not a step of the test.

- drain closes its queue (``tb_cmpl_drain.svh``): with count 4 and timer 3 ticks and one
  completion written (the timer running), a disable and drain of an RX queue, of a TX queue
  and of a TX queue stopped by ``QOP_STOP`` first; no MSI of the queue within the timer's
  time plus a sweep after the acknowledgement. Count 1: a completion of the enable epoch
  reaching cmpl after the drain is neither written nor fires. Re-arm: four completions
  unreported, then after the drain a CQDB with arm and ``w`` at the count fires nothing.
  The queues restart at their next enable;
- drain past its note: interrupts noted by a drain in both wait FIFOs (a re-arm without a
  line, behind a held write response, and a line-attached one), a later line-attached
  interrupt of another queue due at the release in the same cycle as the noted one of the
  other FIFO while the engine is busy with a third: the engine takes the later one first,
  so the first FIFO's pop count passes its note before the other reaches its own; the drain
  must be acknowledged within 2,000 cycles of the release;
- reset race behind w0 (``tb_cmpl_flr_race.svh``): the write channel blocked until w0
  stalls (no free line), then a completion of function 1 taken and held in the skid FIFO
  behind it; function 1's queue scrub and function scrub are answered and ``flr_active``
  falls while w0 is still stalled; when the channel opens the completion must never be
  written (twice; the step fails unless both times it waited behind the stalled w0);
- vector reset (``tb_cmpl_vec_reset.svh``): the first register read, issued right after
  the reset's release, is answered no earlier than the clear walk's end and at most 8
  cycles after it; every word of the vectors of function 0 and of the last function reads
  0 (MSI_CTRL 1) after power-up and after a core reset alone that follows writes to them.
  The power-up case runs in its own unit test ``cmpl_vec_reset_compact``, built with
  ``--x-initial unique`` and run with ``+verilator+rand+reset+2`` (random RAM contents at
  power-up); the main tests start from zero contents.
- configuration pushes behind a stalled w0 (``tb_cmpl_cfg_push.svh``): function 3's write
  responses held and its completions sent until w0 stalls with the skid FIFO short of room;
  then six pushes ``QCFG_GAP`` (8) cycles apart while the stall lasts: enables with new
  epochs of four queues of other functions, a disable and an enable of a fifth. After the
  release each of the five queues writes three completions of its new epoch from entry 0
  and sends their interrupts. With the push entering only while the skid FIFO has room (in
  a copy), ``a_cfg_not_lost`` fires and, with assertions let run on, four queues'
  completions are never written.

``+step=drain_close``, ``drain_past``, ``flr_race_skid``, ``vec_core_reset`` or ``cfg_push``
runs one of these steps alone after the setup.

Seeds 1 to 4 pass on both configurations.
Planted faults in the per-function reset caught by seed 1 on Compact (applied to copies):
the line discard removed (the scrub is not answered within its bound, the vectors not
cleared), the wait FIFOs' dead flags never set (the discarded interrupt makes the vector
pending and reaches memory after the release), the scrub waiting for every function's
bursts instead of its own (both bound checks fail), and the orphan flag ignored for the
error report (an orphaned burst's error is reported), and the engine's withdrawal removed
(the withdrawn MSI is written after the reset).
Planted faults in the reset caught: vector words not zeroed by the scrub; no discard of the
function's completions (both the input discard and the w0 drop removed). Each discard alone
is caught by one of the races (planted on copies, both configurations, seed 1): the input
discard removed (the per-source ``req_drop`` of ``ebt_cmpl`` tied to 0; on Compact the reset
race held met 0 of 3 times) by "reset race held" (the request of the function in reset held
back by the full pipeline in every episode); the w0 drop removed (``w0_flr_drop`` of
``ebt_cmpl_wc`` tied to 0) by "reset race in flight" (the completion opens a line that the
idle write path flushes before the line discard, registered a cycle later, reaches it: the
entry is written). The design passes seeds 1 to 3 on both configurations with both races.
Without the input discard the function's requests still never reach memory (w0 drops them
once the pipeline moves); the difference the test sees is the hold-back. Removing either
point changes only what happens to work that the other point also sees: a request taken
before the reset and still in the pipeline passes only w0, a request presented while the
reset is on passes the input arbiter first. Planted faults caught: MSI without waiting
for responses, inverted phase, no forwarding in p1, and an interrupt dropped when one of the
same vector is already waiting (caught only by the two-interrupt case above).

Not done or not tested
----------------------

- The drain request has priority over completion requests at the input, so a completion of
  the drained queue still waiting at cmpl's input (in txoff's completion FIFO, say) when the
  drain is taken enters after it and is discarded (no entry, no interrupt). Whether such a
  completion can still be waiting once qm asks for the drain depends on the sources (the
  drain set's acknowledgements); no test makes one wait.
- After a reset the register bus waits up to ``num_func`` x 16 cycles for the vector clear
  walk (1,024 on Dual) on its first access to cmpl's page, and every access behind it too
  (answers are in order). Other units' walks are longer; the port's bound is the
  integration page's ("Register port after a reset").
- Only ``cmpl_vec_reset_compact`` starts from a random initial state; the other cmpl unit
  tests start from zero state and cleared RAMs.

- Function scrub: moderation timer entries of other queues are not touched by a scrub. The
  queue drain (``qm_cmpl_drain``) still waits for every burst issued before it, of any
  function (it is not part of a function-level reset). A reset that timed out does not wait
  for its bursts: a late error response of one of them still reports ``QERR_CMPL_WR`` for its
  queue (or an MSI write error for its function) after the reset.
- The corner where an interrupt without an open line meets the flush of that queue's line in
  the same cycle is handled (it waits for that burst) but a planted fault there is not caught
  by the test.
- The state RAM is read and written every cycle: if the synthesis mapping of a large
  ``ebt_ram_1r1w`` uses single-port banks, its conflict rule must allow that.
- Timing: the tag compare is at wl, ahead of w0 (see Write combining); w0 holds the
  priority encoder, the line address compare and the metadata update of the hit line.
  The unit alone on commit 4417462 (its RTL that of this version but for comments and an
  elaboration check; implementation page, "Units of Single-25G Compact alone" and "Units of
  Dual-100G Server alone"): Compact (``make synth SYN_CFG=compact SYN_UNIT=cmpl``) +691.9 ps
  as synthesized; Dual (``make synth SYN_CFG=dual SYN_UNIT=cmpl SYN_THREADS=1``) -477.7 ps
  as synthesized, +192.8 ps after fanout buffering. On commit f8c32f7 (the lookup stage,
  without 128 outstanding writes on Dual, the vector clear walk, the drain's closing of its
  queue and the dead flags behind p1): Compact +714.7 ps as synthesized and +629.2 ps
  buffered, worst path in the MSI engine; Dual +106.4 ps as synthesized and +272.7 ps after
  fanout buffering (TNS 0 both), worst path the register request input to the MSI vector
  RAM's chip enable.
- The lookup's hazard rule is checked by an assertion (the corrected hit vector against a
  direct compare at w0); a planted fault with the forwarding removed is caught by it. No
  coverage run, no formal proof.
