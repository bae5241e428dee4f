Test plan
=========

Features of ``ebt_nic`` as the requirements and the specification pages state them, how the
top-level testbench (:doc:`verification`) checks each, and which test does it. "not yet"
marks a feature or corner case that no top-level test covers today. Unit tests of single
units are listed on the units' own pages.

Features
--------

================================================ ============================================ ==================
feature                                          check                                        test
================================================ ============================================ ==================
register access, page per function               every access answered OKAY where expected    all
PF-reserved region SLVERR from a non-PF page     host expects SLVERR                          regs_access
page above the function count DECERR             not addressable in either configuration      not testable
queue setup sequence, Q_STATUS.enabled           polled before use                            all
queue disable and drain (Q_STATUS.drained)       polled after disable                         tx_error
doorbell ownership (foreign queue ignored,       DB_DROPPED count, no traffic                 regs_access,
counted)                                                                                      db_foreign
TXDB, RXDB, CQDB and queue window beyond the     exact DB_DROPPED, no AXI request of either   db_foreign
count (would be another function's queue)        function, the other's Q_PROD unchanged
reassignment of queue ranges by the PF           traffic through the new translation, AxUSER  db_foreign
                                                 of the new owner, former queue foreign
doorbell coalescing                              batched doorbells, several per batch         tx_basic
TX gather 1..16 buffers, any byte alignment      frames equal the model                       tx_basic
IPv4 header checksum insertion                   model, Python recheck                        tx_basic, csum_example
TCP/UDP checksum over the pseudo-header,         model, Python recheck                        tx_basic
IPv4 and IPv6 (extension headers)
UDP zero result sent as FFFF                     sum-FFFF packet                              tx_basic
VLAN insertion                                   model                                        tx_basic
padding to 60 bytes                              short packets; monitor rejects < 60          tx_basic
TOO_LONG drop with completion status 3           completion compare                           tx_basic, tx_drops
MALFORMED drop (status 2)                        completion compare                           tx_drops
source MAC/VLAN check (status 4): valid and      completion compare, no frame; statuses       tx_drops, tx_tso_rand
invalid entries, inserted and in-packet tags,    also the test's own expectation
untagged allowed or not, check disabled, large
sends denied and allowed
SAV registers: reset zero, per function (FSEL),  read back, SLVERR expected                   tx_drops
PF-reserved
TSO: lengths, identification, sequence, flags,   model, Python recheck of every segment and   tx_tso, tx_tso_rand
checksums per segment, VLAN insertion, gathered  of each send (count, sizes, sequence,
buffers, IPv4 and IPv6                           identification, flags, reassembled payload)
TSO limits and header checks (status 5, nothing  every TSO_BAD case, no frame of the send     tx_tso_rand
sent)
payload read error inside a large send           earlier segments sent, status 1, queue       tx_tso_rand
                                                 stops, other queues go on
large send: first beat within 1,200 cycles of    measured, asserted                           perf_tso, tx_tso
the doorbell; 45 segments at >= 98% of line rate
64-byte packets of another function behind       longest wait in segment times measured and   tx_tso_wait
continuous 64 KB sends on the same port          asserted against tx_jobs_port + 2
TX rate limit (TXS_RATE / TXS_PERIOD) within 2%  bytes at the MAC over long windows,          tx_rate
                                                 asserted, both ports
DWRR weights 1:2:4 within 2%, idle function's    byte shares, asserted                        tx_rate
share redistributed
TX throughput >= 98% of 100 Gb/s per port        measured, asserted                           perf_tx
TX 64-byte packets >= 98% of the line per port   measured over wire time, asserted            perf_tx64
payload read error: completion status 1, queue   completion, Q_STATUS, FN_ERR_CAUSE, MSI      tx_error
stops, others unaffected
descriptor read error mid batch                  sent prefix, Q_STATUS cause and index         tx_error, desc_err
large send before a failing descriptor           every segment and its completion, Q_STATUS,   tso_desc_err
                                                 function event
an enable written the moment a descriptor read   at the error's read: every frame before the  desc_err_enable,
error shows (TX large send or plain packet       failing index sent (TX) or written (RX), its rx_desc_err_enable
before it; RX frames filling the buffers before  completion in host memory, the queue's MSI;
it)                                              event MSI after those completions; no old
                                                 buffer read or written after the enable; the
                                                 work posted after it completed
RX parse: Eth, 2 VLAN tags, IPv4 options, IPv6   completion types and flags vs model vs       rx_basic
ext headers, TCP, UDP                            corpus (scapy)
RX checksum check, good and bad                  flags                                        rx_basic
RX fragment, runt, FCS error, bad length,        flags                                        rx_basic
oversize flags
MAC/VLAN filter, replication, miss to PF queue   queue of every delivery                      rx_basic
filter add and delete under traffic, placement   every FILT_CMD slot against the placement    rx_filter
(set, way, overflow CAM), CAM full, not found    rule; status 1 and 2; deliveries after each
                                                 change; FILT_MISSES
replication to one, three and all functions,     replicas against the model; the refused      rx_filter
one function without space                       function's drop counters
RSS Toeplitz hash, indirection table, hash type  hash, type and queue compared                rx_basic, perf_rx
exact-match registers: add, delete, query,       statuses done, full, duplicate, not found,   em_regs, em_steer
counter read, quota, owner and PF, FLR delete    not owned; slots; EM_ACT, EM_MARK, EM_USED;
                                                 EM_COUNT exact; FLR: entries gone, operands
                                                 zero, quota kept
exact-match steering (IPv4/IPv6 TCP/UDP, every   queue, bytes, flag 12, hash or mark with     em_steer
port): queue, drop, mark, queue and mark; queue  hash type 7 against the model; drops as port
out of range to RX_DEFQ; fragments (L4 type 0);  no-destination drops; hit counters exact;
one tuple for two functions; a miss to RSS       misses as RSS says
exact-match commands under traffic (delete and   frames before the EM_CMD write and after     em_steer
add of one key on every port)                    busy low exact, frames in between either
                                                 result, whole; counter within bounds
exact-match table meeting a function-level       not yet at the top level (unit test)         not yet
reset under traffic
multi-buffer frames, buffer count, desc index    read back and compared                       rx_basic
RX completion after payload write responses      ordering monitor                             rx_basic, perf_rx
RX 128-byte line rate (124 bytes and the FCS)    offer measured at the MACs, below the line   perf_rx
on both ports over 64 queues (16 functions of 4  rate fails; drops counted and port RX FIFO
RSS queues), moderation count 32 and timer 8     drop counters read, both asserted;
ticks, no drop in 100,000                        completions per cycle printed
RX 64-byte line rate on both ports, no drop in   as perf_rx, same queues and moderation       perf_rx64
100,000 and no port FIFO drop
RX latency <= 150 cycles                         measured, asserted                           rx_latency
RX quota / common pool admission                 admission model (quota, pool limit, pool     rx_quota, flr_rx
                                                 size); RXB_FREE, RXB settings, drop and
                                                 packet counters per function and queue
RXB_USED (quota and pool cells per function),    against the admission model where the        rx_quota,
RXB_POOL_USED                                    buffer is idle; cells of the held frames     rx_quota_edge,
                                                 in the bucket admission chose; 0/0 and 0     rx_limit_change
                                                 once every frame is delivered
RXB_QUOTA, RXB_POOL, RXB_POOL_SIZE changed       window admission model (exact outside the    rx_limit_change
under traffic: raised, lowered below the use,    stated windows); no frame cut, certain drops
unchanged, while frames arrive and are read      never delivered, drop counters exact; no
                                                 count moved between buckets or wrapped
isolation: flooding function without buffers,    other function's drops, port RX FIFO drop    rx_isolation
flood at the rest of the line on the victim's    counters asserted zero; seeds 1 to 5
port and at the whole line of the other port
RX payload write error (DMA error flag, stop)    completion flag, Q_STATUS, event MSI, other  rx_dma_err
                                                 functions untouched (SLVERR and DECERR)
completion ring phase bit and wrap               polling by phase across wraps                rx_basic, perf_rx
interrupt moderation count and timer, re-arm     MSI count and order; count, timer window and tx_basic, rx_basic, msi
                                                 every case of the re-arm rule, step by step
MSIs never more than armings (enable, CQDB       ordering monitor, every MSI of a queue       all
with the arm bit): a firing disarms              vector that is not an event vector
each firing from an arming of its own (a CQDB    ordering monitor (firing rule), every MSI    all
arms only a queue that has fired since) and its  of a queue vector, function events counted
own count or timer of answered completions
MSI vector data, mask, pending                   MSI data checked; address/data read back;    tx_basic (data), msi
                                                 masked vector: pending, one MSI on unmask
MSI after the completion's write response        ordering monitor                             tx_basic, rx_basic
function-event MSI on errors                     MSI on FN_EVENT_VEC                          tx_error
every MSI write error counted (FN_ERR_COUNT),    FN_ERR_COUNT equal to the error responses    msi_err_count
back to back and interleaved across functions,   the memory agent answered per function;
cause QERR_CMPL_WR, no event MSI                 FN_ERR_CAUSE, FN_STATUS, W1C; others 0
AxUSER = stream ID of the function               ordering monitor, every request              all
AXI protocol, 4 KB rule, W count, WLAST          ebt_axi_mgr_chk, ordering monitor            all
MAC stream rules                                 ebt_axis_chk, MAC TX monitor                 all
function-level reset, scrub, done, PF interrupt  FN_STATUS, traffic of others                 flr
TX counters per queue (packets, bytes, errors)   against the model's counts                   tx_tso_rand
mailboxes                                        data both ways, busy/valid/pending bits,     mbox, drv
                                                 sends while busy ignored, event MSIs
counters per function and queue                  every counter read as 64 bits through two    all (end of test)
                                                 32-bit reads against the counter model
port reset alone                                 other port checked strictly throughout; the  port_reset
                                                 reset port carries traffic again
port reset alone at arbitrary times under        each port's core-side outputs (TX ready,     port_reset_async
traffic both ways, both ports on Dual            valid, last, err, data, keep toward rxparse)
                                                 change only at rising core_clk edges; in-
                                                 flight frames optional, wire frames whole or
                                                 with tuser, the other port strict, counters
                                                 and later traffic against the model; a cut
                                                 RX frame's completion field by field (FCS
                                                 error flag)
