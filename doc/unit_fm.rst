Function manager (fm)
=====================

``ebt_fm`` (``rtl/fm``) holds the function table that the PF programs, the function
registers of every page, the mailboxes, the error state of every function, and sequences the
function-level reset (FLR) as the interface specification defines it (section
"Function-level reset" of :doc:`interfaces`).

Files: ``ebt_fm.sv`` (register target, function table), ``ebt_fm_err.sv`` (error events, event
MSIs), ``ebt_fm_mbox.sv`` (mailboxes), ``ebt_fm_flr.sv`` (FLR sequencer), ``ebt_fm_chk.sv``,
``ebt_fm_flr_chk.sv``, ``ebt_fm_err_chk.sv``, ``ebt_fm_mbox_chk.sv`` and ``ebt_fm_bind.sv``
(assertions).

Ports
-----

- ``core_clk``, ``core_rst_n``.
- Register target "fm": ``regs_fm_req_valid``, ``regs_fm_req_ready``, ``regs_fm_req``,
  ``fm_regs_rsp_valid``, ``fm_regs_rsp`` (offsets 0x040-0x0FF, 0x840-0x87F, 0x980-0x9FF).
- ``fm_all_func_cfg [NumFunc]`` (``ebt_func_cfg_t``).
- ``qm_fm_fn_err_valid``, ``qm_fm_fn_err_ready``, ``qm_fm_fn_err`` (``ebt_fn_err_t``).
- ``fm_cmpl_fn_msi_valid``, ``fm_cmpl_fn_msi_ready``, ``fm_cmpl_fn_msi`` (``ebt_fn_msi_t``).
- ``cmpl_fm_msi_err_valid``, ``cmpl_fm_msi_err_func`` (no ready).
- FLR: ``fm_qm_flr_valid``, ``fm_qm_flr_ready``, ``fm_qm_flr_func`` and
  ``qm_fm_flr_done`` (pulse) with qm; ``axi_fm_rd_outst [NumFunc]``,
  ``axi_fm_wr_outst [NumFunc]`` (9-bit counts, ``AXI_ID_W + 1``, from the axi unit) and
  ``rxbuf_fm_idle [NumFunc]`` (rxbuf); ``txdma_fm_tx_busy [NumFunc]`` (transmit work of
  the function in txdma or txoff, see below); ``fm_txdma_flr_walked [NumFunc]`` to txdma
  (a flop per function, high from the end of the function's queue walk to its done);
  ``fm_all_flr_scrub_valid``
  (pulse), ``fm_all_flr_scrub_func``, ``fm_all_flr_scrub_tmo`` to cmpl and stats, answered
  by the pulses ``stats_fm_scrub_done`` (in request order, one walk at a time) and
  ``cmpl_fm_scrub_done`` with ``cmpl_fm_scrub_done_func`` (any order);
  ``rxclass_fm_scrub_busy [NumFunc]``.

Function table
--------------

One ``ebt_func_cfg_t`` per function in flops (62 bits x 64 functions on Dual, under the
4,096-bit flop limit), reset to zero: every function disabled, no queues, stream ID 0, no RX
discard, ``flr_active`` zero. The PF writes it through FN_TXQ, FN_RXQ, FN_STREAM and FN_CFG
of the function selected by FSEL; ``flr_active`` comes from the FLR sequencer and is the only
field a reset changes. A write is visible on ``fm_all_func_cfg`` one cycle after the request is
registered. fm stores the fields as written (queue base 10 bits, count 11 bits); it does not
check that ranges of different functions are disjoint or inside the queue count: that is the
PF's duty, and qm range-checks every function-relative queue number against the count.

Registers
---------

Register request pipeline: the request is registered (s0), every register is read and
written in s0, and the answer is registered (s1): every answer comes two cycles after the
request, always in order. ``regs_fm_req_ready`` is high except during a mailbox walk
(below): the clear walk after reset, functions x 32 cycles from the release (2,048 on Dual,
128 on Compact), and the 32 cycles of a function scrub's walk. Byte strobes are treated as all ones. ``err`` is never set
(unlisted offsets of fm's ranges read zero).

- FN_STATUS: [3] mailbox in valid, [2] error (any FN_ERR_CAUSE bit set), [1] FLR done, [0]
  FLR busy (the same bits as FN_FLR, on the function's own page).
- FN_CTRL [0] (W1S, the function on its own page) and FN_FLR [0] (W1S, the PF for FSEL's
  function) request a reset of the function; both read zero. FN_FLR [1] done: the last reset
  of the function has ended, cleared by its next request; [2] busy: a reset is pending or in
  progress; [3] timeout: the last reset ended without its drain completing within
  ``FLR_DRAIN_CYCLES``.
- FN_EVENT_VEC (RW), FN_ERR_CAUSE (W1C, one bit per ``ebt_qerr_cause_e`` value),
  FN_ERR_COUNT (RO, 32 bits, wraps), FN_TXQ_INFO and FN_RXQ_INFO (RO queue counts).

Errors and event MSIs (``ebt_fm_err``)
---------------------------------------

- A queue error from qm sets its cause bit, increments FN_ERR_COUNT and makes an event MSI
  pending for the function.
- An MSI write error from cmpl (no ready) adds one to a small count of waiting MSI write
  errors of its function. An ``ebt_rr_arb`` over the functions with a non-zero count takes
  one function's whole count into the same pipeline as cause ``QERR_CMPL_WR``, without an
  MSI; the pipeline adds the count to FN_ERR_COUNT in one step, so one take clears any
  number of errors and a report per cycle is sustained. A report in the cycle its
  function's count is taken stays waiting.
- Bound of the waiting count: a take is possible every other cycle and the sources
  alternate, so while errors wait, MSI write errors are taken at least every four cycles;
  the round robin takes each other waiting function at most once before a waiting function,
  so a function is taken within ``4 * NumFunc`` cycles of its first waiting error. With at
  most one report per cycle its count is at most ``4 * NumFunc`` (256 on Dual, 16 on
  Compact): 9 bits on Dual, 5 on Compact, which never saturate. The number of completion and
  MSI writes outstanding does not bound it: cmpl goes on sending a function's MSIs after a
  write error, so the bound comes from the drain, not from the writes in flight.
  ``ebt_fm_err_chk`` asserts the bound, and that per function the count plus the waiting
  errors plus the errors in the pipeline equals a ledger of every queue error taken and MSI
  write error reported.
- Every error is counted: FN_ERR_COUNT rises by exactly the number of queue errors and MSI
  write errors of the function, however closely they arrive (cmpl can report one MSI write
  error per cycle, several of one function back to back, while queue errors wait too). The
  function's event MSI still coalesces (one pending bit per function).
- Events from the two sources alternate when both wait. One event is taken every two
  cycles: it is registered (s0), reads the count at the end of s0 and writes the count plus
  its errors at the end of s1 (a 32-bit add in its own stage). The next event enters s0 while
  the previous one is in s1, so it reads the count after that write and no forwarding path is
  needed. An event in s0 while its function is scrubbed counts from zero after the scrub; a
  scrub wins over the s1 write of its function in the same cycle. Queue errors are rare, so
  the rate has no effect on the datapath.
- Event MSIs: one pending bit per function (events coalesce while their MSI waits), an
  ``ebt_rr_arb`` over the functions, and an output register holding ``{func, vector}``; the
  vector is the function's FN_EVENT_VEC when the MSI is taken from the pending bits. The end
  of a reset makes the PF's (function 0's) bit pending. The arbiter does not see the pending
  bit of a function in reset (no event reaches it); its scrub clears the bit.

Mailboxes (``ebt_fm_mbox``)
---------------------------

16 words each way per function in one ``ebt_ram_1rw`` of 32 bits x (functions x 32) words
(2,048 words = 64 Kib on Dual, 128 words on Compact), address ``{function, direction,
word}``. "Up" is function to PF: the function's MBOX_OUT, the PF's MBOX_PF_IN. "Down" is PF to
function: the PF's MBOX_PF_OUT, the function's MBOX_IN. The RAM is accessed in the cycle the
request arrives, so its read data is there in s0 and answers keep the two-cycle latency.

Protocol: the sender writes its words, then sets send (MBOX_CTRL[0] for the function,
MBOX_PF_CTRL[0] for the PF, which acts on FSEL's function). Send sets the direction's valid
bit: sender's "outgoing busy", receiver's "incoming valid" (and FN_STATUS[3] for the function),
and makes an event MSI pending at the receiver (the PF, function 0, for up; the function for
down). While a direction is valid its words are read-only (writes are dropped), so the
receiver reads the message as sent. The receiver acknowledges (MBOX_CTRL[9],
MBOX_PF_CTRL[9]), which clears the valid bit; the sender polls busy. A send while busy is
ignored. MBOX_PF_PEND_LO/HI show which functions have a message for the PF. Every mailbox
word reads its reset value 0 after a reset until written, and the valid bits are reset.

The RAM has no reset, so a walk writes zero into its words, one per cycle, with
``regs_fm_req_ready`` low meanwhile so that no request needs the RAM:

- After reset (power-up or core reset alone) the clear walk starts at the first cycle after
  the release and writes every word of every function in address order: functions x 32
  cycles (2,048 on Dual, 128 on Compact). Register requests wait for its end, and so does
  every later access queued behind them (integration page, "Register port after a reset").
  No function-level reset can start during it (its request is a register write to fm), and
  it is not acknowledged.
- A function scrub clears both valid bits of the function and writes zero into its 32 words,
  starting the cycle after the scrub pulse (a request taken in the pulse's cycle has read the
  RAM already). The walk ends with fm's own acknowledgement of the function scrub.

Both walks share one counter (function and word): the clear walk costs one flop and the
reset of the function field. ``ebt_fm_mbox_chk`` asserts the clear walk's length and order,
that no request, scrub pulse or acknowledgement comes during it, and that a word read returns
zero unless a register write reached it since reset or its function's last scrub.

The PF side of the mailboxes is laid out as follows (the specification gave only the range
0x980-0x9FF); the control and summary registers use free offsets of fm's 0x840-0x87F range:

====== ================== ====== ==============================================
offset name               access fields
====== ================== ====== ==============================================
0x854  MBOX_PF_CTRL       RW     (FSEL) [0] W1S send, [1] RO outgoing busy,
                                 [8] RO incoming valid, [9] W1S acknowledge
0x858  MBOX_PF_PEND_LO    RO     functions 0..31 with an incoming message
0x85C  MBOX_PF_PEND_HI    RO     functions 32..63 with an incoming message
0x980  MBOX_PF_OUT[0..15] RW     (FSEL) words to the function (its MBOX_IN)
0x9C0  MBOX_PF_IN[0..15]  RO     (FSEL) words from the function (its MBOX_OUT)
====== ================== ====== ==============================================

Function-level reset (``ebt_fm_flr``)
--------------------------------------

Every function may be in reset at the same time. Each function has its own entry in a
reset table (flops): its step, the time stamp of its drain start and its timeout flag.
The steps of different functions run independently; only four resources are shared, and
each serves the functions waiting for it in round-robin order, so a function waits for at
most one turn of every other function at each of them: qm's queue scrub walk, fm's
function scrub slot (stats' counter walk and fm's mailbox walk), cmpl's vector walk, and
the done step (one function per cycle). No step of one function waits for the drain of
another.

Requests (FN_FLR of the PF, FN_CTRL of the function) start a reset of an idle function;
a request of a function already in reset is absorbed (it clears nothing and starts
nothing). FN_FLR.busy reads one from the request until done.

========= ==================================================================================
step      action (per function ``f``)
========= ==================================================================================
QUIESCE   at the request ``flr_active[f]`` rises (the table shows it one cycle later) and
          ``f`` waits for qm
QPEND     a round-robin arbiter over the waiting functions (registered grant) offers one
          function at a time on ``fm_qm_flr_valid`` once the broadcast table shows its
          ``flr_active``; qm takes one walk at a time
QWALK     qm walks ``f``'s queues; ``qm_fm_flr_done`` ends the walk of the function fm
          handed over last (qm answers in order, one walk at a time); it sets
          ``fm_txdma_flr_walked[f]``, which falls at done
DRAIN     the drain start stamps the shared time base; the drain ends when
          ``axi_fm_rd_outst[f]`` and ``axi_fm_wr_outst[f]`` are zero, ``rxbuf_fm_idle[f]``
          is set and ``txdma_fm_tx_busy[f]`` is clear (every function's condition is
          registered in parallel, one bit per function), or when the function's drain has
          lasted ``FLR_DRAIN_CYCLES``: a scan reads one function's stamp per cycle and
          marks it expired, so expiry comes between ``FLR_DRAIN_CYCLES`` and
          ``FLR_DRAIN_CYCLES + NumFunc + 3`` cycles after the drain start; the function's
          timeout flag is set and its reset goes on
SPEND     a round-robin arbiter over the drained functions gives the function scrub slot to
          one function at a time
SCRUB     ``fm_all_flr_scrub_valid`` pulse with ``fm_all_flr_scrub_func`` and
          ``fm_all_flr_scrub_tmo`` (the timeout flag); the slot is free again once
          ``stats_fm_scrub_done`` and fm's own scrub end (mailbox walk) are in; cmpl
          answers ``cmpl_fm_scrub_done`` with ``cmpl_fm_scrub_done_func`` for ``f`` later,
          in any order among functions, and rxclass' key and table walk of ``f``
          (``rxclass_fm_scrub_busy[f]``) must have ended
DONE      a priority encoder over the functions with every answer in (registered) takes
          one per cycle: ``flr_active[f]`` falls, FN_FLR.done sets, FN_FLR.timeout takes the
          timeout flag, the PF's event MSI is made pending
========= ==================================================================================

How the shared units take concurrent resets:

- qm takes one walk at a time (``fm_qm_flr_ready`` while idle); the other functions wait
  in fm's arbiter, with ``flr_active`` already set, so their work is dropped meanwhile.
- stats and fm's mailbox walk take one function per scrub slot; the slot does not wait for
  cmpl, so a function whose writes are still outstanding in cmpl holds no other function.
- cmpl takes a scrub request of any function at any time (one per cycle) and runs them
  concurrently: per function it waits for its own write bursts only (counts per function,
  see the completion engine's page, section "Function-level reset"), with its vector walks
  one at a time. A request with ``fm_all_flr_scrub_tmo`` set does not wait for the
  function's outstanding bursts.
- rxclass starts the walk of a function's RSS key and table when its ``flr_active``
  rises, one function at a time from a pending bitmap; ``rxclass_fm_scrub_busy[f]``
  holds from that rise until the walk has ended.

Transmit work in the drain: ``txdma_fm_tx_busy[f]`` is high while ``f`` has work in txdma
or txoff that can still make a payload read or a frame: a job taken and waiting for its
descriptors or its cut, a buffer not yet cut into reads, a read cut and not yet answered, or
a job sent to txoff (not flushed) whose credit has not come back (section "Function-level
reset" of the transmit DMA reader's page). A job of ``f`` waiting in txdma's job queue behind
a job of another function, its own reads answered, is not counted: the queue walk has
changed its queue's epoch, so it is flushed whole at the head of the port's drain and sends
nothing. A buffer of ``f`` not yet cut into reads is left out while
``fm_txdma_flr_walked[f]`` is high: txdma then drops it without a read wherever it waits
(behind another function's buffer whose reads wait for a full reorder ring, say), and
also when it gets there after done (txdma's generation of ``f`` changes at done). The
drain of ``f`` therefore waits for its own reads and frames only, never for another
function's held reads, except for a buffer of ``f``'s previous incarnation that still waits
behind them when the reset begins (it counts until dropped). The scheduler's jobs in
flight are not part of the condition (txsched has no
output to fm).

fm's own scrub in its slot: FN_EVENT_VEC and FN_ERR_CAUSE of the function to zero, its
FN_ERR_COUNT to zero (a count update of the same cycle loses), its pending event MSI and MSI
write error bit cleared, the mailbox walk. The function table (and every other PF-written
assignment, held by other units) survives. A reset of the PF itself (function 0, by its own
FN_CTRL) runs the same steps; its event vector is scrubbed too, so the PF's end-of-reset MSI
uses vector 0 unless the PF writes FN_EVENT_VEC again. The PF's end-of-reset event MSIs
coalesce like every other event: resets ending while the PF's MSI is pending give one MSI.

Other functions run on throughout: their registers, mailboxes and events are served during a
reset (the register bus waits only for a mailbox walk, 32 cycles).

Reset length bound
------------------

Measured at the top level in core clock cycles, for a reset of function ``f``:

- ``R``: the cycle in which the AXI4-Lite write of FN_FLR (by the PF, FSEL = ``f``) or of
  FN_CTRL (by ``f``) has had both its AW and W taken;
- ``L``: the cycle of the last response (the last R beat of a read, or the B of a write) on
  the AXI4 manager port to a transaction whose AxUSER carries ``f``'s stream ID and whose
  AR or AW was taken before ``D``; ``L = R`` if there is none after ``R`` (the test gives
  every function a distinct stream ID);
- ``D``: the cycle in which FN_FLR.done of ``f`` sets (``fm_all_func_cfg[f].flr_active``
  reads zero from the next cycle); a read of FN_FLR or FN_STATUS whose AXI4-Lite AR is
  taken at ``D`` or later shows done.

Bound: ``D - max(R, L) <= B`` for every reset that ends without its timeout bit, with

``B = 16 + Q + P + S + C + NumFunc``

- ``Q``, qm's queue scrub walks, its own and those of every other function ahead of it:
  ``10 * (num_txq + num_rxq) + 24 * NumFunc`` (10 cycles per queue: one push per
  ``QCFG_GAP`` = 8 cycles and the context cache misses; 24 cycles of overhead per walk);
- ``P``, the port drain of the function's transmit jobs and RX frames after their last read
  response: the transmit buffer and reorder buffer of a port, then one largest frame, at
  line rate: ``(txbuf_bytes + txrob_bytes + max_frame_bytes) / port bytes per cycle``
  (25 bytes per cycle at 100 Gb/s, 6.25 at 25 Gb/s, core clock 500 MHz);
- ``S``, the function scrub slots of every function: ``4 * (num_txq + num_rxq) + 44 *
  NumFunc`` (stats walks one counter row per four cycles at the least; the mailbox walk 32
  cycles; 12 cycles of hand-over);
- ``C``, cmpl's vector walks of every function: ``(wc_lines + 30) * NumFunc`` (the
  function's lines discarded, one per cycle, and a 16-cycle vector walk with its wait for
  the register side);
- ``NumFunc``, the done step; 16 cycles of register stages (request decode, quiesce, drain
  condition, answers). rxclass' walk of ``f`` (at most ``NumFunc`` walks of the larger of
  ``rss_table / 2`` and the 10 key words, with the refreshes and register accesses
  between them, from ``R``: 12,480 cycles on Dual, 144 on Compact; classifier
  page, "RSS key and table: shadow and active copies") ends within ``Q``.

================== ======== ======= ======= ======= ======= =========
configuration      Q        P       S       C       B       B (round)
================== ======== ======= ======= ======= ======= =========
Dual-100G Server   22,016   3,993   11,008  6,016   43,113  45,000
Single-25G Compact 256      2,865   240     136     3,517   4,000
================== ======== ======= ======= ======= ======= =========

A test checks ``D - max(R, L) <= 45,000`` on Dual and ``<= 4,000`` on Compact. The bound is
the worst case with every function in reset at once, with disjoint queue ranges that cover
every queue; ``B`` does not depend on any other function's outstanding transactions while
cmpl has room (see the transmit jobs' completion requests below). It
assumes that the AXI4 subordinate takes requests and W beats (responses may be held as long
as the test likes), that the MAC takes frames at line rate, that at most one queue control
write (enable, disable, stop) per queue is taken by qm meanwhile (each adds
``QCFG_GAP`` cycles to ``Q``), and that no function is reset twice while ``f`` waits. A
reset of one function alone on an idle block takes far less: about ``10 * (its queues) +
4 * max(its TX queues, its RX queues) + wc_lines + 120`` cycles after ``max(R, L)``.

RX frames of ``f`` in the receive DMA writer are within ``P``: a frame is dequeued from the
RX buffer only with the retirement-ring entries and write slots it can need reserved, so
from then on it waits only for the frames dequeued before it and, at worst, for ``f``'s own
write responses, never for another function's; a frame of ``f`` not yet dequeued stays in
the RX buffer, whose scrub of the queue frees it (the receive DMA writer's page, section
"Function-level reset"). After the later of the scrub of ``f``'s last queue and ``L``, the
last row of ``f``'s frames there is released within ``T_rx`` cycles (400 Dual, 1,264
Compact), which runs at the same time as the transmit drain and is shorter than ``P``.

A buffer of ``f`` whose reads are not yet issued when its port's reorder ring is full of
beats queued behind a job of another function whose payload reads are held is not ``f``'s
work once ``f``'s queue walk has ended: txdma leaves it out of ``txdma_fm_tx_busy[f]`` and
drops it without a read when it reaches the read walker (the transmit DMA reader page,
section "Function-level reset", paragraph "Reset walk level"), so it does not lengthen the
drain. The top-level test flr_ring checks it: on Dual with the ring full of another
function's withheld reads, on Compact with every read tag held by them.

A transmit job of ``f`` returns its credit only once cmpl has taken its completion request
(transmit offload page, "Completions and credits"); a request of ``f`` at the head of its
port's completion FIFO is taken at once (dead), but one behind another function's live
request waits with it for room in cmpl, and so does a frame of ``f`` whose commit finds that
four-entry FIFO full. Another function's held completion writes can take cmpl's room away
for as long as they are held, so ``B`` assumes that cmpl has room within ``P``. The
top-level test drain_order places such a request of ``f`` behind another function's with
that function's writes held (its reset rounds; the bound is not checked there).

Drain time-out rule. The drain of ``f`` starts at qm's done of its walk (at most ``16 + Q``
cycles after ``R``) and expires ``FLR_DRAIN_CYCLES`` (65,536) to ``FLR_DRAIN_CYCLES +
NumFunc + 3`` cycles after its start. A function whose own transactions (AxUSER with its
stream ID) are still outstanding at the expiry, or whose transmit or RX buffer use has not
ended, gets done with FN_FLR.timeout set, at most ``FLR_DRAIN_CYCLES + B`` cycles after
``R``; it is not held by its outstanding transactions after that (cmpl does not wait for
its bursts either). Observable: the timeout bit is clear if ``L <= R + FLR_DRAIN_CYCLES -
P - 16`` and the function's frames have left; it is set if the function has a transaction
outstanding from before ``R`` whose response comes after ``R + 16 + Q + FLR_DRAIN_CYCLES +
NumFunc + 3``. The timeout bits of other functions are never changed by it: each reset
records only its own flag, and every other function's done comes within its own bound.
A reset that timed out leaves late responses to the epoch checks of the units.

Assertions (``ebt_fm_chk``, ``ebt_fm_flr_chk``, ``ebt_fm_mbox_chk``)
--------------------------------------------------------------------

Event MSI request stable until taken; every register request taken answered exactly two
cycles later and no answer without a request; qm's error report held until taken. FLR, per
function: at most one step at a time (waiting for qm, in qm's walk, drain, waiting for the
slot, in the slot) and a step only while in reset; a drain that ends without the timeout
flag ended on the function's own condition (its read and write counts zero, its RX buffer
idle, no transmit work of it in txdma or txoff, two cycles before); no scrub request lost: every
scrub pulse gets exactly one answer of cmpl naming its function, no answer comes without a
request, and done comes only after it; the queue scrub request holds until taken and is
made only for a function the table shows in reset; the scrub pulse only for a function that
waited for the slot, with the slot free; the slot's acknowledgements only while it runs. Mailbox
RAM: the clear walk after reset and its rules (section "Mailboxes (``ebt_fm_mbox``)" above).

Verification
------------

``dv/unit/regs_fm`` (Dual-100G Server) and ``dv/unit/regs_fm_compact`` (Single-25G
Compact), ``tb_fm``: drives the register bus directly. Six rounds of: event vectors; 600
random accesses (half of them mailbox words and controls of random functions, back to back
and spaced); 300 table accesses while qm reports random queue errors (held until ready, new
ones 25% or 90% of cycles) and cmpl reports MSI write errors, by round: spaced eight cycles
or more; in bursts of up to 48 consecutive cycles of one function with a quarter of the
reports of other functions in between; one report every cycle of four functions (0, the
last, one random, any); with random MSI ready; then every function's FN_STATUS, FN_ERR_CAUSE
(W1C) and FN_ERR_COUNT, which must equal the number of errors of the function. A model typed from the
register map predicts every read (every mailbox word from reset on, its reset value 0 until
written), the function table after every
access, the number of change pulses, and requires an event MSI with the function's vector
after every function's last event (queue error or mailbox send to it) and none for a function
without events. FN_CTRL and FN_FLR are only read there (no
reset is started). Seeds 1-4 pass on both configurations.

``dv/unit/regs_fm_flr`` and ``dv/unit/regs_fm_flr_compact``, ``tb_fm_flr``: the FLR sequence
against models of the answering units written from the interface specification (qm walks
one function at a time, takes a request after a random delay and answers later; each
function's AXI counts, RX idle and transmit busy bits clear at a random time after qm's done
for it, or never; stats acknowledges each scrub pulse after a random delay, one at a time;
cmpl answers each function after its own random delay, naming it, in any order; rxclass is
busy for a random time from the rise of ``flr_active``; the event MSI sink has random
ready). Every function first holds mailbox words and messages both ways and one error.
Scenarios: a reset by the PF with absorbed requests (FN_CTRL and FN_FLR again) and events of
the function (a queue error, a PF mailbox message) during it; a reset requested by the
function itself; three functions at once, the first of which never drains: the other two
end while it is still in reset, each within the unit bound after the later of its request
and its drain (the model delays of the qm walks and scrub slots ahead of it, cmpl's delay),
with FN_FLR.timeout clear, and the first ends after ``FLR_DRAIN_CYCLES`` with its timeout
set; a drain that never completes alone (timeout set, cleared by the next reset); the PF
resetting itself; every function at once (the PF by its own FN_CTRL) with random drains,
each within the unit bound and with its timeout clear. Checks: per function the order of
the steps, one queue scrub request per reset, the scrub pulse only after the function's own
drain or its time limit, the timeout flag of the pulse, done only after its cmpl and stats
answers and rxclass' walk, FN_FLR and FN_STATUS during and after, the scrubbed state
(mailbox words and controls, cause, count, event vector), the function table surviving,
another function's state untouched, no event MSI to a function in reset, exactly one event
MSI to the PF per reset alone, after its end, on the PF's vector, and with resets at once
at least one and at most one per reset, the last after the last end. Seeds 1-4 pass on both
configurations. Planted faults caught by seed 1 on Compact (applied to copies): the scrub
slot given only while no function drains (the other two functions end after the stuck one's
time-out, the bound check fails), and a function's timeout bit taken from any function's
flag (FN_FLR.timeout wrong for the others). Planted faults caught by seed 1 on commit 8ee9cd7
(whose fm resets one function at a time): scrub pulse without waiting for the drain; event
MSIs not masked during a reset; mailbox valid bits not scrubbed.

Planted faults caught by seed 1: a pending bit per function instead of the waiting count
(MSI write errors of one function merged while one waits; caught by the FN_ERR_COUNT
compare), and a take that adds one instead of the waiting count (caught by the checker's
count ledger).
Not verified: the unit tests of fm do not run with real qm, cmpl and stats (the top-level FLR test does). Line coverage (Verilator,
``dv/unit/regs_fm``, seed 1): every line of ``ebt_fm``, ``ebt_fm_err`` and ``ebt_fm_mbox``;
branch and toggle coverage not collected; formal not run.
