Transmit scheduler (txsched)
============================

``ebt_txsched #(Cfg, Port)`` (``rtl/txsched``), one instance per Ethernet port, decides which
TX queue sends its next packet: per-function token buckets limit each function's rate,
deficit-weighted round robin (DWRR) by bytes shares the port among functions, and round
robin shares a function's turn among its queues. Each grant is one job (one packet) to txdma.
Channels are those of :doc:`interfaces` (sections "Queue configuration push", "Descriptor
cache", "Transmit path", "Register bus"); registers ``TXS_*`` are in :doc:`registers`.

Files: ``ebt_txsched_pkg.sv`` (widths, search record), ``ebt_txsched.sv`` (top:
configuration register, credits, job FIFO, jobs in flight, drain acknowledgement),
``ebt_txsched_regs.sv`` (register target), ``ebt_txsched_func.sv`` (token buckets and DWRR),
``ebt_txsched_queue.sv`` (per-queue state and the queue search), ``ebt_txsched_qarray.sv``
(per-queue flop arrays in banks of at most 4,096 bits), ``ebt_txsched_ffs.sv`` (two-level
lowest-set-bit finder built from ``ebt_prio_enc``), ``ebt_txsched_chk.sv`` and
``ebt_txsched_bind.sv`` (assertions).

Pipeline
--------

::

   dfetch avail --> count[q]++ , pk[f]++ , elig[q] = 1
                                               |
   G0  function selection (ebt_txsched_func): candidates = enabled function, packets not
       claimed by searches in flight, tokens >= 0 or unlimited; DWRR decision
        |  range [txq_base, txq_base + txq_count) from fm_all_func_cfg, start after last[f]
   A   word choice: first 32-bit word with an eligible queue in [start, end), else in
       [base, start); edge words masked; a second candidate word in search order
        |
   B   the chosen words read again, masked, priority encoder -> queue; grant:
       elig[q] = 0 for two cycles, last[f] = q, credit taken, seq++, job FIFO push,
       queue into the in-flight FIFO
        |
   C   count[q]--, pk[f]-- (a configuration of the queue in this cycle overrides)

   job FIFO (4) --> txsched_txdma_job

One selection per cycle enters the pipeline, so one grant per cycle is sustained.

Per-queue and per-function state
--------------------------------

=================== ============================== =======================================
state               size (Dual)                    storage
=================== ============================== =======================================
enabled on the port 1,024 x 1                      flops (reset)
eligible bitmap     1,024 x 1 (32 words of 32)     flops (reset)
cached packets      1,024 x 5 (0..16)              2 flop banks of 512 x 5
function            1,024 x 6                      2 flop banks of 512 x 6
epoch               1,024 x 4                      1 flop bank of 1,024 x 4
packets per func    64 x 15                        flops (reset)
last queue per func 64 x 10                        flops (reset)
tokens, deficit     64 x 26 each, signed bytes     flops (reset)
TXS settings        64 x (24 + 1 + 24 + 16) + 16   flops (reset to the register defaults)
jobs in flight      32 x 10 + valid bits           flops
=================== ============================== =======================================

No array is over 4,096 bits and none is searched by a loop: the queue search is the
two-level bitmap search below, the function search a priority encoder over 64 candidates.

A queue of this port becomes enabled with ``QOP_ENABLE`` whose ``port`` is ``Port`` (count
zero, function and epoch stored). ``QOP_DISABLE``, ``QOP_STOP`` and ``QOP_SCRUB`` disable it at
once: count zero, bit clear, its function's packet count reduced by the queue's count, and a
grant of that queue in the same cycle is cancelled. Availability events of a disabled queue
are accepted and dropped (its cache was cleared). The availability channel is not ready in
the one cycle a configuration push is applied.

Token buckets
-------------

Tokens are signed byte counts per function. A refill walk visits one function per cycle and
adds ``TXS_RATE`` bytes, capped at ``TXS_BURST`` (the amount ``min(rate, burst - tokens)`` is
computed in one cycle and added in the next, so a charge in between is kept); a walk starts every ``TXS_PERIOD`` cycles
(a period shorter than the function count stretches to it). A charge from txdma subtracts the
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
second, is the candidate, with the bit range to search in it, and a second candidate word
(the next in the same order). Stage B reads the candidate words from the bitmap again and
takes the first set bit of the first non-empty one.

The two searches behind a grant started from ``last[f]`` as it was before that grant. A
granted queue's bit is therefore cleared at grant and set again two cycles later (if it
still has packets), so those searches cannot grant it again and the round-robin order is
kept; an availability event in those two cycles is folded into the re-set. A grant needs a
non-zero count, and the count is decremented in stage C, before the queue can be granted
again, so a queue is never granted more packets than dfetch announced. Searches and grants
not yet counted (stages A, B, C) are subtracted from the function's packet count when the
function is selected.

