Checksum engine (csum)
======================

``rtl/csum`` holds the 16-bit one's-complement checksum unit shared by the transmit offload
pipeline (:doc:`unit_txoff`) and the receive parser (:doc:`unit_rxparse`). Each user
instantiates its own engines; the unit has no channel of :doc:`interfaces`.

The algorithm is the one of C. Kachris, "Design and Implementation of a TCP/IP core for
reconfigurable logic", section 4.9 (16-bit checksum algorithm: one's-complement sum of the
16-bit words, the carry out of bit 15 added back into bit 0) and of the FPGA TCP/IP checksum
paper (sections on the checksum calculation and on the one's-complement adder design: a
two's-complement adder whose carry out is fed back as carry in), widened from the paper's
four 16-bit lanes to 32 lanes (Dual) or 8 lanes (Compact) per beat.

Files: ``ebt_csum_pkg.sv`` (``ones_add16``, ``byte_swap16``, ``csum_latency``),
``ebt_ones_add16.sv``, ``ebt_csum.sv``, ``ebt_csum_incr.sv``, ``ebt_csum_chk.sv`` and
``ebt_csum_bind.sv`` (assertions).

ebt_ones_add16
--------------

``ones_sum = ones_a + ones_b`` with end-around carry, combinational: a 17-bit add, then the
carry added to the low 16 bits (this second add cannot carry again). The same function is
``ebt_csum_pkg::ones_add16`` for use inside expressions. Zero has two forms; the adder only
produces 0000 when both operands are 0000, so a sum over data that is not all zero never
folds to 0000 (a sum equal to FFFF stays FFFF).

ebt_csum #(Lanes)
-----------------

Ports: ``in_valid``, ``in_start`` (first beat of a checksum), ``in_last``, ``in_swap``,
``in_data [16*Lanes]``, ``in_mask [2*Lanes]``; ``out_valid`` (pulse), ``out_sum [16]``. No
back-pressure: one beat per cycle, with any gap; frames may follow each other with no gap
(``in_start`` on the beat after an ``in_last``).

Byte order and parity
  Byte ``b`` of the beat is ``in_data[8b+7:8b]``; lane ``i`` pairs bytes ``2i`` (high) and
  ``2i+1`` (low) into one network-order word. ``in_mask[b]`` clears byte ``b``, so a
  checksum may start or end on any byte and skip any field. Word alignment is relative to
  even bus bytes. If the first byte to be summed lies on an odd bus byte, the caller sets
  ``in_swap`` with ``in_start``: the folded sum is byte-swapped at the output, which equals
  the sum of the words aligned to the checksum start (a one's-complement sum of byte-swapped
  words is the byte-swapped sum). Transmit and receive need no swap: every checksummed
  range of Ethernet, IPv4, IPv6, TCP and UDP starts on an even frame byte and beats have an
  even byte count.

Pipeline
  ``s0`` registers the masked, paired words. The adder tree adds pairs in two's complement,
  widening by one bit per level (16 + log2(Lanes) bits at the root), so no carry is lost;
  each pipeline stage holds two adder levels (two 17- to 21-bit adds, within the 2.0 ns
  period where a 32-bit add takes about 1.1 ns). The root sum is folded to 16 bits with
  end-around carry (upper bits added to the lower 16, then the carry once more). The
  accumulator adds each beat's folded sum with ``ones_add16``, restarting on ``in_start``.
  Since one's-complement addition is addition modulo FFFF, deferring the end-around carries
  of the tree to the fold gives exactly the result of an end-around carry at every add.

Stages and latency (``ebt_csum_pkg::csum_latency``)
  ============= ====== =========== ===================================================
  Lanes         levels tree stages out_valid after the cycle presenting the last beat
  ============= ====== =========== ===================================================
  32 (Dual)     5      s0 + 3      6 cycles
  8 (Compact)   3      s0 + 2      5 cycles
  ============= ====== =========== ===================================================

``out_sum`` is the folded sum, not complemented; callers complement it (checksum insertion)
or compare it with FFFF (checking). It is valid in the cycle of ``out_valid``.

ebt_csum_incr
-------------

Incremental update after one 16-bit field changes from ``m`` to ``m'``:
``HC' = ~(~HC + ~m + m')`` in one's complement, the RFC 1624 form given as equations (4) and
(5) of the FPGA TCP/IP checksum paper (section on checksum incremental update), whose
worked example is HC = 1200, m = 4006, m' = 3006, HC' = 2200. Two stages, one
``ones_add16`` each: ``s0 = ~HC + ~m``, then ``~(s0 + m')``. ``out_valid`` two cycles after
``in_valid``; one update per cycle; ``out_hc`` holds until the next update. Several fields
changed at once are one change of their one's-complement sum (``~`` distributes over the
one's-complement sum): the transmit offload pipeline updates each segment's IPv4 header
checksum from its template's for the total length and identification together, with m and
m' the sums of the two words before and after (:doc:`unit_txoff`, "Large sends").

Assertions (ebt_csum_chk)
-------------------------

A frame starts with ``in_start`` after a last beat and has no ``in_start`` inside it; every
last beat gives ``out_valid`` exactly ``csum_latency`` cycles later, and ``out_valid`` never
appears otherwise.

Verification
------------

``dv/unit/csum`` (top ``tb_csum``): a software reference in the testbench sums the selected
bytes as network-order words aligned to the first selected byte, accumulated in 64 bits and
folded (the RFC 1071 method), independently of the engine's structure.

- ``ebt_ones_add16``: corners (FFFF + 0001, FFFF + FFFF, 0 + 0, 8000 + 8000) and 20,000
  random pairs against ``a + b`` modulo FFFF.
- ``ebt_csum`` with 32 and 8 lanes: sums equal to FFFF (FFFF; 8000 + 7FFF; three FFFF;
  1234 + EDCB; three beats of FFFF lanes) and the all-zero sum; lengths 1, 2, 3, beat - 1,
  beat + 1 and 2 beats + 3 at every start byte of a beat (odd lengths, odd starts with
  ``in_swap``); every byte mask of one beat for 8 lanes (65,536 masks), every contiguous
  byte range and 4,096 random masks for 32 lanes; 2,000 random frames of 1 to 1,600 bytes at
  random start bytes, back to back, then with 30% idle cycles. 8,567 (32 lanes) and 67,639
  (8 lanes) results checked per run.
- ``ebt_csum_incr``: the worked example 1200, 4006 -> 3006 gives 2200 (directed); three
  directed updates whose additions carry out of bit 15 and wrap around (0001 with 0000 ->
  FFFE gives 0002, 0000 with 0001 -> FFFF gives 0001, FFFE with 8000 -> 8001 gives FFFD,
  worked by hand); 5,000 random 20-byte headers where one word changes (a tenth of them a
  TTL-like decrement) and 2,000 where the total length and identification change together
  (the combined form the transmit pipeline uses), each compared with a full recomputation.

Run with seeds 1, 2, 3, 4 and 7: all pass. A planted fault (accumulator without end-around
carry) is caught. Not tested: formal proof; the engine's timing is argued, not measured
(synthesis is outside this unit's test).

Tunnel offload
--------------

The tunnel feature (host interface page, section "Tunnel offload fields") adds no module and
changes neither ``ebt_csum`` nor ``ebt_csum_incr``: it adds instances and fixes how the two
checksum layers of a VXLAN or GENEVE frame are composed. Built: the transmit offload's
instances and composition for tunneled packets; not yet built: the second
``ebt_csum_incr`` of tunneled large sends, and the receive parser's instances.

Instances
  ========================== ==================================== ==========================
  user                       without tunnel offload               with tunnel offload
  ========================== ==================================== ==========================
  transmit offload, per port 3 ``ebt_csum`` (IPv4 header, L4      5 (outer IPv4 header,
                             window, body), 1 ``ebt_csum_incr``   outer L4 window, inner
                                                                  IPv4 header, inner L4
                                                                  window, body; built; on
                                                                  Compact the two IPv4
                                                                  header sums share one),
                                                                  2 ``ebt_csum_incr`` (outer
                                                                  and inner IPv4 header of
                                                                  a segment; the second not
                                                                  yet built)
  receive parser, per port   2 ``ebt_csum`` (IPv4 header, L4)     4 (outer IPv4 header,
                                                                  outer L4, inner IPv4
                                                                  header, inner L4; not yet
                                                                  built)
  ========================== ==================================== ==========================

  The lane count and latency per configuration stay (Dual 32 lanes, 6 cycles; Compact 8,
  5). The nested ranges (the outer UDP range holds the inner packet) could share one engine
  by summing disjoint pieces and adding them in several combinations; that saving is not
  taken, so that each engine keeps one contiguous range with field exclusions, as built.

Composing the layers on transmit (built)
  The outer UDP checksum covers the inner IPv4 header checksum and the inner L4 checksum as
  they are sent. Whether an inner checksum is inserted is decided only at the window's last
  beat, after the beats have passed the engines, so the outer window engine masks out both
  inner checksum fields wherever the parse places them inside the outer datagram, and the
  finalize stage adds each field as sent: ``outer = ~(W_outer + F_outer + B + C_iip +
  C_il4)``, with ``W`` the window sum, ``F`` the parser's fix-up sum (pseudo-header
  constants), ``B`` the body sum (shared: every body byte lies in both datagrams), ``C_iip``
  and ``C_il4`` the inner checksum fields as sent: the inserted value (after the FFFF
  substitution of a UDP zero), or the field as written where it was masked out and is not
  inserted. One's-complement addition is associative and commutative, so this equals the
  sum over the datagram as sent. Zero: every sum here includes a non-zero pseudo-header part
  (the protocol number, 6 or 17), so it never folds to 0000 and the other representation of
  zero never appears; a result of 0000 after the complement (sum FFFF) is sent as FFFF in
  UDP, at both layers. The two additions after the inner results take two registered
  ``ones_add16`` levels: a tunneled packet's header rows are written three cycles after the
  join.

  Not yet built: per segment of a tunneled large send both IPv4 header checksums are updated
  incrementally from the template's, each with ``HC' = ~(~HC + ~m + m')`` over the sum of its
  total length and identification (the FPGA TCP/IP checksum paper, section on checksum
  incremental update), in two ``ebt_csum_incr`` instances side by side (two cycles).

Checking on receive (not yet built)
  Each layer is checked on its own range with its own engine: a sum equal to FFFF over the
  range with its checksum field and pseudo-header is good. No composition is needed: the
  outer L4 engine sums the bytes as received, the inner checksum fields included.

Tests
  The composition is tested in the transmit offload pipeline's unit test (``dv/unit/txoff``,
  ``txoff_compact``: every frame of the tunnel phases compared with checksums recomputed
  byte by byte over the whole datagrams). Not yet written: the checksum unit's own test of
  the rule (2,000 random VXLAN and GENEVE frames against a software reference, inner UDP
  results of 0000 inside the outer sum, two incremental updates per segment).
