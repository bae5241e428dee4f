Function manager (fm)
=====================

``ebt_fm`` (``rtl/fm``) holds the function table that the PF programs, the function
registers of every page, the mailboxes, the error state of every function, and sequences the
function-level reset (FLR) as the interface specification defines it (section
"Function-level reset" of :doc:`interfaces`).

Files: ``ebt_fm.sv`` (register target, function table), ``ebt_fm_err.sv`` (error events, event
MSIs), ``ebt_fm_mbox.sv`` (mailboxes), ``ebt_fm_flr.sv`` (FLR sequencer), ``ebt_fm_chk.sv``,
``ebt_fm_flr_chk.sv``, ``ebt_fm_err_chk.sv`` and ``ebt_fm_bind.sv`` (assertions).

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
  ``rxbuf_fm_idle [NumFunc]`` (rxbuf); ``fm_all_flr_scrub_valid`` (pulse),
  ``fm_all_flr_scrub_func`` to cmpl and stats, answered by the pulses ``cmpl_fm_scrub_done``
  and ``stats_fm_scrub_done``.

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
request, always in order. ``regs_fm_req_ready`` is high except during the 32 cycles of a
mailbox scrub walk (below). Byte strobes are treated as all ones. ``err`` is never set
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
ignored. MBOX_PF_PEND_LO/HI show which functions have a message for the PF. Mailbox words are
undefined after reset until written (the RAM has no reset); the valid bits are reset.

A function scrub clears both valid bits of the function and writes zero into its 32 words,
one per cycle, starting the cycle after the scrub pulse; ``regs_fm_req_ready`` is low for
those 32 cycles so that no request needs the RAM (a request taken in the pulse's cycle has
read it already). The walk ends with fm's own acknowledgement of the function scrub.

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

Requests (FN_FLR of the PF, FN_CTRL of the function) set the function's pending bit; a
request of a function already pending or in reset is absorbed (it clears nothing and starts
nothing). One reset runs at a time; when idle, a priority encoder takes the lowest pending
function. The sequence is a one-hot state machine:

========= ==================================================================================
state     action
========= ==================================================================================
IDLE      take the lowest pending function; its ``flr_active`` rises (table one cycle later)
QREQ      ``fm_qm_flr_valid`` once the broadcast table shows ``flr_active``, so that qm drops
          the function's doorbells before its walk starts
QWAIT     wait for ``qm_fm_flr_done`` (qm's last ``QOP_SCRUB`` push has been sent)
DRAIN     wait until ``axi_fm_rd_outst[f]`` and ``axi_fm_wr_outst[f]`` are zero,
          ``rxbuf_fm_idle[f]`` is set and no ``txsched_fm_tx_busy`` is high (read through
          one register stage), at most
          ``FLR_DRAIN_CYCLES`` cycles from the end of QWAIT; on expiry the reset goes on and
          the timeout is recorded
SCRUB     ``fm_all_flr_scrub_valid`` pulse on entry; collect ``cmpl_fm_scrub_done``,
          ``stats_fm_scrub_done`` and fm's own scrub end (mailbox walk)
DONE      one cycle: ``flr_active`` falls, FN_FLR.done sets, timeout recorded, the PF's
          event MSI made pending
========= ==================================================================================

fm's own scrub at the pulse: FN_EVENT_VEC and FN_ERR_CAUSE of the function to zero, its
FN_ERR_COUNT to zero (a count update of the same cycle loses), its pending event MSI and MSI
write error bit cleared, the mailbox walk. The function table (and every other PF-written
assignment, held by other units) survives. A reset of the PF itself (function 0, by its own
FN_CTRL) runs the same steps; its event vector is scrubbed too, so the PF's end-of-reset MSI
uses vector 0 unless the PF writes FN_EVENT_VEC again.

Other functions run on throughout: their registers, mailboxes and events are served during a
reset (the register bus waits only for a mailbox walk, 32 cycles).

Assertions (``ebt_fm_chk``, ``ebt_fm_flr_chk``)
-----------------------------------------------

Event MSI request stable until taken; every register request taken answered exactly two
cycles later and no answer without a request; qm's error report held until taken. FLR: the
sequence state is one-hot; at most one function has ``flr_active``; the scrub pulse comes
only right after the drain state; done only with both scrub acknowledgements and fm's own
scrub in; the queue scrub request holds until taken and is made only while the table shows
the function in reset; scrub acknowledgements arrive only during the function scrub.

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
register map predicts every read (mailbox words once written), the function table after every
access, the number of change pulses, and requires an event MSI with the function's vector
after every function's last event (queue error or mailbox send to it) and none for a function
without events. FN_CTRL and FN_FLR are only read there (no
reset is started). Seeds 1-4 pass on both configurations.

``dv/unit/regs_fm_flr`` and ``dv/unit/regs_fm_flr_compact``, ``tb_fm_flr``: the FLR sequence
against models of the answering units written from the interface specification (qm takes
the request after a random delay and answers later; the function's AXI counts and RX idle
clear at a random time after qm's done, or never; cmpl and stats acknowledge the scrub pulse
after random delays; the event MSI sink has random ready). Every function first holds
mailbox words and messages both ways and one error. Scenarios: a reset by the PF with
absorbed requests (FN_CTRL and FN_FLR again) and events of the function (a queue error, a
PF mailbox message) during it; a reset requested by the function itself; three functions
requested back to back (served in the order first, then lowest pending, each busy while
queued); a drain that never completes (the reset goes on after ``FLR_DRAIN_CYCLES``,
FN_FLR.timeout set, cleared by the next reset); the PF resetting itself. Checks: the order of
the steps, one reset at a time, one queue scrub request per reset, FN_FLR and FN_STATUS
during and after, the scrubbed state (mailbox words and controls, cause, count, event
vector), the function table surviving, another function's state untouched, no event MSI to
a function in reset, exactly one event MSI to the PF per reset, after its end, on the PF's
vector. Seeds 1-4 pass on both configurations. Planted faults caught by seed 1: scrub pulse
without waiting for the drain; event MSIs not masked during a reset; mailbox valid bits not
scrubbed.

Planted faults caught by seed 1: a pending bit per function instead of the waiting count
(MSI write errors of one function merged while one waits; caught by the FN_ERR_COUNT
compare), and a take that adds one instead of the waiting count (caught by the checker's
count ledger).
Not verified: the unit tests of fm do not run with real qm, cmpl and stats (the top-level FLR test does). Line coverage (Verilator,
``dv/unit/regs_fm``, seed 1): every line of ``ebt_fm``, ``ebt_fm_err`` and ``ebt_fm_mbox``;
branch and toggle coverage not collected; formal not run.
