Common cells
============

Every unit builds on these cells in ``rtl/common``. RAMs, clock gates and synchronizers are
technology wrappers: the behavioural model here is what simulation and lint see; synthesis maps
the RAM wrappers to the ASAP7 macros. All cells take ``clk`` and ``rst_n`` (active-low
asynchronous reset) unless noted. Each has a checker module ``<cell>_chk`` in the same folder,
bound to it, with the concurrent assertions named below.

Port lists (parameters first)
-----------------------------

``ebt_ram_1rw #(Width, Depth)`` single-port synchronous RAM
  ``clk``; ``ram_en``, ``ram_we``, ``ram_addr [AddrW]``, ``ram_wdata [Width]``,
  ``ram_rdata [Width]``. Read latency 1: ``ram_rdata`` is the word at ``ram_addr`` one cycle
  after ``ram_en && !ram_we``; it holds until the next read. A write leaves ``ram_rdata``
  unchanged. No reset, no initial contents (simulation fills with random values when asked).

``ebt_ram_1r1w #(Width, Depth)`` one read and one write port, same clock
  ``clk``; ``wr_en``, ``wr_addr``, ``wr_data``; ``rd_en``, ``rd_addr``, ``rd_data`` (latency 1).
  A read of the address written in the same cycle returns the old word. Synthesis builds
  large instances from single-port banks; the conflict rule of that mapping is documented with
  the mapping.

``ebt_ram_1r1w_2c #(Width, Depth)`` one read and one write port, separate clocks
  ``wr_clk``, ``wr_en``, ``wr_addr``, ``wr_data``; ``rd_clk``, ``rd_en``, ``rd_addr``,
  ``rd_data`` (latency 1 ``rd_clk`` cycle, held until the next read). The clocks may be
  unrelated: the user must not read a word on a read edge that can fall inside its write (a
  FIFO reads a word only after the pointer step written with it has crossed). Synthesis keeps
  up to 4,096 bits in flops and tiles larger instances from the kit's register files, whose
  write and read clocks are separate (see :doc:`implementation`). Used by ``ebt_async_fifo``.

``ebt_clock_gate`` latch-based clock gate
  ``clk``, ``gate_en``, ``test_en``, ``gclk``. The only latch in the design.

``ebt_sync #(Width=1, Stages=2)`` bit synchronizer
  ``clk``, ``rst_n``, ``sync_d [Width]``, ``sync_q [Width]``. Each bit separately: only for
  levels or for Gray-coded values.

``ebt_rst_sync #(Stages=2)`` reset synchronizer
  ``clk``, ``rst_async_n``, ``rst_sync_n``: asynchronous assert, synchronous deassert.

``ebt_pulse_sync`` pulse crossing (toggle and synchronizer)
  ``src_clk``, ``src_rst_n``, ``src_pulse``; ``dst_clk``, ``dst_rst_n``, ``dst_pulse``.
  Pulses at most one every four destination cycles.

``ebt_fifo #(Width, Depth, RamBased=0)`` synchronous FIFO, first word fall-through
  ``in_valid``, ``in_ready``, ``in_data``; ``out_valid``, ``out_ready``, ``out_data``;
  ``fifo_count [idx_w(Depth+1)]``. Full throughput (one in and one out per cycle). With
  ``RamBased`` the storage is an ``ebt_ram_1r1w`` and a small output stage hides its latency.
  Assertions: no push when full is accepted, no pop when empty, count bounds, payload stable
  while ``out_valid && !out_ready``.