Credits, jobs and drain
-----------------------

A selection is allowed only when ``jobs in flight + searches in flight < tx_jobs_port`` and
the job FIFO has room for it and the searches ahead (the grant then always finds both).
``seq`` increments by one per grant. The queue of every granted job is kept in a FIFO of
``tx_jobs_port`` entries in seq order; ``txoff_txsched_credit`` removes the oldest. On a
``QOP_DISABLE`` of a queue of this port the queue stops being scheduled in the cycle the push
is applied; ``txsched_qm_qack`` is sent when no entry of the in-flight FIFO holds the queue
(parallel compare), that is when every job granted for it has left txoff.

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
  scheduled. The ranges are copied by a walk (one function per cycle, 64 cycles per round);
  the PF changes a function's range only while the function has no enabled queue.
* A function's packet count follows the function each queue was enabled with (qcfg); the
  search uses the range of ``fm_all_func_cfg``. Both must agree (qm checks ownership); a
  queue outside its function's range is never found, and the resulting misses only cost
  that function its turns.
* A refill period shorter than the function count stretches to it.

Latency and throughput
----------------------

* Availability accepted to job valid on an idle port: 5 cycles (eligible, selection,
  stage A, stage B and job FIFO). With dfetch's ~6 cycles from the last R beat this fits the
  16-cycle budget from descriptor return to grant.
* One grant per cycle sustained: measured 1.00 grants per cycle with 256 eligible queues of
  one function (Dual) and with 8 queues (Compact), credits returned at once.
* 1518-byte frames at 100 Gb/s need one grant per ~60 cycles per port; 64-byte frames one
  per ~7 cycles.

Timing notes (not yet synthesised with the ASAP7 library): a generic-gate mapping with
Yosys and abc (two-input gates and multiplexers, longest topological path) gives 67 levels
for the whole unit, in the token refill of ``ebt_txsched_func`` (64:1 multiplexer,
three-input add, saturation, write), and 59 in the stage A word choice of
``ebt_txsched_queue``; the function selection into stage A only multiplexes registers (each
function's range is kept in a local copy refreshed by a walk over the functions). These
paths are above what 2 ns allows on the slow corner and are the first to cut, for example
by registering the refill's multiplexer output (the add is relative, so a charge in between
is kept) and by splitting stage A at the word summaries.

Verification
------------

Unit tests ``dv/unit/txsched`` (Dual, Port 1) and ``dv/unit/txsched_compact`` (Compact,
Port 0), one testbench ``tb_txsched.sv``, seeds 1-8 pass on both (about 0.5 s each). The models are written from
the specification: a dfetch model announces packets, a txdma model accepts jobs (90 % ready)
and sends each job's charge 12-20 cycles later, a txoff model sends jobs in order at line
rate (25 bytes per cycle Dual, 6 Compact) and returns one credit per job. Checks on every
job: the queue is enabled on this port, function and epoch are the queue's, seq is
consecutive, the queue had an announced packet, jobs in flight never exceed
``tx_jobs_port``. Scenarios:

* registers: reset values, write and read back, another function unchanged, unimplemented
  offset and the other port's window read zero;
* DWRR: four functions with weights 1:2:3:4 (1,024-byte quanta) and different packet sizes
  (64-256 to 1,000-1,518 bytes), one queue per function on the other port; byte shares within
  7 % of the weights, the line never idle;
* rate limit: a function limited to a fifth of the line next to an unlimited one: measured
  rate within 10 % of ``TXS_RATE / TXS_PERIOD`` (Dual 4.97 of 5.00 bytes per cycle; Compact,
  over a longer window, 1.18 of 1.20);
* drain: a queue disabled with jobs in flight: the acknowledgement comes only after their
  credits returned, and no job of the queue follows;
* stop and function off: a stopped queue gets no job afterwards and no acknowledgement; a
  function disabled in the function table gets no job until it is enabled again, then it
  is scheduled;
* round robin and rate: one function with 256 queues (8 on Compact), every queue backlogged:
  every grant is the next queue of the range, and one grant per cycle.

Planted faults: the drain acknowledgement ignoring jobs in flight, a credit off by one and a
visit granted without the deficit check each fail the test. Two did not: dropping the
count check at grant (the bitmap already implies a non-zero count; the check stays as a
guard) and holding a granted queue's bit against availability events for one cycle instead
of two (the test's availability events never arrive in the first cycle after a grant).

Not tested at unit level: ``QOP_SCRUB`` (same path as a stop), FLR in progress (same path
as a disabled function), search misses from inconsistent queue ranges, token saturation
limits, timing and area.
