Receive classifier (rxclass)
============================

``ebt_rxclass`` (``rtl/rxclass``), one instance for all ports, classifies every received
frame from its header record: MAC/VLAN filter lookup, replication map, Toeplitz hash and
indirection table, and the absolute RX queue. It is also the register target of the RSS
registers (function region 0x200-0x3FF), of the exact-match table's registers (function
region 0x240-0x27F, PF region 0x928-0x92F) and of the filter registers (PF region
0x900-0x93F). Single-destination IP frames are looked up in the exact-match five-tuple table
after the filter and before RSS (section "Exact-match five-tuple table").

The classifier is built and laid out as three units (section "Units"): ``ebt_rxclass``
(filter, decision, queue selection, output FIFO, registers and the RSS register side),
``ebt_rxclass_hash`` (``rtl/rxclass``: every port's RSS key and indirection copies, the
Toeplitz hash and the indirection read) and ``ebt_rxem`` (``rtl/rxem``: the exact-match
table and its registers). The channels between them are specified in the interface page,
section "Classifier units"; every one leaves its unit from a register, and the pipeline
cycles of this page are those of the three units together.
Each function's RSS key and indirection table are double-buffered: software writes a shadow
copy and switches every later frame to it in one cycle with RSS_COMMIT (section "RSS key and
table: shadow and active copies").

Files in ``rtl/rxclass``: ``ebt_rxclass.sv`` (top of the unit rxclass, wiring, the
registers of the copy writes), ``ebt_rxclass_lookup.sv`` (lookup pipeline of one port with
its filter set copy), ``ebt_rxclass_filt.sv`` (filter valid bits, overflow CAM, add/delete
command engine), ``ebt_rxclass_regs.sv`` (register target, forwarding of the exact-match
registers), ``ebt_rxclass_rss.sv`` (RSS register image, active-copy bits, shadow refresh and
scrub), ``ebt_rxclass_hash.sv`` (the unit rxclass_hash), ``ebt_rxclass_pkg.sv`` (entry
layout, offsets, copy writes, set hash, Toeplitz), ``ebt_rxclass_chk.sv``,
``ebt_rxclass_lookup_chk.sv``, ``ebt_rxclass_rss_chk.sv``, ``ebt_rxclass_hash_chk.sv`` and
``ebt_rxclass_bind.sv`` (assertions); file list ``rtl/rxclass/rxclass.f``. In ``rtl/rxem``:
``ebt_rxem.sv`` (top of the unit rxem), ``ebt_rxem_table.sv`` (the table),
``ebt_rxem_regs.sv`` (its register target), ``ebt_rxem_pkg.sv`` (key, entry and command
layout, bucket hash, the decode of the exact-match offsets, used by rxclass too),
``ebt_rxem_chk.sv``, ``ebt_rxem_table_chk.sv``, ``ebt_rxem_regs_chk.sv`` and their bind
files; file list ``rtl/rxem/rxem.f``, before ``rxclass.f``. Both need the generated register
map package ``rtl/pkg/ebt_regmap_pkg.sv`` before them (register offsets and the RX_MISS reset
value).

Ports
-----

- ``core_clk``, ``core_rst_n``.
- ``rxparse_rxclass_hdr_valid [NumPorts]``, ``_ready [NumPorts]``,
  ``rxparse_rxclass_hdr [NumPorts]`` (``ebt_rx_hdr_t``).
- ``regs_rxclass_req_valid``, ``_ready``, ``regs_rxclass_req``; ``rxclass_regs_rsp_valid``,
  ``rxclass_regs_rsp``.
- ``fm_all_func_cfg [NumFunc]``: enable, ``flr_active``, ``rxq_base``, ``rxq_count``.
- ``rxclass_rxbuf_cls_valid [NumPorts]``, ``_ready [NumPorts]``, ``rxclass_rxbuf_cls
  [NumPorts]`` (``ebt_rx_cls_t``).
- Addition to the interface specification: ``rxclass_rxbuf_defq [NumFunc]`` (10 bits, each
  function's RX_DEFQ, function-relative, as the receive buffer's page asks for). rxbuf needs it
  for the replicas it makes (each on its function's default queue); RX_DEFQ lives here.
- To and from rxclass_hash and rxem: the channels of the interface page, section "Classifier
  units" (``rxclass_hash_*``, ``hash_rxclass_*``, ``rxclass_rxem_*``, ``rxem_rxclass_*``).
  rxclass_hash and rxem also take ``fm_all_func_cfg`` (enable, ``flr_active``).

Filter
------

Entry (``ebt_filt_entry_t``, 125 bits): MAC, VLAN match flag, 12-bit VLAN ID, 64-bit function
map. An entry matches a frame whose destination MAC equals the entry's and, when the VLAN
flag is set, whose outer tag carries the entry's VLAN ID; with the flag clear it matches the
MAC with any tag or none. When a frame matches a VLAN-specific entry and a VLAN-agnostic one,
the specific entry wins.

Hashed part: ``Cfg.filt_hashed`` entries as ``filt_hashed / filt_ways`` sets of 4 ways (Dual
64 x 4, Compact 4 x 4). The set index is the destination MAC folded by XOR: bit i of the MAC
(bit 0 the least significant of the 48-bit number) goes into index bit i mod log2(sets). The
set is chosen by the MAC only, so the VLAN variants of one MAC share a set (and spill into the
CAM); this is what allows the VLAN-agnostic match with one set read. Each port has its own
copy of the set RAM (``ebt_ram_1r1w``, 64 x 500 bits on Dual); the command engine has a
single-port copy (``ebt_ram_1rw``). The valid bits are flops (256 on Dual), reset to zero.

Overflow CAM: ``Cfg.filt_cam`` entries (16 / 4) in flops inside ``ebt_rxclass_filt``, one
copy compared by every port pipeline and by the command engine in parallel. The common
``ebt_cam`` was not used: it matches the key exactly and has one lookup port, while the
filter needs the VLAN-agnostic match and three searches per cycle (two ports and the command
engine); with ``ebt_cam`` that would take five copies of the CAM.

Commands (FILT_CMD, PF only): the engine latches FILT_MAC_LO/HI and FILT_MAP_LO/HI, reads the
command copy of the set (cycle 1), compares the ways and the CAM slots and decides (cycle 2),
writes the set RAM copies, the valid bits or the CAM (cycle 3); FILT_CMD [31] busy is high for
those three cycles and a FILT_CMD write that arrives meanwhile is held on the register bus.

- add: an entry with the same MAC, VLAN flag and (if flagged) VLAN ID is updated in place
  (new function map, same slot); else the first free way of the set (priority encoder over the
  valid bits); else the first free CAM slot; else status 1 (full).
- delete: the same-key entry in the set or the CAM is invalidated; else status 2 (not found).
- FILT_CMD reads [31] busy, [17:16] status, [11:0] slot: set x 4 + way for the hashed part,
  ``filt_hashed`` + index for the CAM.
- A FILT_CMD write with both [0] and [1] set is an add; one with neither starts nothing and
  leaves status and slot as they were. The write is answered in the cycle after it is
  accepted, before the command has finished: software reads FILT_CMD until busy is low for the
  status and slot (section "Run-time changes" gives when frames see the change).

Lookup pipeline (per port)
--------------------------

=====  ==========================================================================================
stage  work
=====  ==========================================================================================
p0     header registered; set index; set RAM read; CAM compare; the CAM's first VLAN-specific
       and first VLAN-agnostic hit with their maps; Toeplitz input bits and type
p1     way compare; precedence (VLAN-specific ways, specific CAM hit, agnostic ways, agnostic
       CAM hit)
p2     map AND enabled functions (FN_CFG.enable); priority encoder; decision; the function's
       active copy and RSS_CTRL.enable; exact-match key and lookup valid (with the
       destination's ``flr_active``) registered. rxclass_hash, from p2's registers (frame
       valid, function map, Toeplitz input): the same enabled map, function and active copy,
       key RAM read of that copy (ten 32-bit RAMs, one per RSS_KEY word)
p3     rxclass_hash: Toeplitz, four partial XORs of 72 input bits each. rxem: exact-match
       lookup (bucket row read from the port's copy, CAM compare) of p3's key registers
p4     rxclass_hash: hash (XOR of the partials); indirection RAM read of the same copy (two
       entries per word). rxem: way compare, hit and action registered
p5     exact-match action (rxem's registers); RSS entry (rxclass_hash's hash register and
       the frame's copy of its indirection words); entry or default queue; range check
       against ``rxq_count``; absolute queue; the mark
p6     classification into the output FIFO (16 entries)
=====  ==========================================================================================

Decision: no hit: miss, counted in FILT_MISSES (both ports in one cycle counted), then with
RX_MISS = 1 the PF's default queue (func 0) or with RX_MISS = 0 drop. An enabled function is
one with FN_CFG.enable set; a function in its function-level reset is still one (section
"RSS key and table: shadow and active copies", its reset paragraph). A hit whose map has no
enabled function: drop (not a miss). Unicast destination (I/G bit clear) and exactly one
enabled function: that function; an exact-match hit acts first (section "Exact-match
five-tuple table": its queue, a drop, or the mark); else RSS when its RSS_CTRL.enable is set
and the frame is IPv4 or
IPv6, else its RX_DEFQ. Broadcast or multicast destination, or several enabled functions:
``replicate`` with the enabled map (rxbuf makes one replica per function on its default
queue; ``func``, ``qid`` and the hash are zero).

RSS: the Toeplitz hash over source address, destination address, then source and destination
ports for TCP and UDP frames that are not fragments (L3 only otherwise), with the function's
40-byte key (RSS_KEY word i holds bytes 4i..4i+3, byte 4i in [31:24]). The indirection entry
is selected by the hash's low log2(``Cfg.rss_table``) bits. ``hash_type`` and ``rss_hash`` are
reported when RSS chose the queue. An indirection entry or RX_DEFQ that is not below the
function's queue count is never used: the entry falls back to RX_DEFQ, and an out-of-range
RX_DEFQ drops the frame, so a misprogrammed table cannot steer into another function's
queues.

RSS key and table: shadow and active copies
-------------------------------------------

Every function has two copies of its key and indirection table, numbered 0 and 1, and an
active-copy bit (a flop per function, 0 after reset). Frames use only the active copy; the
other is the shadow.

- RSS_KEY[0..9] and RSS_IND[0..63] are the shadow. A write goes to the shadow copy only; no
  frame sees it until a commit. A read returns the shadow word: the value last written, or,
  when nothing was written since the last commit, the committed value (the shadow is
  refreshed from the new active copy after every commit, below). The active copy is not read
  through the registers; RSS_COMMIT [8] tells which copy is active.
- RSS_COMMIT (0x234) write with [0] set: the function's active-copy bit toggles at the end of
  the cycle in which the write is accepted, so the shadow becomes the active copy for every
  later frame in one cycle (rxclass_hash takes the bit from rxclass's register in the
  frame's p2, the cycle in which rxclass takes it). A write with [0] clear does nothing. The
  write is answered in the next cycle like every flop register: its answer means the switch
  has been made.
- Shadow refresh: after the switch the new shadow (the old active copy) is rewritten from the
  register image (below) with the committed contents, so that software can change a few words
  and commit again. It reads one key word and one indirection word a cycle and writes them one
  cycle later: ``max(rss_table / 2, 10)`` words (Dual 64, Compact 10), RSS_COMMIT [31] of the
  committing function busy in the ``words + 1`` cycles after the commit's acceptance (Dual 65,
  Compact 11). Each write reaches the port copies (in rxclass_hash) through the registers at
  rxclass's boundary, one cycle after the refresh makes it, so its first write into the copies
  is at the end of the third cycle after the commit, its last one cycle after busy has
  fallen. A frame that took the old copy in the commit's cycle reads its indirection entry in
  the second cycle after it (and its key in the commit's cycle), before that first write, so
  no frame reads a word of its copy after the refresh has begun to rewrite it.
- Wait rule (request not ready on the register bus; ``words = max(rss_table / 2, 10)``).
  An RSS_KEY or RSS_IND access of function ``f`` waits while ``f``'s own scrub is pending or
  runs, and while any refresh runs (at most ``words + 1`` cycles), so a write never meets the
  refresh. It never waits for another function's scrub: during that scrub the access takes
  the image and port write ports in its cycle and the scrub pauses for that cycle (its
  index does not advance, it writes nothing); the cycle after a pause belongs to the scrub
  (accesses wait one cycle), so a scrub walk lasts at most ``2 * words`` cycles. A scrub
  write and a bus write are never in the same cycle. An RSS_COMMIT write of ``f`` waits for
  ``f``'s own scrub and while any refresh or scrub runs; it starts before a pending scrub of
  another function, except right after a refresh, when one pending scrub goes first. As the
  register target takes one request at a time, no access pauses the scrub a waiting commit
  waits for, so beyond its own scrub a commit waits at most ``2 * words`` cycles (Dual 128,
  Compact 20) and any other access at most ``words + 1`` (Dual 65, Compact 11). RSS_COMMIT
  reads and RSS_CTRL are answered at once; RSS_COMMIT [31] reads high while the function's
  own refresh or scrub runs or is pending. A commit never has to be polled: the next shadow
  write simply waits for the refresh.
- RSS_CTRL.enable is not double-buffered: a single bit, it takes effect on its own (section
  "Run-time changes"). A function enabling RSS for the first time writes the shadow, commits,
  then sets the enable.

The register image (``ebt_rxclass_rss``): one single-port copy of every function's shadow
key (``NumFunc x 10`` words of 32 bits) and shadow table (``NumFunc x rss_table / 2`` words of
20 bits). Bus writes go to the image at the end of the acceptance cycle and to the shadow copy
of every port (rxclass_hash) one cycle later, through rxclass's write registers; bus reads of
RSS_KEY and RSS_IND are answered from the image (two cycles after acceptance), so they do not
use a port's lookup pipeline; the refresh reads the image. Every write into the port copies
(bus, refresh, scrub) takes the same one-cycle path, so their order is the order in which the
register side makes them, and no frame reads a shadow. So, from the cycle after the end of a
refresh or scrub until the next one starts, every port's shadow copy of every function equals
the image.

Function-level reset: while the function's ``flr_active`` is high, its RSS_KEY, RSS_IND and
RSS_COMMIT writes are answered and ignored and its RSS_CTRL.enable (its own setting) is held at
zero. The function stays in the maps: a frame whose single destination it is takes no
exact-match lookup and goes to its RX_DEFQ (RSS_CTRL.enable reads clear from the cycle after
``flr_active`` rises), and a replicated frame keeps its replica; rxbuf refuses each at
admission as a drop of the function and queue (cause FUNC_OFF, receive buffer page), so that it
is counted for the function, never as a port no-destination drop (an RX_DEFQ outside the
function's queue range still makes the frame one, as for any function). When ``flr_active``
rises the function's scrub is queued (functions in priority order, one at a time, each after
the running refresh or scrub): it sets the active-copy bit to 0 and writes zero into both
copies of the key and table in every port's tables and into the image: each cycle one
indirection word of both copies and of the image and one key word of the image, and in its
first two cycles the whole key of copy 0, then of copy 1, in every port's key RAMs (the port
copies one cycle later than the image, as every write into them): ``max(rss_table / 2, 10)``
cycles per function (Dual 64, Compact 10). After the reset both copies and the image read zero
and copy 0 is active. The scrub of a function ends at most
``2 * words + NumFunc * (3 * words + 1)`` cycles after its ``flr_active`` rises (Dual 12,480,
Compact 144): the running refresh or scrub (at most ``2 * words``), then for each scrub up to
its own, the functions' ahead of it included (at most ``NumFunc``), one refresh (``words + 1``)
and the scrub (at most ``2 * words``, accesses of other functions pausing it).
``rxclass_fm_scrub_busy[f]`` is high from the cycle ``flr_active`` of ``f`` rises until the
last cycle of its walk, and fm ends the function's reset only after it (function manager page,
"Reset length bound"); the walk's last write into the port copies, one cycle after its last
cycle, comes before any frame of the function can use RSS again (its RSS_CTRL.enable stays
clear until ``flr_active`` has fallen and software has written it). After the block's reset the
same scrub runs once for every function (Dual 4,096 cycles, Compact 40, without pauses);
meanwhile each function's RSS registers wait only for its own scrub (function 0's first, then
1, and so on), and a function whose scrub is done is served at once. RX_DEFQ, written by the
PF, survives the reset and PF writes to it take effect during it. The range check on every
indirection entry and default queue stays as a second guard.

Tables and memory, per port, in rxclass_hash (each port has its own copy, so both ports look
up in the same cycle):

============================ ============================== ====================================
RAM                          Dual                           Compact
============================ ============================== ====================================
key, 10 x ``ebt_ram_1r1w``   10 x 128 x 32 (copy, function) 10 x 8 x 32
indirection, 2 x 1r1w (one   2 x 4,096 x 20                 2 x 32 x 20
per copy)
============================ ============================== ====================================

and once, in the register image: key ``ebt_ram_1rw`` 640 x 32 (Compact 40 x 32), indirection
``ebt_ram_1rw`` 4,096 x 20 (Compact 32 x 20). Totals: Dual 409,600 bits in the two ports'
tables plus 102,400 in the image, 512,000 bits (one copy without the image would be 204,800),
plus 64 active-copy flops; Compact 3,840 + 1,920 = 5,760 bits (one copy: 1,920).
The key RAMs are addressed ``{copy, function}``, so a scrub writes the ten words of one copy
in one cycle; the indirection copies are separate RAMs, so a scrub writes both in one cycle
and the reset's length does not grow with the double buffer.

Run-time changes
----------------

The PF may add and delete filter entries, and every function may rewrite its RSS key and
indirection table (shadow and commit), RSS_CTRL and (through the PF) RX_DEFQ, while frames
are classified. Each frame reads each part of the state in one fixed cycle, counted from the
cycle ``H`` in which its header record is accepted (``rxparse_rxclass_hdr_valid[p]`` and
``rxparse_rxclass_hdr_ready[p]`` high, the classification time of the frame):

=========  =================================================================================
cycle      state read by the frame
=========  =================================================================================
H + 1      filter: set RAM copy, set valid bits, CAM entries and CAM valid bits, all sampled
           at the edge that ends the cycle (stage p0)
H + 3      function enables (``enable``, ``flr_active``), the function's active-copy bit and
           RSS_CTRL.enable, and the key of that copy (p2)
H + 4      exact-match table: the port's copy of the bucket row, the bucket's valid bits, CAM
           entries and CAM valid bits, all sampled at the edge that ends the cycle (p3)
H + 5      the indirection table of the copy taken in H + 3 (p4)
H + 6      RX_DEFQ, RX_MISS, ``rxq_base`` and ``rxq_count`` (p5)
=========  =================================================================================

A register write (RSS_CTRL, RSS_COMMIT, RX_DEFQ, RX_MISS) accepted in cycle ``A`` (request
valid and ready on the register bus, ``regs_rxclass_req_valid`` and ``_ready``) takes effect
at the end of ``A`` and is answered in ``A + 1``. A read of the state in cycle ``A + 1`` or
later sees the new value, a read in ``A`` or earlier the old one. So:

- RSS_COMMIT: a frame with ``H <= A - 3`` is classified wholly with the old key and table, a
  frame with ``H >= A - 2`` wholly with the new ones. Every frame whose header is accepted in
  the cycle of the answer or later uses the new copy. No frame mixes the two: the copy is
  chosen once, in ``H + 3``, for both the key and the table.
- RSS_CTRL: the new enable for ``H >= A - 2``, the old one for ``H <= A - 3``.
- RX_DEFQ or RX_MISS: the new value for ``H >= A - 5``, the old for ``H <= A - 6``.
- RSS_KEY and RSS_IND writes change no frame's classification (they write the shadow).
- An exact-match command whose table write is made at the end of cycle ``W`` (section
  "Exact-match five-tuple table") is seen by frames with ``H >= W - 3`` and not by frames with
  ``H <= W - 4``; ``W`` is at least 20 cycles after the EM_CMD write's acceptance.

Seen at the block's boundary (``ebt_nic``, instance ``u_rxclass``): the AXI4-Lite B of the
commit comes after rxclass's answer, so every frame whose header record rxclass accepts
after that B uses the new copy, and every frame whose header record was accepted before the
commit's AW was accepted uses the old one; frames in between use one of the two, wholly.

A filter command whose FILT_CMD write is accepted in cycle ``A`` (answered in ``A + 1``) writes
the set RAM copies with the set's valid bits, or the CAM slot with its valid bit, at the end of
``A + 2``, in one edge. A frame whose header is accepted in ``A + 2`` or later (from the cycle
after the answer) sees the table after the command; a frame accepted in ``A + 1`` or earlier
sees it before. An entry is written whole (its 125 bits in the set row, or the CAM slot) and
every part of the filter is read at one edge, so no frame sees part of an entry or part of a
command. A command answered full or not found changes nothing. An update in place changes the
function map of a live entry with the same rule.

Consequences for software:

- To move a function from one key and table to another, software writes the words it
  changes into the shadow (RSS_KEY, RSS_IND; the rest of the shadow already holds the active
  values) and writes RSS_COMMIT [0]. Frames use either the old key and table or the new ones,
  never a mix, and RSS stays enabled throughout. The driver writes the whole key and table
  and then commits.
- A filter change needs no such care: each frame sees the whole table before or after each
  command. Nor does an exact-match command: each frame sees an entry wholly before or wholly
  after it.

Exact-match five-tuple table
----------------------------

The exact-match table steers a known flow of a function to a chosen queue whatever its
hash, drops it, or marks its completions with a 32-bit value. It is looked up for every frame
whose filter decision is a single destination function (unicast hit on one enabled function,
the frames that RSS would steer), whose function is not in its function-level reset and
whose L3 type is IPv4 or IPv6, after the filter and before RSS; a miss falls through to RSS
and RX_DEFQ. Filter misses (the PF's default queue), replicated frames and frames
without IP are not looked up. The table is the unit rxem (``rtl/rxem``, top ``ebt_rxem``):
``ebt_rxem_table`` (table copies, lookup ports, command engine, hit counters, entries held,
function-level reset walk), ``ebt_rxem_regs`` (operand RAM, command loader, EM_* registers,
quotas), ``ebt_rxem_pkg.sv`` (key, entry and command layout, bucket hash). rxclass sends each
lookup from its registers and takes the result from rxem's registers; it forwards every
exact-match register request to rxem (interface page, section "Classifier units").

Key (``ebt_em_key_t``, 325 bits):

========== ====== ============================================================================
field      bits   value for a frame
========== ====== ============================================================================
func       6      the destination function chosen by the filter
tunnel     1      0; reserved for the tunnel feature (1: a tunneled frame, the fields below
                  then hold the inner five-tuple)
vni        24     0; reserved for the VNI of a tunneled frame
l3_type    2      1 IPv4, 2 IPv6 (frames without IP are not looked up)
l4_type    4      1 TCP, 2 UDP, 0 other or a fragment (any fragment, first included)
src_ip     128    source address, IPv6 whole, IPv4 in [31:0] with [127:32] zero
dst_ip     128    destination address, the same way
src_port   16     TCP or UDP source port, 0 when l4_type is 0
dst_port   16     destination port, 0 when l4_type is 0
========== ====== ============================================================================

The frame's key is taken from the same fields as the Toeplitz input (section "Lookup
pipeline"): l4_type is TCP or UDP exactly when the frame would be hashed with its ports. The
tunnel fields exist in every entry and in the bucket hash, always zero, so that the tunnel
feature, when it is built, fills them (and the addresses and ports with the inner ones)
without a change of the entry layout, the RAM width or the registers. While it is not built
every frame's key has them zero, so an entry added with them set matches no frame.

Action (``ebt_em_act_t``, 44 bits): type (2 bits: 0 queue, 1 drop, 2 mark, 3 queue and
mark), queue (10 bits, function-relative), mark (32 bits).

- queue: the frame goes to the entry's queue; an entry queue that is not below the function's
  queue count falls back to RX_DEFQ, and an out-of-range RX_DEFQ drops the frame (the range
  guard of RSS). ``rss_hash`` and ``hash_type`` are reported as RSS would report them.
- drop: the classification is a drop (``drop`` set, ``func`` the function; ``qid``,
  ``rss_hash`` and ``hash_type`` as without the entry), which rxbuf
  counts as a port no-destination drop (statistics page, cause NO_DEST), not for the
  function; the entry's hit counter counts it.
- mark: the queue is chosen as without the entry (RSS or RX_DEFQ); the completion carries
  the mark in ``rss_hash`` with ``hash_type`` 7 (host interface page, RX completion).
- queue and mark: both.

Every frame that matched an entry and is delivered (actions 0, 2, 3) has the completion flag
``em_hit`` (flags bit 12) set; the classification record carries it as ``em_hit``.

Place in the pipeline (per port; stages of section "Lookup pipeline"):

=====  ==========================================================================================
stage  exact-match work
=====  ==========================================================================================
p2     decision; the key (the single function and the five-tuple) and the lookup valid
       registered at the end of p2 in rxclass; looked up when the decision is a single
       destination not in reset (its ``flr_active`` sampled here) and the L3 type is IPv4 or
       IPv6
p3     lookup in rxem (cycle ``L = H + 4``), from rxclass's p3 key registers: bucket hash of
       the key, the port's copy of the entry RAM
       read, the CAM compared; the bucket's valid bits, the CAM entries and the CAM valid bits
       sampled at the end of ``L``
p4     way compare; hit, slot and action registered
p5     action applied: queue, drop or mark, together with the RSS entry and RX_DEFQ
=====  ==========================================================================================

The lookup uses stages that already exist, so the classification latency is unchanged
(8 cycles after acceptance, ``RX_CLS_LAT`` 16) and one header per cycle per port is still
sustained, lookups included: every port has its own copy of the entry RAM and compares the
CAM itself, as with the filter.

Organization and memory (configuration package: ``em_hashed``, ``em_ways``, ``em_cam``):

================================= =============================== ===========================
part                              Dual                            Compact
================================= =============================== ===========================
entry RAM, one row a bucket of 4  512 buckets x 4 ways = 2,048    16 x 4 = 64 entries
entries of 369 bits (1,476 bits)  entries                         
copies of the entry RAM: one      3 x 512 x 1,476 bits            2 x 16 x 1,476 bits
``ebt_ram_1r1w`` per port (read
by the port, written by the
engine), one ``ebt_ram_1rw``
(the engine's)
valid bits (flops)                2,048                           64
overflow CAM (flops)              8 entries                       4 entries
hit counters, per port: a         2 x 2 x 2,056 x 32 bits         2 x 68 x 32 bits
``ebt_ram_1r1w`` (the port's
read-modify-write) and its
mirror (read by the engine)
fresh bits, per port and slot     4,112                           68
(flops)
command operands per function     1,024 x 32 bits (16 words each) 64 x 32 bits
(``ebt_ram_1rw``), with a valid   and 896 valid flops             and 56 valid flops
bit per word (flops)
================================= =============================== ===========================

Totals: Dual 2,267,136 + 263,168 + 32,768 RAM bits and about 11,000 flops (valid bits,
fresh bits, CAM, quotas, counts, statuses, word valid bits); Compact 47,232 + 4,352 + 2,048 RAM bits. The
per-port copies are the price of a lookup per cycle per port; every command write goes to
every copy at the same edge.

Bucket: an H3 hash of the whole key (every key bit XORs a fixed constant of the bucket
index width into the index; the constants come from a 32-bit maximal-length LFSR stepped
once per key bit from a fixed seed, computed at elaboration). The function is part of the
hash, so one five-tuple of several functions spreads over several buckets. A key is held at
most once, in its bucket or in the CAM.

Lookup: a lookup in cycle ``L`` reads the bucket row from the port's copy and samples the
row's valid bits, the CAM entries and the CAM valid bits at the end of ``L``; it compares the
four ways in ``L + 1`` and gives hit, slot and action registered at the end of ``L + 1``
(used in ``L + 2``, stage p5). Slots: ``4 * bucket + way`` for the buckets, ``em_hashed +
index`` for the CAM.

Hit counters: each port counts its own hits in its counter RAM: read in ``L + 2``, written
with the value plus one in ``L + 3``; a read of the counter written in the same cycle takes
the written value (forwarding), so a port's hits on one entry in consecutive cycles are all
counted. Each write goes to the port's mirror RAM too. An add sets the new slot's fresh bit
of every port at the edge that writes the entry; a port's read of a fresh slot counts from
zero and clears the bit, and the engine reads a fresh slot as zero, so no clearing write is
needed. The count of a slot is the sum of the ports' counts (wrapping at 2^32). A frame that
could still hit the slot's previous entry has had its counter written before the slot can be
reused (a delete or a walk is at least 13 cycles, the operand load, before the next add's
write; a hit's counter is written at most 3 cycles after its lookup).

Commands. Operands, per function, in the function region of its page (the operand RAM):
EM_KEY_SRC[0..3], EM_KEY_DST[0..3], EM_KEY_PORT, EM_KEY_TYPE, EM_KEY_VNI, EM_ACT,
EM_MARK (register page). An EM_CMD write starts a command with ``[30:28]`` op: 1 add, 2
delete, 3 query, 4 counter read (other values start nothing and leave status and slot as
they were); ``[25:20]`` the owning function, used on the PF's page only (on another page the
owner is the page's function); ``[11:0]`` the slot of a counter read. The issuing page's
operands are used (on the PF's page the PF's, whatever the owner) and its results written
(EM_ACT and EM_MARK by a query, EM_COUNT by a counter read). EM_CMD reads ``[31]`` busy (the
page's command accepted and not finished), ``[18:16]`` status, ``[11:0]`` slot of the page's
last command.

One command runs at a time in the block: an EM_CMD write that arrives while a command of any
function is in progress (from its EM_CMD write to its busy low) waits on the register bus; a
command whose load ends while a walk is pending or runs waits in the engine until the walk
has ended (its page reads busy meanwhile: up to about 2,100 cycles on Dual behind two walks,
see below); an operand access waits while the loader uses the operand RAM (the 13-cycle
load, the result write). Statuses:

====== ============ ==========================================================================
status name         when
====== ============ ==========================================================================
0      done         add placed (slot), delete removed (slot), query found (slot; EM_ACT and
                    EM_MARK written with the entry's action), counter read (EM_COUNT written)
1      full         add: no free way in the bucket and no free CAM slot, or the owning
                    function holds its quota (EM_QUOTA) already
2      duplicate    add of a key present (nothing changes; slot of the entry present)
3      not found    delete or query of a key not present; counter read of an empty slot or
                    of a slot past the table
4      not owned    counter read by a function other than the PF of a slot whose entry belongs
                    to another function; any command whose owning function is in its
                    function-level reset
====== ============ ==========================================================================

Delete and query act on the owner's key only (the key's ``func`` is the owner), so a
function can reach only its own entries; the PF reaches any function's by naming it.

Command steps: the loader reads the 13 operand words of the issuing page (one per cycle,
14 cycles) into a command record (``ebt_em_cmd_t``) and hands it to the engine; the engine
reads the bucket row from its own copy (and samples the valid bits), decides in the next
cycle (way compare, CAM compare, first free way by priority encoder over the row's valid
bits, else first free CAM slot, quota), and in the next cycle writes the row with the new
entry replacing its way (the RAM has no write mask; no other command can change the row in
between) to every copy, together with its valid bit and the slot's fresh bits, or writes the
CAM entry with its valid bit, in one edge; a delete clears the valid bit alone (at the end of
the decision cycle). A counter read reads the slot's counter from every port's mirror in the
cycle after the decision. The table's response (``ebt_em_rsp_t``) carries a count only for
a counter read answered done (zero otherwise); its action is meaningful for a query answered
done only.
The loader writes the results into the page's operand words
(query: EM_ACT, EM_MARK; counter read: EM_COUNT), then busy falls. The EM_CMD write reaches
rxem's register target two cycles after rxclass accepts it (the forwarding register, then
rxem's request register), and the loader starts there. From the EM_CMD write's acceptance by
rxclass to busy low: at most 24 cycles when the engine is idle.

Atomicity under traffic: an entry is written whole at one edge (every copy of the row and
the valid bit, or the CAM slot and its valid bit), and a lookup samples row, valid bits and
CAM at one edge, so a frame sees an entry wholly before or wholly after a command: a lookup
in cycle ``L`` sees every command write made at the end of ``L - 1`` or earlier and none made
later (section "Run-time changes": the frame of header ``H`` looks up in ``H + 4``).
Software sees: a frame whose header record is accepted before the EM_CMD write is accepted
sees the table before the command; a frame accepted after EM_CMD reads busy low sees it
after.

Quota: EM_QUOTA (PF region, FSEL): the most entries the function may hold (reset 0: a
function holds none until the PF assigns it, the PF included). EM_USED (PF region, FSEL,
read-only): entries held. Quotas may add up to more than the table; an add beyond the free
space is full. A quota lowered below the entries held removes none; adds are refused until
deletes bring the count below it. EM_QUOTA is the PF's assignment and survives a
function-level reset.

Function-level reset (the scrub of the exact-match state): when the function's ``flr_active``
rises,

- its entries: a walk is queued. A walk starts when the engine is idle and takes every
  function whose walk is pending at its start: it clears their CAM entries in its first
  cycle, then reads every bucket row of the engine's copy (one row in two cycles) and clears
  the valid bits of the row's entries of those functions, and clears their EM_USED at its
  end: Dual 512 rows in 1,024 cycles, Compact 16 rows in 32. A function whose reset starts
  during a walk waits for the next one, so its entries are gone at most about
  ``2 * 2 * Buckets + 30`` cycles after its ``flr_active`` rises (Dual 2,078, Compact 94).
- its operands and results: every operand word has a valid bit (flops, 14 per function),
  cleared by the block's reset and held clear while the function's ``flr_active`` is high;
  a word whose bit is clear reads zero and is loaded as zero by a command, so the words read
  zero from the first cycle of the reset without a walk of the RAM. Its EM_CMD busy, status
  and slot are cleared.
- while ``flr_active`` is high its EM_CMD and operand writes are answered and ignored, and
  none of its frames is looked up (its ``flr_active`` is taken in p2, ``H + 3``, with the
  enables): an entry's drop would make the frame a port no-destination drop, where rxbuf
  refuses it as a drop of the function (FUNC_OFF). A command of another
  function (or of the PF) naming it as owner answers not owned.

``rxclass_fm_scrub_busy[f]`` is also high while the function's walk is pending or runs, so fm
ends the reset only after the function's entries are deleted (function manager page, "Reset
length bound"; the bound above is below the RSS scrub's, which runs at the same time). After
the block's reset every entry, word and fresh valid bit is zero, and no walk runs.

Counter read: EM_COUNT (function region, read-only) holds the hits of the slot named by the
page's last counter read: every frame of any port that matched the entry since it was added,
drops included, wrapping at 2^32. A counter read under traffic returns a count between the
counts at the EM_CMD write's acceptance and at busy low. The hit counters are not part of the
statistics unit and are not scrubbed (a new entry's counter starts from zero).

Assertions (``ebt_rxem_table_chk``, bound by ``ebt_rxem_table_bind``): a lookup's result
comes two cycles after it; a command is taken only while the engine is ready and answered by
one done pulse; no command is answered and none is taken while a walk runs; no function's
EM_USED exceeds the table. ``ebt_rxem_regs_chk`` (bound by ``ebt_rxem_regs_bind``): a
command handed to the table stays valid and unchanged until it is taken; a response comes
only for a command in progress; a held register request is taken only while it may proceed,
and no request arrives while one is held; an operand read is answered two cycles after it is
taken, any other request one cycle after. ``ebt_rxem_chk`` (bound by ``ebt_rxem_bind``, on
the unit's boundary): a request arrives only while none is outstanding and every answer
closes the one outstanding; each port's result comes two cycles after its lookup, whose key
is known; a function's walk busy rises only after its ``flr_active``.

Verification of the table: ``dv/unit/rxclass_em`` (Dual) and ``rxclass_em_compact``,
testbench ``tb_rxclass_em`` on ``ebt_rxem_table`` alone (its lookup and command interfaces),
with a model in the testbench written from this section: the
bucket hash computed bit by bit from its LFSR definition, placement, statuses, quotas, the
hit counters and the walk. Directed: every status (query and delete not found, add, duplicate,
query with the action, counter read by the owner, by another function (not owned) and by the
PF, an empty and an out-of-range slot), the same five-tuple for two functions, a quota of two,
one bucket filled through the CAM to full, a CAM slot and a way freed and taken again. Then
lookups on every port in 7 of 8 cycles (pool of entries and misses) with every result (hit,
slot, action) exact and every counter read exactly after the lookups drain; 1,500 random
commands of random functions under lookups (a lookup of the key that the command in flight
changes may give the result before or after it, never the one before once one after has been
seen; counter reads under traffic between the counts before and after the command); a
function-level reset under traffic with entries of the function in the buckets and in the
CAM: every such key queried not found afterwards, EM_USED zero, the other functions' counters
exact; one key deleted and added again with another action 40 times while every port looks
it up in 7 of 8 cycles (a lookup in the cycle of the add's write must not see the deleted
entry's action); every response's count zero unless it is a counter read answered done.

In the classifier's test (``dv/unit/rxclass``, ``rxclass_compact``, section "Verification")
the staged model holds a table model (entries by key, written when a command has finished,
with the traffic drained around each command) and takes it in ``H + 4``: through the
registers, a quota of three then four, adds by the owner and by the PF for the owner (IPv4
TCP with action queue, IPv6 UDP with mark, an IPv4 fragment with drop, IPv6 TCP with queue
and mark), the fourth add full at the quota, a duplicate with the present entry's slot,
EM_USED; frames of the four flows and of a flow one port apart (a miss) on every port, every
classification exact (queue, drop, mark and hash type 7, ``em_hit``); queries by the owner
and the PF with EM_ACT and EM_MARK, another function's query of the same tuple not found;
counter reads by the owner and the PF exact, by another function not owned, past the table
and of an empty slot not found; delete, delete not found, re-add with an out-of-range queue
(RX_DEFQ) whose counter starts from zero; a function-level reset: operand words zero at
once, ``rxclass_fm_scrub_busy`` high until the walk ends, EM_USED zero, EM_QUOTA kept,
EM_CMD zero, every entry then not found and every frame as RSS says; every status reached.
Not tested at this level: commands under traffic with exact boundary frames (the table's
own test covers the ordering), the walk meeting a command in the engine.

Run with the table in the pipeline: ``make build/unit/rxclass_em/result``,
``rxclass_em_compact``, ``rxclass`` and ``rxclass_compact``, seed 1, pass (other seeds not
run; 14,092 lookups checked in the table's test on Dual, 29,705 on Compact); the top-level
register test em_regs passes on both (``dv/tests/run_test.sh em_regs CFG 1``). Planted
faults, each in a copy of the tree, on Compact: a lookup taking the bucket's valid bits from the cycle after the row read
(caught by the delete and re-add of one key: the deleted entry's action seen), a counter
read run for a slot not owned (caught: the response's count must be zero), the walk's CAM
clear with the valid bit OR'd instead of AND'd (caught: other functions' CAM entries lost).
Sampling the engine's copy of the row's valid bits a cycle later than its row read is
equivalent (no write of the valid bits can fall between the read and the decision); it was
not proved with eqy. Not run: synthesis and timing of the table, a reset of the block under
traffic, top-level tests with entries (test plan).

Tunnel offload (specification, not yet built)
---------------------------------------------

Inner hashing of VXLAN and GENEVE frames, the per-function hash-type enables, the exact-match
key of a tunneled frame, and the planned registers of the tunnel feature (receive parser and
completion included). The header record's tunnel fields come from the receive parser (its
section of the same name); formats are in the host interface page, section "Tunnel offload
fields (specification, not yet built)". Nothing of it is in the RTL or in the register map
yet: the registers below join ``sw/ebt_regmap.toml`` (and so the generated register page,
header and RTL constants) when they are built, not before.

Planned registers
  ============ ================= ====== ======================================================
  offset       name              access fields
  ============ ================= ====== ======================================================
  0x930 + 4 p  TUN_PORT[p]       RW     PF region, per Ethernet port p: [15:0] UDP
                                        destination port of VXLAN (reset 4789), [31:16] of
                                        GENEVE (reset 6081); 0 turns recognition of that
                                        type off on the port. Compact: TUN_PORT[1] reads
                                        zero and ignores writes
  0x238        RSS_TYPES         RW     function region: hash-type enables, [0] IPv4, [1]
                                        IPv4 TCP, [2] IPv4 UDP, [3] IPv6, [4] IPv6 TCP, [5]
                                        IPv6 UDP (reset 0x3F, the built hashing), [8]
                                        inner: hash a tunneled frame over its inner headers
                                        (reset 0)
  0x23C        RX_TUN_CTRL       RW     function region: [0] tunnel completions: complete a
                                        recognised tunneled frame in the tunnel layout (reset
                                        0: the plain layout, as built)
  ============ ================= ====== ======================================================

  All three are flops in ``ebt_rxclass_regs``, answered one cycle after acceptance like
  RSS_CTRL. TUN_PORT drives ``rxclass_rxparse_tun_port [NumPorts]`` (the parser samples it
  once per frame, in its recognition stage; a change applies to whole frames); it is the
  PF's port setting and survives every function-level reset. RSS_TYPES and RX_TUN_CTRL are
  the function's own: its function-level reset returns them to their reset values (while
  ``flr_active`` is high they read as their reset values for its frames and its writes are
  ignored, as for RSS_CTRL). RX_TUN_CTRL leaves rxclass as a flop array
  ``rxclass_rxdma_tun_cmpl [NumFunc]``, read by rxdma when it builds a completion (for a
  replica, that of the replica's function): a frame in flight when it changes completes in
  either layout, and the completion's ``tun_type`` tells the driver which.

Hash-type enables and inner input selection
  For a frame steered by RSS (unicast hit on one function with RSS_CTRL.enable, as built)
  the tuple is chosen in two steps with the function's RSS_TYPES:

  1. Layer: the inner headers when the frame is tunneled (``tun_type`` != 0 in the header
     record), RSS_TYPES [8] is set and the inner L3 type is IPv4 or IPv6; else the outer
     headers (those of a plain frame).
  2. Type within the layer: TCP or UDP, not a fragment, with the enable of its L3 and L4
     pair (bits 1, 2, 4, 5): source and destination address, then source and destination
     port; else the L3 enable (bits 0, 3): addresses only; else no hash: ``hash_type`` 0,
     ``rss_hash`` 0 and the frame goes to the function's RX_DEFQ (range-checked as built).
     The enables apply to the layer chosen in step 1; there is no fall-back to the other.

  ``hash_type`` reports the tuple: 1 to 6 as built, 8 + that code for an inner tuple (host
  interface page). The reset value 0x3F with [8] clear gives the built design's hashing for every
  frame, a tunneled one included (its outer UDP 4-tuple, whose source port carries the
  inner flow's entropy).

Pipeline change
  p0 builds two Toeplitz candidates instead of one (outer and inner: the input bits of up
  to 288 bits each, with the L3/L4 types and fragment flag that decide the type); they
  travel through p1 and p2 (288 more bits per stage). p2 reads the function's RSS_TYPES
  with the same one-hot select that reads its active-copy bit and RSS_CTRL.enable (in
  ``H + 3``). A new stage p2a selects the layer and masks the ports and the type by the
  enables; the key RAM read moves from p2 to p2a (its address registered at the end of
  p2), so the key and the selected input meet in p3 as built. Classification is 9 cycles
  after acceptance (8 as built), under ``RX_CLS_LAT`` (16); one header per cycle per port is
  still sustained. In the table of "Run-time changes" RSS_TYPES is read in ``H + 3`` with
  RSS_CTRL (the new value for ``H >= A - 2``), the key in ``H + 4``, the indirection table
  in ``H + 6`` and RX_DEFQ, RX_MISS and the queue range in ``H + 7``; the copy is still
  taken once, in ``H + 3``, for key and table.

Filter, replication and exact match
  The MAC/VLAN filter matches the outer destination MAC and outer tag, as built (the inner
  addresses belong to the overlay); replicas of a tunneled broadcast or multicast frame go
  to each function's RX_DEFQ without a hash. The exact-match key of a tunneled frame, when
  the function's RSS_TYPES [8] is set and the inner L3 is IPv4 or IPv6, has ``tunnel`` = 1,
  ``vni`` from the record and the inner five-tuple; else ``tunnel`` = 0, ``vni`` = 0 and the
  outer five-tuple, as reserved in "Exact-match five-tuple table". A marked frame reports
  ``hash_type`` 7 in either layout.

Resources and timing
  Per port: 288 bits more in p0 to p2, one stage p2a (about 330 flops with the type and
  control), the RSS_TYPES array (64 x 7 flops) and RX_TUN_CTRL (64 flops) once, TUN_PORT
  (2 x 32 flops). p2 gains no logic on its critical path (the RSS_TYPES read shares the
  existing one-hot select); p2a is a 2:1 multiplexer of 288 bits and the type masks.

Unit test to add (``dv/unit/rxclass``, ``rxclass_compact``)
  ``rxclass_model_pkg`` gains the layer and type selection and the hash-type codes. The
  Toeplitz vectors of the receive-side scaling specification applied to an inner tuple (the
  hash must equal the vector's whatever the outer headers); every RSS_TYPES bit alone and
  cleared alone on plain and tunneled records of each L3/L4 pair, fragments, inner L3 none
  (outer tuple used); the default queue when no type applies; RSS_TYPES and RX_TUN_CTRL
  scrubbed by a function-level reset; RSS_TYPES changed under traffic in the staged model
  of the run-time phase (read cycle ``H + 3``); TUN_PORT reset values, per port, read back.

Registers
---------

One request at a time. Flop registers (RSS_CTRL, RSS_COMMIT, RX_DEFQ, RX_MISS, FILT_*,
FILT_MISSES) answer one cycle after acceptance; RSS_KEY and RSS_IND writes too (they are
written into the image at the end of the acceptance cycle, into the port copies one cycle
later). RSS_KEY and RSS_IND reads are answered from the image two cycles after acceptance. RSS_KEY, RSS_IND and
RSS_COMMIT accesses wait by the wait rule of section "RSS key and table: shadow and active
copies". RSS_COMMIT reads ``[31]`` busy (the function's own refresh or scrub) and ``[8]`` the
function's active copy, other bits zero. RSS_IND reads ``{entry 2w+1, entry 2w}`` in [25:16]
and [9:0]; Compact has words 0..7, higher words read zero and ignore writes. FILT_MAC_HI keeps bits
[28:0]. FILT_MISSES wraps at 2^32.

Exact-match registers (``ebt_rxem_regs``, in rxem): rxclass accepts the request like any
other, forwards it from a register in the next cycle and answers one cycle after rxem's
answer; meanwhile it accepts no other request. rxem holds the request from the cycle after
the forward until it may proceed and takes it then: an operand access waits while a command's
load or result write uses the operand RAM, an EM_CMD write while another command is in
progress. The operand words (EM_KEY_*, EM_ACT, EM_MARK) and EM_COUNT are words of the operand
RAM: writes are answered by rxem one cycle after it takes them, reads two cycles after.
EM_CMD, EM_QUOTA and EM_USED are flops (or the table's counts), answered one cycle after
rxem takes them. Without waiting, a write or a flop read is answered on the register bus four
cycles after rxclass accepts it and an operand read five cycles after. The operand words keep
all 32 bits written (a read returns them); a command uses only the fields the register page
lists. Every exact-match access of the PF region and of the function region goes through this
register side; the rest of the register target is as above.

Units
-----

Single-25G Compact is laid out unit by unit, each unit under the 60,000 cells of a unit
layout (implementation page, "Size of Single-25G Compact"). With the exact-match table in
it, the classifier was one unit of 105,610 cells (commit fa509fe). Its parts synthesized
alone on Compact (``make synth SYN_CFG=compact SYN_UNIT=<module without ebt_>`` on commit
37e5d9f, the cell counts of the flow's synthesis; the flow's timing step of a part stops on
the constraints, whose clock and reset ports are the units'):

============================ ======= ====== ====== ===================================
part                         cells   flops  macros what
============================ ======= ====== ====== ===================================
``ebt_rxclass_lookup``       59,147  7,943  0      pipeline of the port: filter set copy,
                                                   RSS key and indirection copies in
                                                   flops, Toeplitz, output FIFO
``ebt_rxclass_em``           29,804  4,123  68     exact-match table: entry RAM copies,
                                                   CAM, compares, counters, engine
``ebt_rxclass_em_regs``      3,148   658    2      exact-match operand RAM and loader
filter engine, RSS register  13,511  2,816  2      by difference from the whole unit
side, register target
============================ ======= ====== ====== ===================================

Taking the table out alone would have left about 72,000 cells in rxclass. The classifier is
therefore three units, cut at pipeline registers that already existed (p2's, p4's hash, the
exact-match result's) and at one that is new, the exact-match key registered at the end of
p2 (it was formed in p3 from p3's registers):

- ``rxclass``: header input, filter lookup (p0, p1), decision (p2), the exact-match key
  register, queue selection (p5), output FIFO (p6), the filter command engine, the register
  target and the RSS register side (image, active-copy bits, refresh, scrub), and the
  registers of the writes into the RSS copies.
- ``rxclass_hash``: every port's RSS key and indirection copies, the Toeplitz hash (p3, p4)
  and the indirection read; it repeats p2's choice of function and copy from p2's
  registers and the same enables and active-copy bits, so that its key read stays in p2.
- ``rxem``: the exact-match table and its register target.

The pipeline keeps its cycles: the key read of p2, the lookup of p3 and the results of p5 are
where they were. What the cut adds: every write into the RSS port copies is one cycle later
than the register side makes it (section "RSS key and table: shadow and active copies"),
and an exact-match register access is answered three cycles later than when the table was
inside rxclass (forwarding register, rxem's request register, rxem's answer register;
section "Registers"); a command's table write is two cycles later (section "Run-time
changes"). rxclass's register target still takes one request at a time.

Latency and throughput
----------------------

Classification 8 cycles after the header record is accepted (written at p6, readable the next
cycle), under ``RX_CLS_LAT`` (16). ``hdr_ready`` depends only on a registered count of frames
in flight plus the output FIFO level (register accesses never take a pipeline slot): one
header per cycle per port is sustained, both ports in the same cycle, as each has its own table
copies (the RSS copies in rxclass_hash, the exact-match table in rxem: section "Exact-match
five-tuple table"). Measured
(``make build/unit/rxclass/result``): 500 headers per port back to back, no stall, every
classification within 16 cycles, with the exact-match table in the pipeline and empty.

Assertions
----------

``ebt_rxclass_lookup_chk`` (per port): output valid and payload stable until accepted; a
replicated classification has a non-empty map and is not a drop; the output FIFO never refuses
a push. ``ebt_rxclass_chk``: a filter command starts only while the engine is idle;
responses answer accepted requests, one at a time. ``ebt_rxclass_hash_chk``: a frame's map
and Toeplitz input are known when valid; a key or indirection write is known and names a
function and word of the configuration; a port reads at most one indirection copy per
cycle. ``ebt_rxclass_rss_chk``: a refresh and a
scrub never run together; no bus write of the RSS tables is accepted while either runs; a
refresh never starts while a scrub is pending; every refresh ends ``words + 1`` cycles after
its commit.

Verification
------------

Tests ``dv/unit/rxclass`` (Dual, two ports) and ``dv/unit/rxclass_compact``, testbench
``tb_rxclass`` with ``rxclass_model_pkg``, on the three units connected as in ``ebt_nic``
(``ebt_rxclass``, ``ebt_rxclass_hash``, ``ebt_rxem``): a bit-serial Toeplitz model, the filter table
model, the placement rule and the decision rules above.

- Toeplitz: the model against the verification key and the IPv4 and IPv6 vectors (with and
  without ports) of the receive-side scaling specification (Microsoft, "Receive-Side
  Scaling", section "Verifying the RSS Hash Calculation"); then the unit with that key
  against the model on those tuples, on every port, with fragments hashed over L3 only.
- Out-of-range indirection entry, RSS disabled.
- Filter: one set filled, CAM overflow, table full (status 1), delete of a way and of a CAM
  slot, delete not found (status 2), re-add into the freed way and slot, update in place;
  every status and slot checked; lookups of every entry on every port.
- VLAN-specific against VLAN-agnostic entries, broadcast with a disabled function removed,
  VLAN-specific multicast, unicast to a disabled function only (drop), unicast with two
  functions (replicate).
- Misses to the PF's default queue and dropped, FILT_MISSES.
- Random traffic (3,000 headers per port, random MACs from the configured set and unknown
  ones, random L3/L4, fragments, VLANs, random keys and tables, random RSS enables) with
  input gaps and output back-pressure on every port at once, with RSS_KEY and RSS_IND reads
  checked during the traffic.
- Sustained phase: one header per cycle on every port, no stall, latency <= 16.
- RSS tables read zero after reset; a function-level reset keeps the function as the
  destination of its frames (on its RX_DEFQ, RSS held off), clears RSS_CTRL and scrubs the
  key and table; RX_DEFQ, set to the function's last queue before the reset, reads back
  unchanged, a PF write during the reset takes effect, and the frames during and after the
  reset (RSS off) must reach that queue.
- A function in reset as a destination: entries of unicast to it alone, to it and another
  enabled function, to it and a disabled function, multicast to it alone and to it and
  another; frames to each, to broadcast, to a disabled function alone and misses, before,
  during and after its reset. Its RSS (onto queue 1) and three exact-match entries (queue,
  drop, mark) act before the reset; during it every frame of which it is the single
  destination goes to RX_DEFQ without an exact-match action, the others are replicated with
  it in the map. Its reset starts two cycles after a disabled function's, whose exact-match
  walk then runs, so its entries are still in their buckets when its frames are looked up
  (at least ``2 * Buckets`` cycles); the test requires such lookups (6 on Compact, 12 on
  Dual).
- Shadow and commit: shadow writes change no classification until RSS_COMMIT; reads return
  the shadow; after a commit the shadow reads the committed values and a partial rewrite
  (one key word, one table word) plus a commit gives the old copy with those words changed;
  RSS_COMMIT [8] toggles per commit and [31] is high during the refresh; writes to a
  function in reset are ignored; after a function-level reset both copies read zero and copy
  0 is active.
- Run-time changes under traffic (section "Run-time changes"): with headers on every port
  (gaps, back-pressure), a register thread issues filter adds and deletes (a set filled and
  spilled into the CAM, full, not found, updates in place, re-adds of freed slots), RSS_KEY
  and RSS_IND word rewrites (aimed at the function and the indirection word in use),
  RSS_CTRL and RX_DEFQ changes. The model is staged: a monitor of the register bus applies
  each write in the cycle it becomes visible (acceptance + 1, a filter command at
  acceptance + 3) and each frame takes each part of the state in its read cycle from the
  table above, so every classification is checked exactly. RSS rewrites are shadow writes
  of whole or partial keys and tables followed by commits, with the model holding both copies
  and the active bit per function; a frame takes the copy in ``H + 3`` and its key and table
  from that copy. The test counts frames that read a part of the state in the last cycle
  before a change that alters what they read, or in the first cycle after it, for the filter
  and the commit, and fails when any count is zero. Every command status and a CAM placement are
  required in this phase too.

The model of the other sections is the same staged model; between their changes the traffic
drains, so there the timing does not matter.

Seeds 1 to 4 pass on both configurations with a function in reset kept as a destination
and its exact-match lookup skipped; on the classifier of commit fa509fe, which takes such a
function out of the maps, both configurations fail in the function-level reset section (its
frames classified as drops), and a copy that looks up a function in reset fails the
destination section (Compact seed 1: a queue entry's and a drop entry's action on frames of
the function in reset). The p1 of commit 939424b, which reads the CAM function
maps one cycle after the hit bits (an in-place update of a CAM entry then reaches frames one
cycle before every other change), fails the run-time phase; so does a command engine that
writes the set RAM one cycle after the valid bits (a frame then sees a valid way with its old
entry). Five hand-made one-line faults were each caught:
precedence of VLAN-specific entries, Toeplitz key window off by one bit, miss counter losing
a port's miss in a shared cycle, indirection range check off by one, and an add that does not
find a same-key CAM entry (caught by the in-place update of a CAM entry).

With the double-buffered RSS state, seeds 1 to 4 pass on both configurations (``make
build/unit/rxclass/result``, ``rxclass_compact``; the simulator binary run with
``+seed=N``). Boundary frames of the run-time phase: filter 13 to 28 old and 10 to 24 new,
commit 7 to 11 old and 4 to 11 new over 80 to 91 commits on Dual; filter 3 to 8, commit 4 to
10 old and 5 to 8 new over 105 to 139 commits on Compact. Eight one-line faults, each in a
copy of the tree, fail the Compact test: the indirection copy chosen in p4 from the current
active bit instead of the one taken in p2 (two forms), shadow writes into the active copy,
the refresh written into the active copy, writes of a function in reset not ignored, a scrub
that clears only key copy 0, only indirection copy 0, and RSS_CTRL read in p5 again.

With the classifier as three units (section "Units"; the testbench connects ``ebt_rxclass``,
``ebt_rxclass_hash`` and ``ebt_rxem`` as ``ebt_nic`` does), seeds 1 to 4 pass on both
configurations (commit 29aa3b6); seed 1: 9,811 classifications checked on Compact, 9,827 and
9,797 on Dual's two ports, boundary frames filter 7 old and 9 new, commit 2 and 2 over 110
commits (Compact), filter 28 and 29, commit 2 and 2 over 93 commits (Dual), 6 and 12 lookups
of the function in reset while its exact-match entries were held. ``rxclass_em`` and
``rxclass_em_compact`` pass on the renamed table. Two one-line faults on the new boundaries,
each in a copy of the tree, fail the Compact test: the hash unit taking the active-copy bits
one cycle late (7 classifications wrong in the run-time phase, around commits), and rxem
answering an operand read one cycle after taking it, before the RAM word (EM_ACT and EM_MARK
after a query read zero).

Timing (slow corner, before placement; implementation page, "Units of Single-25G Compact
alone"): Compact ``make synth SYN_CFG=compact SYN_UNIT=<unit> SYN_THREADS=1`` on commit
1e991dc: rxclass 44,292 cells (9,696 flops, 2 macros), +691.9 ps as synthesized and +587.6 ps
after fanout buffering; rxclass_hash 41,887 cells (4,647 flops), +1,214.5 ps and +1,142.6 ps;
rxem 33,250 cells (4,872 flops, 70 macros), -1,849.4 ps as synthesized (an unbuffered fanout)
and +738.7 ps after buffering. The three units are not synthesized on Dual; the classifier as
one unit (commit e0556be, ``make synth SYN_CFG=dual SYN_UNIT=rxclass SYN_THREADS=2``) met by
+423.7 ps after buffering.

Not tested: reset under traffic, a function-level reset arriving during the reset scrub; a
function-level reset arriving during a refresh (the scrub then waits for the refresh) is made
only by the top-level test flr_rss_refresh (:doc:`verification`), no unit test. The filter set
index hash is not a good spread for MACs that differ only in bits that
fold together; no distribution test was run.