C driver (sw/): init, function and queue setup,  driver run through DPI-C against the RTL;    drv
mailbox, TX post, RX post and poll, re-arm       traffic on its queues against the model
C driver (sw/): RSS key and table, filter add    driver run through DPI-C against the RTL;    drv_steer
and delete with status, miss policy, default     queues from the model, filter status and
queue, TXS rate, RXB quota and use, source       slot from the classifier page's placement,
check, TSO and VLAN insertion in the post        RXB_USED from the admission model, rate
                                                 within 2% of TXS_RATE / TXS_PERIOD, Python
                                                 recheck of the large sends
FLR scrub and what survives                      vectors, RSS, event vector, mailboxes, error flr, flr_rx
                                                 state, counters zero; FN_TXQ/RXQ/STREAM/CFG,
                                                 RXB, TXS_WEIGHT read back
FLR in reset: doorbells ignored, DB_DROPPED      DB_DROPPED, FN_STATUS/FN_FLR busy            flr, flr_timeout
FLR with RX frames stored and writes in flight   RXB_FREE after, whole quota again, rings     flr_rx
                                                 reused: no stale completion; another
                                                 function's held frames delivered after it
random FLRs (PF or self, up to four at once)     others exact; reset function exact after     flr_random
under traffic of every function                  done; each within the reset length bound;
                                                 RXB_FREE back to every cell at the end
