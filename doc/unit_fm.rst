Function manager (fm)
=====================

``ebt_fm`` (``rtl/fm``) holds the function table that the PF programs, the function
registers of every page, the mailboxes, and the error state of every function. This page
covers what is built; the function-level reset (FLR) sequence is a later feature.

Files: ``ebt_fm.sv`` (register target, function table), ``ebt_fm_err.sv`` (error events, event
MSIs), ``ebt_fm_mbox.sv`` (mailboxes), ``ebt_fm_chk.sv`` and ``ebt_fm_bind.sv`` (assertions).

Ports
-----

- ``core_clk``, ``core_rst_n``.
- Register target "fm": ``regs_fm_req_valid``, ``regs_fm_req_ready``, ``regs_fm_req``,
  ``fm_regs_rsp_valid``, ``fm_regs_rsp`` (offsets 0x040-0x0FF, 0x840-0x87F, 0x980-0x9FF).
- ``fm_all_func_cfg [NumFunc]`` (``ebt_func_cfg_t``).
- ``qm_fm_fn_err_valid``, ``qm_fm_fn_err_ready``, ``qm_fm_fn_err`` (``ebt_fn_err_t``).
- ``fm_cmpl_fn_msi_valid``, ``fm_cmpl_fn_msi_ready``, ``fm_cmpl_fn_msi`` (``ebt_fn_msi_t``).
- ``cmpl_fm_msi_err_valid``, ``cmpl_fm_msi_err_func`` (no ready).
- ``axi_fm_rd_outst [NumFunc]``, ``axi_fm_wr_outst [NumFunc]``: 9-bit counts
  (``AXI_ID_W + 1``) from the axi unit. They wait for the FLR sequence and are not used yet
  (lint waiver in the source).

Function table
--------------

One ``ebt_func_cfg_t`` per function in flops (62 bits x 64 functions on Dual, under the
4,096-bit flop limit), reset to zero: every function disabled, no queues, stream ID 0, no RX
discard, ``flr_active`` zero. The PF writes it through FN_TXQ, FN_RXQ, FN_STREAM and FN_CFG
of the function selected by FSEL. A write is visible on ``fm_all_func_cfg`` one cycle after the request is
registered. fm stores the fields as written (queue base 10 bits, count 11 bits); it does not
check that ranges of different functions are disjoint or inside the queue count: that is the
PF's duty, and qm range-checks every function-relative queue number against the count.

Registers
---------

Register request pipeline: the request is registered (s0), every register is read and
written in s0, and the answer is registered (s1): every answer comes two cycles after the
request, always in order, ``regs_fm_req_ready`` is always high. Byte strobes are treated as
all ones. ``err`` is never set (unlisted offsets of fm's ranges read zero).

- FN_STATUS: [3] mailbox in valid, [2] error (any FN_ERR_CAUSE bit set), [1:0] FLR done and
  busy read zero (FLR not built).
- FN_CTRL [0] and FN_FLR [0] (W1S) record an FLR request per function; FN_FLR [0] reads the
  recorded request back, FN_FLR [1] done reads zero. Nothing else happens: the FLR sequence
  (quiesce, drain until the axi counts reach zero, scrub, done, interrupt) is not built.
- FN_EVENT_VEC (RW), FN_ERR_CAUSE (W1C, one bit per ``ebt_qerr_cause_e`` value),
  FN_ERR_COUNT (RO, 32 bits, wraps), FN_TXQ_INFO and FN_RXQ_INFO (RO queue counts).

Errors and event MSIs (``ebt_fm_err``)
---------------------------------------

- A queue error from qm sets its cause bit, increments FN_ERR_COUNT and makes an event MSI
  pending for the function.
- An MSI write error from cmpl (no ready) sets a pending bit per function; a priority encoder
  takes them into the same pipeline as cause ``QERR_CMPL_WR``, without an MSI. Two MSI write
  errors of one function that arrive while the first still waits count once (the bitmap
  cannot lose an event, but it merges them).
- Events from the two sources alternate when both wait. One event is processed every two
  cycles: the count is read in one cycle and written back incremented in the next, with no
  forwarding path, so a second event is not admitted meanwhile. Queue errors are rare, so the
  rate has no effect on the datapath.
- Event MSIs: one pending bit per function (events coalesce while their MSI waits), an
  ``ebt_rr_arb`` over the functions, and an output register holding ``{func, vector}``; the
  vector is the function's FN_EVENT_VEC when the MSI is taken from the pending bits.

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

Assertions (``ebt_fm_chk``)
---------------------------

Event MSI request stable until taken; every register request answered exactly two cycles
later and no answer without a request; qm's error report held until taken.

Verification
------------

``dv/unit/regs_fm`` (Dual-100G Server) and ``dv/unit/regs_fm_compact`` (Single-25G
Compact), ``tb_fm``: drives the register bus directly. Six rounds of: event vectors; 600
random accesses (half of them mailbox words and controls of random functions, back to back
and spaced); 300 table accesses while qm reports random queue errors (held until ready) and
cmpl reports MSI write errors (spaced eight cycles, so none merge) with random MSI ready; then
every function's FN_STATUS, FN_ERR_CAUSE (W1C) and FN_ERR_COUNT. A model typed from the
register map predicts every read (mailbox words once written), the function table after every
access, the number of change pulses, and requires an event MSI with the function's vector
after every function's last event (queue error or mailbox send to it) and none for a function
without events. Seeds 1-5 pass on both configurations.

Not built or not verified: the FLR sequence (only the request bit); merging of MSI write
errors of one function is not exercised by the test. Line coverage (Verilator,
``dv/unit/regs_fm``, seed 1): every line of ``ebt_fm``, ``ebt_fm_err`` and ``ebt_fm_mbox``;
branch and toggle coverage not collected; formal not run.
