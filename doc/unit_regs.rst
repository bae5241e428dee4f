Register decoder (regs)
=======================

``ebt_regs`` (``rtl/regs``) is the AXI4-Lite subordinate of Ebbtide-NIC. It decodes every
access into one request on the register bus of :doc:`interfaces` (section "Register bus"),
answers the accesses that reach no target itself, and returns B and R in order.

Files: ``ebt_regs_pkg.sv`` (target encoding, ``RegOutst``), ``ebt_regs.sv``,
``ebt_regs_chk.sv`` and ``ebt_regs_bind.sv`` (assertions). Offsets come from
``ebt_regmap_pkg`` (generated from ``sw/ebt_regmap.toml``, see :doc:`registers`).

Ports
-----

- ``core_clk``, ``core_rst_n``.
- ``s_axil_*`` as in :doc:`integration`; address width ``RegAddrW`` = 12 + log2(functions)
  (18 on Dual-100G Server, 14 on Single-25G Compact).
- One request/response pair per target: ``regs_<t>_req_valid``, ``regs_<t>_req_ready``,
  ``regs_<t>_req`` and ``<t>_regs_rsp_valid``, ``<t>_regs_rsp`` for ``t`` in qm, fm, cmpl,
  rxclass, rxbuf, stats and sav (the source address check table of txoff, 0x8C0-0x8FF,
  :doc:`unit_txoff_sav`); unpacked arrays ``[NumPorts]`` of the same five signals for txsched
  (instance ``p`` answers 0x880 + 0x20 p).

Microarchitecture
-----------------

::

  AW slice --+                                  +--> regs_<t>_req (request stage s1)
  W slice  --+-- merge --> decode --> load ---+-+
  AR slice --+   (alternate)           |      +--> write ring (4) --> B
                                       |      +--> read ring (4)  --> R
                                       +--> local answer (DECERR, SLVERR, FSEL, NUM_FUNC, zero)
  <t>_regs_rsp --> per-target FIFO of {write, slot} --> fills the slot of the answer

1. Input: each of AW, W and AR passes an ``ebt_reg_slice`` (registered ready, 500 MHz). AW
   and W may arrive in any order or cycle; a write is ready when both slices hold one.
2. Merge: a write and a read waiting together are taken alternately (a priority bit that
   flips on every take), so neither channel starves.
3. Decode (combinational on the slice outputs): page = address bits above 12, offset = bits
   [11:2] (bits [1:0] are ignored). Page at or above the function count: DECERR. Offset
   0x800 or above on a page other than 0: SLVERR. Then the target table of :doc:`registers`.
   In the PF region the request's ``func`` is FSEL, elsewhere the page.
4. Load: a request is taken when fewer than ``RegOutst`` (4) requests are open and the request
   stage is free (or issuing). Taking it allocates the next slot of the write or the read
   order ring. A local answer fills its slot at once; FSEL is written here.
5. Request stage s1: holds one target request and drives ``valid`` of its one target from
   flops only (the slot is already allocated, so valid never depends on ready). The request
   leaves s1 when that target takes it, which pushes the target's slot FIFO.
6. Answers: each target (each txsched port separately) has an ``ebt_fifo`` of {write, slot}
   in request order; an answer pops it, clears the slot's pending bit, writes rdata and turns
   ``err`` into SLVERR. A slot's request went to one target, so at most one answer reaches a
   slot per cycle.
7. B and R: the head slot of each ring is presented when its pending bit is clear. Slots
   free on the B or R handshake, so B and R return in issue order per channel, and the
   answers of all open requests always have room.

Reset: the ring's control state (heads, tails, allocation and pending bits, responses) is
reset; the read data words are datapath registers without a reset. ``s_axil_rdata`` is the
head slot's word while ``s_axil_rvalid`` is high and zero while it is low (an AND after the
slot multiplexer), so every AXI4-Lite output is known from reset (:doc:`integration`,
"Outputs after reset"). The slices are empty in reset and would show their readies high; a
flop (``run_q``) that is low in reset and high from the first edge after the release holds
``s_axil_awready``, ``wready`` and ``arready`` low and keeps the slices' inputs closed until
then, so an access a manager presents while the unit's reset (which comes through the top
level's reset synchronizer) is still held waits and is taken later (:doc:`integration`,
"Register port after a reset"); the checker asserts the readies low until then.