FLR length independent of other functions:       done within the reset length bound of the    flr_hold
another function's write responses held 10,000   function's own work while the other's write
cycles                                           is unanswered
two FLRs at once, one stuck past the drain       the other's done within its bound, timeout   flr_pair,
time-out (descriptor reads; payload reads ahead  clear; the stuck one's timeout set within    flr_random
of the other's jobs on one port)                 65,536 + bound; late data reaches nothing    +late
FLR of the PF itself under traffic               PF state scrubbed, its end-of-reset event    flr_pf
                                                 pending on vector 0; every PF-written
                                                 assignment and the other functions'
                                                 mailboxes survive; others exact
counters of a function reset under traffic       exact against the counter model after the    flr, flr_rx,
                                                 scrub (after a drain time-out the RX drops   flr_random,
                                                 only); drops of frames sent around the       flr_timeout,
                                                 reset by the side of the scrub request,      flr_rss_refresh
                                                 within a window around it
FLR drain that never finishes                    FN_FLR.timeout within 65,536 + 4,096 cycles, flr_timeout
                                                 others keep running, late reads discarded
FLR with the function's frames in the port's     no frame of the function's old incarnation   flr_txbuf
transmit buffers behind another function's       ends on a TX wire after done plus the port's
(port oversubscribed)                            margin; done within the bound, timeout
                                                 clear; an old frame left before done
FLR while the port's transmit credits come back  no frame of the old incarnation on the wire  flr_txorder
out of job order (jobs of the function flushed   after done plus the margin; done within the
at txoff's intake and a dropped job behind its   bound, timeout clear; the function's
earlier jobs in txoff and on the wire, another   counters after each reset equal the model's
function's traffic on the same port)             count of the new incarnation
no frame of a reset function's old               ebt_flr_tx_watch, a sink of every MAC TX     flr and every
incarnation on a TX wire after its done          monitor, on every reset that ends without
                                                 its time-out                                 flr_* test
FLR with the function's RX frames in the         done within the bound after max(R, L),       flr_rxq (known
receive DMA writer behind another function's     timeout clear; the other's frames exact      failure)
writes held past the drain time-out              after the hold; counters exact
traffic of a function of the upper range (40 on  frames, completions, RSS queue choice and    spread
Dual) on queues far into its ranges (TX 100, RX  counters against the model
90 on Dual); TX without TCP/UDP (IPv4 ICMP,
IPv6 with no next header, non-IP type) sent as
is, and with an L4 checksum request MALFORMED
no read of a large send's buffers after its      AR channel against each send's buffer        tso_fail_reads
completion: sends refused at the first           chunks after the first write covering its
segment (header check, status 5) and one failed  completion entry; statuses from the model
by a payload read error in a middle segment
(status 1)
TX packets caught by a queue disable: sent       completion ring read after drained; frames   tx_disable_caught
whole with status 0, or flushed without a        against the model; no status 1 without an
completion; nothing of the queue after drained   error response; FN_ERR_COUNT unchanged; no
                                                 write to its ring or MSI address and no read
                                                 of its buffers starts after drained
a large send's payload read error in a middle    Q_STATUS after drained (error, cause 2,      tso_err_disable
segment reported when its queue is disabled      first descriptor), FN_ERR_COUNT + 1,
before the send's end                            FN_ERR_CAUSE bit 2; segments before the
                                                 failing one on the wire, none after; no
                                                 completion, or one with status 1