``ebt_fifo_ram #(Width, Depth)`` synchronous FIFO wholly in one ``ebt_ram_1r1w``
  The same ports as ``ebt_fifo``. The RAM's read data is the output word (it holds until the
  next read), so no entry is kept in flops: the head is read when the output is empty or
  pops, the next word in the cycle the head pops (a combinational path from ``out_ready`` to
  the RAM's read enable). One push and one pop per cycle; an entry written in cycle ``t`` is
  at the output in ``t + 2`` when the FIFO was empty. ``Depth`` a power of two, at least 2.
  For wide records where the two-entry output stage of ``ebt_fifo`` with ``RamBased`` would
  cost more flops than the record is worth (the transmit offload's per-frame records).
  Carries ``ebt_fifo_chk`` with ``RamBased``.

``ebt_async_fifo #(Width, DepthLog2, PacketMode=0, MaxFrameBeats=0)``
  Write side: ``wr_clk``, ``wr_rst_n``, ``wr_valid``, ``wr_ready``, ``wr_data``, ``wr_last``,
  ``wr_drop_pulse`` (a frame was dropped). Read side: ``rd_clk``, ``rd_rst_n``, ``rd_valid``,
  ``rd_ready``, ``rd_data``, ``rd_last``, ``rd_abort``. Gray-coded pointers through ``ebt_sync``.
  An entry is ``Width + 2`` bits (data, last, abort). When the storage,
  ``(Width + 2) * 2^DepthLog2`` bits, is at most 4,096 bits it is a flop register file written
  only in the write domain, read combinationally at the read pointer. Above 4,096 bits it is an
  ``ebt_ram_1r1w_2c`` (written at the write edge that also steps the write pointer, so the word
  is stable two read edges before the reader can see the pointer), followed in the read domain
  by a two-entry output stage that prefetches (as ``ebt_fifo`` with ``RamBased``): the RAM is
  read whenever an entry has crossed and the word fits the stage even if nothing is taken next
  cycle, so ``rd_valid``/``rd_data``/``rd_last``/``rd_abort`` stay first word fall-through and
  one read per ``rd_clk`` cycle is sustained. The read pointer that crosses to the write side
  counts entries taken by the reader (not entries prefetched), so capacity (exactly
  ``2^DepthLog2``), full, empty and the packet-mode drop decision are the same for both
  storages. Latency from the write edge to ``rd_valid``: 3 to 4 read cycles with flops, 5 to 6
  with the RAM. Assertions: no push when full; in stream mode a stalled write stays offered
  with its payload held, except while the write side or the write source is in reset (the
  checker's ``src_rst_n``, the source's own reset, tied high where the source has none of its
  own: ``ebt_port`` binds it with the core reset for the TX FIFO and the port reset for the RX
  FIFO); stalled read payload stable; with the RAM, a RAM read only of a crossed entry, output
  stage at most two entries, ``rd_valid`` exactly when it holds one. In packet
  mode the write side never stalls (``wr_ready`` is high); a frame whose first beat finds less
  than ``MaxFrameBeats`` free entries is dropped whole (no beat of it is written) and
  ``wr_drop_pulse`` is high for one write clock. A frame longer than the room it found is cut:
  its last written beat carries ``rd_last`` and ``rd_abort``. Reads are cut-through.

``ebt_reg_slice #(Width)`` valid/ready register slice
  ``in_valid``, ``in_ready``, ``in_data``, ``out_valid``, ``out_ready``, ``out_data``. Full
  throughput, registered ``out_*`` and ``in_ready`` (two-entry skid buffer).

``ebt_rr_arb #(N)`` round-robin arbiter
  ``req [N]``, ``grant [N]`` (one-hot or zero), ``grant_idx``, ``grant_valid``,
  ``grant_accept`` (the grant was used: the priority moves past the winner). Combinational from
  ``req`` to ``grant``. Assertions: grant one-hot, grant implies request, fairness (a request
  held high is granted within N accepts).

``ebt_bitmap_rr #(N, Ways=32)`` hierarchical bitmap round-robin search
  ``set_valid``, ``set_idx`` (make requester eligible), ``clr_valid``, ``clr_idx`` (make it
  ineligible); ``grant_valid``, ``grant_ready``, ``grant_idx``. The bitmap lives inside in flops
  (N up to 1,024: 32 words of 32 bits plus a 32-bit summary). Finds the next set bit after the
  last grant, cyclically; pipelined, one grant per cycle sustained. A granted index is cleared
  from the bitmap at grant; the user sets it again if the requester stays eligible (so a
  pipelined search never grants a stale bit). Set and clear of the same index in one cycle:
  set wins. Latency from set to possible grant: stated in its header.

``ebt_cam #(Entries, KeyW, DataW)`` small CAM in flops
  Write: ``wr_valid``, ``wr_idx``, ``wr_key``, ``wr_data``, ``wr_entry_valid``. Lookup:
  ``lk_key`` -> ``lk_hit``, ``lk_idx``, ``lk_data`` (lowest matching index), combinational;
  ``free_valid``, ``free_idx``: the lowest invalid entry (priority encoder).

``ebt_prio_enc #(N)`` priority encoder
  ``req [N]`` -> ``found``, ``idx``: lowest set bit.

``ebt_ones_add16`` (in ``rtl/csum``) 16-bit one's-complement add with end-around carry; the
checksum unit's building block.