Latency and throughput
----------------------

- AXI handshake to target ``valid``: 2 cycles (input slice, load into s1). A target request
  leaves s1 in the cycle its target is ready.
- Local answer: B or R valid 2 cycles after the AXI handshake (slice, load, slot done).
- Throughput: one request per cycle while targets are ready and B/R are accepted. The 4 open
  requests are shared by both channels: a master that leaves BREADY low with 4 writes
  answered also holds back its reads until it takes a B. At most 4
  open, so a target answering after L cycles limits that target's stream to 4 requests per
  about L + 4 cycles. The register port carries no throughput requirement; doorbells are
  single writes.

Decisions where the specification leaves room
---------------------------------------------

- AxPROT is ignored: every page answers any protection type.
- Address bits [1:0] are ignored (word access); ``wstrb`` is forwarded unchanged (targets
  treat strobes as specified in :doc:`registers`). A read request carries ``wdata`` and
  ``wstrb`` zero.
- FSEL keeps log2(functions) bits (6 on Dual, 2 on Compact) and reads back those bits. On a
  configuration whose function count is not a power of two FSEL can name a function that
  does not exist; the request is then forwarded with that number. Both shipped
  configurations have no such value.
- FSEL takes effect in the order requests are taken from the two AXI channels: a PF-region
  request uses the FSEL written by every write taken before it. Writes and reads on different
  channels have no AXI order, so software waits for the B of an FSEL write before it issues
  reads that depend on it (the normal AXI-Lite rule for ordering across channels).
- NUM_FUNC reads ``{queues per direction, ports, functions}``; writes to it are ignored.
- The statistics range (0x400-0x7FF) goes to the statistics unit's register target and the
  source-address range (0x8C0-0x8FF, registers SAV_*) to the sav target. Unmapped
  offsets (0x808-0x83F, 0xA00-0xFFF, the
  port 1 txsched window on one-port configurations) answer OKAY with zero.

Error handling
--------------

DECERR and SLVERR of the page checks never reach a target. A target's ``err`` answers SLVERR.
No request is lost or answered twice (asserted: a target never
answers without an open request, a slot FIFO is never pushed full).

Assertions (``ebt_regs_chk``)
-----------------------------

B and R payload stable while waiting; at most 4 requests open; every target request stable
until taken; slot FIFO never pushed when full; no answer without an open request. Checks are
enabled from the cycle after reset release.

Verification
------------

``dv/unit/regs`` (Dual-100G Server), ``dv/unit/regs_compact`` (Single-25G Compact) and
``dv/unit/regs_decerr`` (Compact with three functions, the only way to reach pages above the
function count, since both shipped configurations have a power-of-two function count), all
``tb_regs``. An AXI4-Lite driver with independent AW, W and AR processes (random gaps, W may
lead AW, back to back in some phases) and random B/R ready; behavioural targets with random
ready and random in-order latency that check every request they receive against the queue of
requests a model predicts. The model is typed from the register-map specification (page
decode, DECERR, SLVERR, target ranges including the sav range 0x8C0-0x8FF, FSEL
substitution, FSEL and NUM_FUNC, zero ranges).
Each phase writes FSEL, reads it back and then runs 300 random reads and writes. The test
ends with a reset in the middle of 300 accesses (everything in flight dropped, FSEL reads
zero again) and one more phase. Seeds 1-5, 17 and 123 pass on all three configurations. The
test fails if a case (SLVERR, local answers, the sav range, DECERR on the
three-function configuration, every target) was never exercised. A copy of ``ebt_regs``
that answers 0x8C0-0x8FF itself instead of forwarding it to the sav target fails the test.

Line coverage (Verilator line coverage, ``dv/unit/regs``, seed 1): every line of
``ebt_regs`` but the DECERR branch (reached by ``dv/unit/regs_decerr``) and the empty default
of the request-stage target case (unreachable: local answers never enter s1). Branch and
toggle coverage were not collected. Not verified here: throughput figures (not measured),
formal.