an error stop while a large send is cut: the     every segment and the send's completion      tso_stop_mid
completion write of the packet before it answers (status 0) against the model, no frame or
SLVERR and the stop falls between the send's     completion of the later packets, no packet
segments                                         granted after the stop (queue-stop tap),
                                                 Q_STATUS cause 4 index 0, FN_ERR_COUNT + 1,
                                                 FN_ERR_CAUSE bit 4, event MSI
an error stop between the cut of a failed large  the failed send's one completion (status 4,  tso_stop_mid
send's end and txoff's take of it (the send      or 1 with the segments before the failing
refused by the source check or failed by a       one sent), nothing of the later packets,
payload read error, then a descriptor read error Q_STATUS the first error qm took; the next
of the next packets)                             doorbell swept over the send's end, each
                                                 stop placed by the queue-stop tap
a stop raised by a completion write error        a request taken by the push's cycle: sent    tso_stop_race
within 0 to 8 cycles of a plain packet's or      whole with its completion (a large send with
probe's descriptor request at dfetch, in         every segment); a later one: flush meta, no
either order (the error's timing swept)          frame, no completion; Q_STATUS cause 4 index
                                                 0; the enable from the error state runs on
RX UDP over IPv6 with checksum field 0000 is     flags vs model vs scapy corpus, on a frame   rx_udp6_zero
L4 bad; over IPv4 not checked                    whose sum is FFFF with the field zero
TX TCP/UDP checksum over IPv6 with a type 2      model, Python recheck (in6_chksum over the   tx_ipv6_rthdr
Routing header: pseudo-header over the final     Routing header's address), every segment
destination, packets and large sends
MSI vector words (MSI_ADDR_LO, MSI_ADDR_HI,      vectors 0-15 of page 0 and of the last       msi_vec_reset
MSI_DATA) at their reset value 0 after the       function's page read 0, mask 1, pending 0,
power-up reset and after a core reset alone      from a random initial state; written and
                                                 read back before the core reset
mailbox words (MBOX_OUT, MBOX_IN, MBOX_PF_OUT,   words 0-15 both ways of the first and the    mbox_reset
MBOX_PF_IN) and controls at their reset value 0  last function read 0 through every view,
after the power-up reset and after a core reset  from a random initial state; written, read
alone; the register port's first answers within  back and sent before the core reset; the
the integration page's bound                     answer times of RSS_KEY[0] of the last
                                                 function and FN_STATUS from the release
no MSI of a disabled queue after drained         MSI cycles against the read that showed      mod_drain
(moderation timer running at the disable),       drained; 24 disables per queue kind, leads
TX and RX                                        of 10 to 240 cycles before the timer's fire
queue disable under interrupt traffic: with      drained within 20,000 cycles of each Q_CTRL  drain_busy
10 packets rung, in the error state after a      write; traffic of every queue against the
payload read error, and later disables of        model
other functions
FLR while the completion engine's combining      no write to an old completion ring or old    flr_cmpl_late
stage is stalled by other functions' writes,     MSI address, no request of its stream ID
the function's completions inside the engine     before its new setup (ebt_flr_late_watch);
                                                 the new incarnation exact
frames to a function in reset: unicast alone,    read during the reset: the function's RX     rx_flr_dest
beside another function and beside a disabled    drops once per destination on its RX_DEFQ,
one, multicast alone and with another,           the other function's replicas delivered,
broadcast; frames to nobody                      STATS_PORT_NODEST only the frames to
                                                 nobody; after done its counters zero
filter miss with RX_MISS = 1 while the PF is     after each phase STATS_PORT_NODEST per port, rx_miss_pf
disabled (refused by the receive buffer, an RX   function 0's RX drops and packets and its
drop of function 0 and its RX_DEFQ, not a        queues', FILT_MISSES against the model;
no-destination drop), enabled, and with its      every counter, drops included, at the end
RX_DEFQ outside its range; misses with
RX_MISS = 0, PF enabled and disabled; a hit on
the PF alone while it is disabled
queue-range check: an RSS entry outside the      completions against the model (queue, hash   rx_qrange
function's RX queues falls back to RX_DEFQ       and type on a fallen-back frame); after each
(hash reported); with RX_DEFQ outside too, or    phase STATS_PORT_NODEST per port, RX packets
RSS off or non-IP, a port no-destination drop;   and drops of every function and owned queue
a replica whose RX_DEFQ is outside its           (a refused replica counts for its function
function's range refused (an RX drop of the      on no queue), FILT_MISSES; each case met
function on no queue, multicast to one           four times per phase
function too), the frame's other replicas
delivered
function-level reset requested while the         the other function's frames and RSS words    flr_rss_refresh
function's RSS shadow refresh runs (RSS_COMMIT   against its own tables; the reset one's
and the request back to back), another           shadow write in its reset ignored, its RSS
function's RSS traffic throughout                registers at their reset values after done,
                                                 then its frames by copy 0 as scrubbed, by a
                                                 partial commit and by new tables; the
                                                 request inside the refresh (tapped) required;
                                                 its RX drops after done by the side of the
                                                 scrub request (writes withheld in two rounds)
queue disable while the completion engine has    rings read after drained: each packet on     drain_order
no room (another function's completion writes    the wire has its completion, each one
held): TX packets sent, an RX frame written,     without sent nothing; the frame has its
their completions waiting at the engine's input  completion (bytes as the model) or one
                                                 counted drop; RX packets counted = written
Compact configuration                            same tests with ``-GCfgSel=1``               tx_basic, rx_basic, csum_example
================================================ ============================================ ==================

Oversize frames, resets and initial state
-----------------------------------------

======================================== ============================================ =============
feature                                  check                                        test
======================================== ============================================ =============
oversize RX frame: delivered truncated   completion length, buffer bytes, flags       rx_basic
to 1,536 bytes with the oversize flag,   (oversize set, L4 good and bad clear, IPv4
length = bytes delivered, no L4 flag     header flags as checked), Dual and Compact
core and port resets together in the     AXI, AXI4-Lite and stream protocol checkers  reset_traffic
middle of TX and RX traffic on every     stay on across the reset; agents forget what
port, then the block programmed from     was in flight; the second burst passes every
scratch                                  normal check; Dual and Compact
core reset alone during a large send,    the moment reached, the segment ended with   core_reset_tso
mid-segment, at a segment's header beat  tuser (mid, header); the send's first
or at a segment boundary, plain traffic  segments only, in order, none after the
beside it on both ports; then a new      reset (model, Python prefix recheck); no
large send and plain traffic after the   old frame on any port and no abort from 50
block is set up again                    cycles after it; 13 registers at their
                                         reset values; the new send and burst
                                         against the model, Python recheck,
                                         counters; Dual and Compact
two core resets alone in one run, TX     at each reset the TX and RX rules above      core_reset_twice
and RX traffic between and after, the    (no RX frame joined across a reset); 13
second while the second setup's traffic  registers at their reset values after
is in flight                             each; 60 completions each way checked
                                         between the resets; the third burst
                                         whole; Dual and Compact
no reliance on initial values of flops   every run of ``dv/tests/tests.txt`` starts   all
and RAMs                                 from a random initial state seeded by the
                                         run's seed
======================================== ============================================ =============

Corner cases named by the requirements
--------------------------------------

=============================================================== ===============================
corner case                                                     test
=============================================================== ===============================
FLR with reads still in flight while another function is        flr (descriptor and payload reads
mid-segment; late data must never reach a reused queue          held back 3,000 cycles at the
                                                                request, function 2 mid-way
                                                                through a 64 KB send; the same
                                                                queue reused at once with new
                                                                rings); flr_timeout (reads
                                                                withheld past the drain limit,
                                                                answered only after the queue
                                                                is reused)
a completion racing its own payload writes                      cmpl_race (completion and MSI
                                                                writes answered at once, payload
                                                                responses held 300-1,500 cycles
                                                                out of order, write data visible
                                                                only at its response; ordering
                                                                monitor), rx_basic
an error response in the middle of a descriptor batch           tx_error, desc_err (each of the
                                                                eight positions, TX and RX),
                                                                tso_desc_err (a large send
                                                                before the failing beat)
a sum equal to FFFF                                             tx_basic (UDP sent as FFFF, TCP
                                                                as 0000), rx_basic (corpus
                                                                sum_ffff_* on IPv4 and IPv6)
odd-length payloads                                             tx_basic, rx_basic (odd_*)
a short final segment                                           tx_tso (one-byte last segment),
                                                                tx_tso_rand (1 to 3 bytes)
quota accounting when both ports deliver frames to the same     rx_quota_edge (identical frames
function in the same cycle                                      lined up on both ports at the
                                                                quota edge and at the pool
                                                                limit edge; same-cycle
                                                                classification recorded by
                                                                cg_adm_edge and required; drop
                                                                and packet counters exact)
=============================================================== ===============================

Cover points
------------

Sampled in ``dv/model/ebt_cov.sv`` by the scoreboard and the host driver; read from the
coverage database (``verilator --coverage-user``).

- ``cg_pkt``: direction x L4 (none, TCP, UDP); the L3/L4 pairs a frame can have (no L3 with
  no L4; IPv4 and IPv6 each with none, TCP, UDP: TCP and UDP are named by the IP header);
  VLAN tags 0/1/2;
  length bins runt, 60-64, 65-127, 128-511, 512-1023, 1024-1518, 1519-1522, oversize; odd
  length.
- ``cg_rx_flag``: each RX completion flag (IPv4 good/bad, L4 good/bad, fragment, runt, FCS,
  bad length, oversize, DMA error, VLAN).
- ``cg_tx_req``: IPv4 checksum, L4 checksum (crossed), TSO, VLAN insertion, descriptors per
  packet 1, 2-4, 5-15, 16.
- ``cg_tx_status``: every TX completion status 0..5 (6 is reserved and never written).
- ``cg_spread``: direction x function (PF, 1-15, 16-63) x function-relative queue (0, 1-7,
  8-63, 64+).
- ``cg_adm_edge`` (``dv/model/ebt_cov_adm.sv``, sampled by rx_quota_edge per attempt):
  classifications of both ports for one function taken in the same core cycle or apart, x
  deliveries of the pair (none, one, both); rx_quota_edge fails on Dual unless the same-cycle
  bin is hit.

Tunnel offload (transmit side of packets built)
-----------------------------------------------

The tests, model parts and cover points that the VXLAN and GENEVE feature needs (host
interface page, section "Tunnel offload fields", and the
sections of the same name on the pages of the transmit offload pipeline, receive parser,
receive classifier and checksum engine). Expected values come from the reference model and,
for transmitted frames, from the Python recheck, both written from those sections. The
transmit side exists: the model's tunnel parse, both checksum layers and tunneled
segmentation, the transmit corpus, the recheck, the tests tun_tx_csum, tun_malformed and
tun_tso on both configurations and their cover points. The transmit RTL is built for
packets within the plain header window; packets whose headers reach past it (the larger
tunnel window is not built) and tunneled large sends (not built) make tun_tx_csum, tun_tso
and, on Compact, tun_malformed fail; they stand in the known failures with those reasons.
The receive side and inner hashing (the rows marked planned) do not exist yet.

Frame corpus and recheck (``dv/py``)
  Built for transmit: ``tun_ref.py`` holds the transmit rules in Python (descriptor decode,
  the parse with the first rule broken, the status of a packet and of a large send, the
  frame of a packet and every segment of a send, each checksum with scapy's Internet
  checksum). ``gen_corpus.py`` writes, besides the receive corpus, the transmit corpus
  ``dv/tests/cases/tun_tx_corpus.txt`` (140 cases, each with its first descriptor and the
  status it must complete with on each configuration, computed by ``tun_ref.py``): VXLAN
  and GENEVE over outer IPv4 (IHL 5 and 15) and IPv6 (0, 2 and 4 extension headers), 0 to 2
  outer tags, inner IPv4 and IPv6 with 0 or 1 inner tag, TCP and UDP, GENEVE options of 0,
  4, 60, 112 and 252 bytes (the largest past the Compact window), odd payloads, every
  combination of the four checksum requests on each tunnel type, with the checksum fields
  of chosen layers corrupted, a tag inserted, no request; inner and outer UDP results of
  0000; the longest packet and one too long of each type; malformed requests (VXLAN I flag
  clear, GENEVE version 1 and Protocol Type 0800, the other tunnel type, tunnel type 3, headers
  past the window, outer TCP, an outer fragment, three outer tags after insertion, outer
  UDP and inner IP lengths that disagree, IPv4 checksums asked over IPv6, an inner IPv6
  extension header with the inner L4 request, inner requests over outer IPv6 without the
  outer UDP checksum); and large-send templates (64 KB at MSS 1,410, final segments of 1 to
  3 bytes, odd MSS and lengths, outer checksum on and off, outer IPv6 with an extension
  header, GENEVE options, VLAN insertion, inner IPv6, tags) with refused ones. The
  testbench writes a record of every tunneled packet it posts to the sends file;
  ``recheck_tx.py`` finds each record's frames on the capture by outer addresses and UDP
  ports, requires its own verdict to agree with the model's, checks every layer of every
  frame (outer IPv4 header checksum, outer UDP checksum over the whole datagram or zero when
  not requested over IPv4, inner IPv4 header checksum, inner L4 checksum, 0000 never sent
  for a computed UDP checksum), and compares each frame byte for byte with the one
  ``tun_ref.py`` builds: for each segment of a large send its lengths, both
  identifications, sequence number, flags, the unchanged outer UDP source port, tunnel
  header and options, and the reassembled inner payload. Planned: the tunneled frames of
  the receive corpus (``tun_vxlan_*``, ``tun_geneve_*`` with the completion fields of both
  layouts, near misses that must stay plain).

Reference model (``dv/model``)
  Built for transmit: ``ebt_tun_hdr.sv`` (one class: the descriptor's tunnel layout, the
  header parse of a frame as sent with the first rule broken, the status of a tunneled
  packet and its four checksums in the finalize order), ``ebt_tx_seg.sv`` (the tunneled
  large send's checks and every segment built from the template at both layers, every
  checksum computed in full, so the incremental updates are checked against full
  recomputation), the tunnel branch of the TX prediction in ``ebt_nic_model.sv``. Planned:
  the receive prediction, the layer and type selection of the hash and the inner hash types
  in ``ebt_toeplitz.sv``, the planned registers (TUN_PORT, RSS_TYPES, RX_TUN_CTRL) in the
  function and port state.

======================================== ========================================== ================
feature                                  check                                      test
======================================== ========================================== ================
tunneled checksum offload: VXLAN and     frames equal the model; Python recheck of  tun_tx_csum
GENEVE, outer IPv4/IPv6, inner           every layer; every combination of the four (known failure:
IPv4/IPv6, TCP/UDP, tags outside and     requests; UDP 0000 sent as FFFF at both    not built)
inside, GENEVE options; each of the four layers; outer UDP zero when not
requests on and off                      requested; model status equal to the
                                         corpus'
tunnel MALFORMED (status 2) and too      completion status, no frame, the queue     tun_malformed
long (status 3)                          goes on; model status equal to the         (known failure:
                                         corpus'                                    not built)
the source check on the outer header     a foreign inner MAC passes, a foreign      not yet
                                         outer MAC or outer VLAN is denied (status
                                         4)
tunneled large sends: 64 KB at MSS       model; Python recheck of every segment at  tun_tso
1,410, short final segments of 1 to 3    every layer; outer UDP source port         (known failure:
bytes, odd payloads and odd MSS, outer   unchanged; TSO_BAD (status 5) cases with   not built)
checksum on and off, outer IPv6, GENEVE  nothing sent
options, VLAN insertion
random tunneled sends mixed with plain   as above, under back-pressure and read     tun_tso_rand
packets and sends                        errors                                     (planned)
receive checks with each layer corrupted completion fields in both layouts (a       tun_rx_basic
                                         multicast tunneled frame to two functions, (planned)
                                         one with RX_TUN_CTRL set, one without),
                                         VNI, inner types, hash type; plain near
                                         misses
TUN_PORT per port: reset values, other   recognition follows the register on each   tun_rx_ports
ports, 0 disables, change between frames port; TUN_PORT[1] reads zero on Compact    (planned)
RSS_TYPES: every enable alone, inner on  queue, hash and hash type against the      tun_rss_types
and off                                  model                                      (planned)
inner RSS spreading over 64 queues on    tunneled frames of many inner flows        tun_rss
Dual (8 on Compact)                      between two tunnel endpoints reach every   (planned)
                                         queue, each the model's; with inner off
                                         they follow the outer tuple
function-level reset scrubs RSS_TYPES    reset values read back; the function's     tun_flr
and RX_TUN_CTRL; TUN_PORT survives       tunneled frames complete in the plain      (planned)
                                         layout after it
tunneled 1,518-byte frames >= 98% of 100 measured, asserted                         perf_tun_tx
Gb/s on both ports (Dual)                                                           (planned)
tunneled 64 KB send at MSS 1,410: first  measured, asserted on Dual, printed on     tun_tso
beat within 1,200 cycles of the          Compact (as perf_tso measures)             (known failure:
doorbell, the rest at line rate                                                     not built)
tunneled 128-byte frames at line rate on drops counted, asserted                    perf_tun_rx
both ports, no drop in 100,000, inner                                               (planned)
RSS over 64 queues (Dual)
======================================== ========================================== ================

Cover points (``dv/model/ebt_cov_tun.sv``, sampled by the scoreboard)
  Built for transmit (created by the three tunnel tests only, so its bins enter the coverage
  merge with their runs, which are left out while they are known failures); sampled when a
  tunneled packet's completion matches the model's:

  - ``cg_tun_pkt``: tunnel type (VXLAN, GENEVE) x outer L3 (IPv4, IPv6) x inner L3/L4 pair
    (IPv4 or IPv6, TCP or UDP); outer tags 0/1/2 as sent and inner tag 0/1, each crossed
    with the tunnel type; GENEVE option length (0, 4-60, 64-124, 128-252).
  - ``cg_tun_tx_req``: tunnel type x the four checksum requests (16 combinations); tunnel
    type x large send; outer UDP result 0000 sent as FFFF and inner UDP result 0000 sent as
    FFFF.
  - ``cg_tun_seg``: segment position (first, middle, last) x outer L3, and x outer UDP
    checksum requested; final segment of 1, 2 and 3 bytes; odd segment length.
  - ``cg_tun_status``: tunneled TX completion status (OK, malformed, too long, TSO header
    inconsistent) x tunnel type; source denied when the source-check test exists.

  Planned: direction and the receive side of ``cg_tun_pkt``, ``cg_tun_rx_csum`` (tunnel type
  crossed with the result of each layer: outer IPv4 header good, bad, outer IPv6; outer UDP
  good, bad, zero; inner IPv4 header good, bad, inner IPv6; inner L4 good, bad, not checked;
  the inner fragment and inner bad length flags), ``cg_tun_hash`` (hash type 0 to 14
  reported x tunneled or plain x RSS_TYPES [8]).
