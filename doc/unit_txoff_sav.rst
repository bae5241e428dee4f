Source address check table (txoff, sav)
=======================================

``ebt_txoff_sav`` (``rtl/txoff``), one instance in ``ebt_nic``, holds each function's allowed
source addresses for the transmit check of :doc:`unit_txoff` and is the register target of
0x8C0-0x8FF (registers SAV_*, :doc:`registers`). The channel to txoff is specified in
:doc:`interfaces`, section "Source address check".

Files: ``ebt_txoff_sav.sv``, ``ebt_txoff_sav_chk.sv`` and ``ebt_txoff_sav_bind.sv``
(assertions), listed in ``rtl/txoff/txoff.f``. Register offsets and field positions come from
``ebt_regmap_pkg``.

Ports
-----

- ``core_clk``, ``core_rst_n``.
- Register bus: ``regs_sav_req_valid``, ``regs_sav_req_ready``, ``regs_sav_req``;
  ``sav_regs_rsp_valid``, ``sav_regs_rsp`` (:doc:`interfaces`, section "Register bus").
- Per port ``p``: ``txoff_sav_req_valid [NumPorts]``, ``txoff_sav_req_func [NumPorts]``
  (lookup, no ready) and ``sav_txoff_rsp [NumPorts]`` (``ebt_sav_entry_t``).

Entry and registers
-------------------

One ``ebt_sav_entry_t`` (250 bits) per function: ``enable`` (SAV_CTRL [0]), ``untagged_ok``
(SAV_CTRL [1]), four MACs with valid bits (SAV_MAC_LO[i] = MAC [31:0]; SAV_MAC_HI[i] [31] valid,
[15:0] MAC [47:32]) and four VLAN IDs with valid bits (SAV_VLAN[i] [31] valid, [11:0] ID). The
registers act on the function FSEL selects; every field is RW and resets to zero, so after
reset every function's check is disabled. Write strobes are treated as all ones (the register
map's rule). The words 0x8F4-0x8FC of the range read zero and ignore writes. The target never
answers an error.

Microarchitecture
-----------------

::

  txoff_sav_req[p] --> copy p (ebt_ram_1r1w) --> s1 data, written bit --> s2 sav_txoff_rsp[p]
  regs_sav_req --> register copy (ebt_ram_1r1w) --> s1 merge / select --> s2 write all copies,
                                                                          answer

Storage: ``NumPorts + 1`` copies of one ``ebt_ram_1r1w`` of ``NumFunc`` x 250 bits (Dual 64 x
250, three copies; Compact 4 x 250, two copies, which the RAM wrapper keeps in flops). Copy ``p``
serves only port ``p``'s lookups; the last copy serves only the register target. Every write
goes to all copies in the same cycle, at the same address, with the same entry, so the copies
never differ. A lookup therefore never waits for register traffic and a register read never
takes a lookup slot.

Reset: the RAMs have no reset. A flop bitmap ``entry_written [NumFunc]`` (control state,
reset to zero) marks the functions whose entry was written since reset; a lookup or register
read of an unwritten function returns zero instead of the RAM word. No clearing walk is needed
and the unit is usable in the first cycle after reset.

Lookup, per port (latency ``SAV_LAT`` = 2, one per cycle, no stall):

- s0: request cycle. The RAM copy is read at ``txoff_sav_req_func`` and the written bit of the
  function is sampled.
- s1: RAM data; masked to zero when the function was not written.
- s2: ``sav_txoff_rsp[p]``, a register loaded only when s1 holds a lookup, so the answer holds
  until the next lookup of the port.

Register access (one at a time; ready is low while a request is in s1 or s2):

- s0: the request is taken; the register copy is read at its function, the written bit
  sampled.
- s1: the old entry (zero when unwritten); a read selects its word, a write merges its word
  into the entry.
- s2: the answer (``sav_regs_rsp_valid``; rdata zero for writes) and, for a write to one of
  the 13 registers, the write of the merged entry to every copy and the function's written
  bit. The next request is taken in the cycle after s2, so its read of the register copy sees
  the write (the read-modify-write needs no forwarding).

Ordering and timing of an update
--------------------------------

A write is answered in the cycle ``a`` in which it writes the RAMs. A lookup made in cycle
``a`` or earlier reads the old entry (a RAM read of the address written in the same cycle
returns the old word, and the written bit read in that cycle is the old one, so both agree); a
lookup made in cycle ``a + 1`` or later reads the new entry. This is the interface's rule: a
register write takes effect for frames looked up from the cycle after it is answered. Because
the entry is written whole, a lookup never sees part of a write; an update that needs several
registers (for example a MAC in SAV_MAC_LO and SAV_MAC_HI) is seen register by register, so
software that changes a MAC in use clears its valid bit first or disables the check.

Latency and throughput
----------------------

- Lookup: 2 cycles, one per cycle per port, all ports in the same cycle, never stalled.
- Register access: answer 2 cycles after acceptance, one access every 3 cycles. The register
  port carries no throughput requirement (:doc:`unit_regs`).
- Timing: the lookup path is RAM read, a 2:1 zero mask and a register; the register path is
  RAM read, a word merge (at most 48 bits of a 250-bit entry selected by offset compares) and a
  register. No arithmetic.

Assertions (``ebt_txoff_sav_chk``)
----------------------------------

Register request stable until taken; one request open; each answered exactly two cycles after
acceptance; no error answers; writes answered with zero data; a read of a function never
written since reset answers zero. Per port: the answer changes only ``SAV_LAT`` cycles after a
lookup of the port, is known after a lookup, is zero for a function never written since reset;
two ports looking up one function in one cycle get the same entry (the copies agree).
Enabled from the cycle after reset release.

Verification
------------

``dv/unit/sav`` (Dual-100G Server, two ports, 64 functions) and ``dv/unit/sav_compact``
(Single-25G Compact), testbench ``tb_sav``. The model is typed from the register map: per
function the 13 register words, each kept with the bits its fields define, and the entry
built from them; it applies a write in the cycle of its answer. The test checks:

- reset state: every register of the sampled functions (all on Compact) reads zero while every
  port looks up every function in every cycle and gets zero;
- random reads and writes of all 16 words of the range (unmapped words included, random write
  strobes, data with only valid bits or only low bits), each answer against the model and
  exactly two cycles after acceptance;
- random lookups on every port, each answer against the model exactly ``SAV_LAT`` cycles
  later, and the answer held between lookups;
- a phase with a lookup on every port in every cycle during back-to-back register traffic
  concentrated on three functions, with lookups often at the function being written: the
  test counts lookups in the answer cycle of a write that expect the old entry and lookups in
  the next cycle that expect the new one (both differ from the other), and fails if either
  count is zero;
- a reset in the middle of that traffic, after which every register and lookup is zero again
  (the RAMs keep their contents, so this checks the written bitmap), then more random traffic.

Seeds 1 to 4 pass on both configurations (about 45,000 lookups, 9,500 register accesses and
1,000 boundary lookups of each kind per run on Dual). One-line faults each caught by the test
without the checker: the written-bit mask removed from the lookup path or from the register
path, ready not held during s2 (a read-modify-write misses the previous write), the MAC valid
bit taken from the wrong data bit, the answer one cycle early. The response-register enable
removed survives: the RAM output and the written bit hold between lookups, so the answer is
the same (equivalent).

Not verified here: txoff's use of the answer (checked by txoff's own tests and the top-level
transmit tests); formal.
