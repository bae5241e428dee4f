Receive buffer (rxbuf)
======================

``ebt_rxbuf`` (``rtl/rxbuf``) is the shared receive cell buffer of every port. It stages each
frame's beats until the frame's classification arrives, decides admission at frame start
against the per-function quota, the common pool and the physical free space, stores admitted
frames in cells of one wide single-port RAM, appends them to per-queue frame lists, and
hands them to the receive DMA writer (:doc:`unit_rxdma`) on request. This page also
specifies the channels between rxbuf and rxdma, which :doc:`interfaces` leaves to the unit
pair.

Files
-----

=========================== ===============================================================
file                        contents
=========================== ===============================================================
``ebt_rxbuf_pkg.sv``        rxbuf-rxdma channel structs, drop causes and drop event
``ebt_rxbuf.sv``            top: cell RAM schedule, free-cell list, cell RAM, next-cell RAM, wiring
``ebt_rxbuf_wr.sv``         port writer (one per port): staging FIFO, decisions, row assembly
``ebt_rxbuf_adm.sv``        admission, space accounting, RXB_* registers
``ebt_rxbuf_esel.sv``       enqueue selection: port arbitration and destination stages
``ebt_rxbuf_q.sv``          enqueue issue, per-queue lists, replica nodes, dequeue, flush
``ebt_rxbuf_shr.sv``        shared-frame slots: reference counts of replicated frames
``ebt_rxbuf_nodes.sv``      free list of replica list nodes
``ebt_rxbuf_walkq.sv``      queue of frame chains to return to the free-cell list
``ebt_rxbuf_rd.sv``         read engine (rows to rxdma) and free-chain walker
``ebt_rxbuf_chk.sv``        concurrent assertions, bound by ``ebt_rxbuf_bind.sv``
``ebt_rxbuf_adm_chk.sv``    assertions on the admission counts, bound to ``ebt_rxbuf_adm``
``ebt_rxbuf_q_chk.sv``      assertions on the list engine, bound to ``ebt_rxbuf_q``
=========================== ===============================================================

``rtl/rxbuf/rxbuf.f`` lists them; ``rtl/rxdma/rxdma.f`` needs the package, so the rxbuf list
comes first in every file list.

Figures
-------

=============================== ======================== ==========================
figure                          Dual-100G Server         Single-25G Compact
=============================== ======================== ==========================
cells (``rxbuf_bytes / cell``)  2,048 of 256 bytes       256 of 64 bytes
cell RAM                        2,048 x 2,048 bits, 1RW  256 x 512 bits, 1RW
cell RAM schedule               even W (ports alternate) even W, odd R
                                odd R
maximum frame reservation R     6 cells (1,536 bytes)    24 cells (1,536 bytes)
staging FIFO per port           32 beats (RAM)           32 beats (RAM)
shared-frame slots              32                       8
replica list nodes              256                      32
=============================== ======================== ==========================

The staging FIFO holds at least ``RX_HDR_BEATS + RX_CLS_LAT`` beats (19 and 26).

Microarchitecture
-----------------

Port writer
  The classification record is taken as soon as it arrives and sent to admission; up to two
  decisions wait in a small FIFO, so the decision of the next frame is made while the
  current one is still being written. A new record is taken in the cycle a decision arrives
  when the decision FIFO is empty or its head is taken in that cycle, so decisions follow
  each other every two cycles (the admission's rate) even while the writer holds one. The
  frame's beats wait in the staging FIFO (data, last, byte count of the beat) until their
  decision. The writer takes the next frame's decision in the cycle of the current frame's
  last beat, so the next frame's first beat is popped in the following cycle: a frame costs
  the writer one cycle per beat, admitted or refused, with no cycle between frames. An
  admitted frame's beats are assembled in flops into rows of four beats; the first beat of
  each row takes a cell from the free list (the ports alternate when both ask in one cycle),
  and a completed row waits in a second row register for its write grant (see "Cell RAM
  schedule"), where the row goes into the cell RAM and the link from the frame's previous
  cell into the next-cell RAM. A refused frame's beats are dropped. At
  frame end the writer returns the unused part of its physical reservation and queues the
  frame (first cell, cells, stored length, classification, bucket) until its status has
  arrived and its last row is in the RAM; the status of a refused frame is consumed in order.
  A frame longer than the reservation (R cells) is truncated to it and flagged oversize.
  The status enters through a register slice (``ebt_reg_slice``), so neither the status
  channel's ready nor the enqueue engine's choice depends combinationally on rxparse's
  status valid. The classification record enters through one too: ``rxclass_rxbuf_cls_ready``
  is the slice's skid flop (ready while its second entry is free), not the writer's take
  of the record, which depends on the admission responses of both ports (decision FIFO
  room, the replication's last destination). The slice keeps one record per cycle and adds
  one cycle from classification to decision; the staging FIFO's 32 beats still cover
  ``RX_HDR_BEATS + RX_CLS_LAT`` (19 and 26) plus that cycle and the decision.

Cell RAM schedule
  One wide single-port RAM, a row per cell, one access per cycle. Even cycles are write
  cycles: the cycle's owner port (the cycles alternate between the ports on Dual: cycle
  ``2p`` of a four-cycle count is port ``p``'s) writes its waiting row, or, when it has
  none, the other port. Odd cycles are read cycles: the read engine reads a row for rxdma,
  unless a port's writer is held, that is, its next row is complete while the previous one
  still waits (``wr_hold``); that port then writes instead (the owner of the previous write
  cycle first when both are held). An odd cycle in which the read engine has no row to read
  (no frame or no row credit) also goes to a waiting row. The grant is a few gates from
  flops (the row registers, the writer state, the staging FIFO's output and the read
  engine's credit count and frame FIFO) and selects the RAM's address and data.
  Rate: a port's rows are bounded by its decisions (one every two cycles, so at most one
  row of a short frame every two cycles) and by its beats (a row per four beats), and over
  any longer time by its line: 64-byte frames at line rate on both ports need 0.595 row writes per cycle (0.5 in
  the write cycles, the rest in odd cycles in which a writer is held), and the reads keep
  at least the other 0.405 (202 M rows/s); 128-byte frames at line rate need 0.338 writes
  per cycle, which the write cycles carry, leaving the odd cycles to the reads apart from
  the rare held writer. The reads wait only while the ports write more than half the
  cycles, which the line sustains only with small frames above about 84% of line rate on
  both ports. A row waits at most until the second write cycle after it closes (four
  cycles; ``ebt_rxbuf_chk`` asserts it, and that no read and write share a cycle and reads
  fall in odd cycles only). rxdma gets at most a row every two cycles, two beats per cycle,
  twice the W channel. The next-cell RAM (1R1W) is written with each row (one write per
  cycle) and read by the read engine in its read cycles and by the walker in the other
  cycles, so it has no conflicts either. The read engine's next read of a frame follows
  its previous one by two cycles at least (read cycles are odd), which is what the
  next-cell RAM's read latency needs.

Free-cell list
  Cells never used since reset are handed out by a counter, then cells come from a FIFO of
  returned cell numbers (RAM-based, one push and one pop per cycle). Cells return when rxdma
  releases a row (its data has left on W) and when the walker frees the chain of a dropped
  stored frame; the walker yields the push to rxdma's releases.

Admission
  Two-phase, every other cycle: decide from the counters, then apply the charges; releases
  may come in any cycle and only lower the counts, so a decision is never optimistic.
  Pipeline: in the decide cycle every compare of a count plus the charge against its limit
  is made and registered (per port: quota and pool limit of its function; the pool size,
  the uncommitted cells and the free shared-frame slots; for port 1 also with two charges,
  and whether its function is port 0's). In the apply cycle the registered outcomes are
  combined into both ports' responses (a few gates from flops; ``rsp_valid`` is a flop) and
  the charges go into the counts, which the next decide cycle reads. Releases, trims at
  frame end and cell and slot returns are registered as they arrive (release stage); the
  decide cycle compares the counts less the releases in that stage, so a decision sees a
  release from the cycle after its arrival, as it would if the release went into the count
  at once, and the registers RXB_USED, RXB_POOL_USED and ``rxbuf_fm_idle`` show it one cycle
  later. The response comes the cycle after the decide cycle. A
  destination is refused, in this order, when the classification found none (NO_DEST), the
  function is disabled or in function-level reset (FUNC_OFF), the queue is not enabled or a
  replica's default queue is outside the function's range (QUEUE_OFF), or there is no space
  (NO_SPACE).
  Space: the uncommitted cells (cells neither stored nor reserved) must hold R, and either
  ``used_quota[f] + R <= RXB_QUOTA[f]`` (quota bucket), or ``used_pool[f] + R <= RXB_POOL[f]``
  and ``pool_used + R <= RXB_POOL_SIZE`` (pool bucket). The frame is charged R in its
  bucket; the enqueue engine trims the charge to the frame's cells, and the cells are
  released when rxdma has taken the frame's last row, or when the frame is dropped.
  The charge is trimmed by the enqueue engine, not at the frame's last beat (the writer
  returns only the physical part then): a unicast frame's in the cycle the engine takes the
  frame from its port writer (stage A, see "Enqueue engine pipeline"; a frame dropped at
  issue then gives back its cells), each replica's at its issue (stage C). A frame holds R
  of its function's bucket from its decision until its status has arrived and the enqueue
  engine has taken it. Per port at most seven frames
  are in that window at once (two decided ahead of the frame being written, that frame, and
  four ended frames waiting for their status or the enqueue engine; a replica also while it
  waits in stages A and B, at most three frames of all ports), so a function that must
  not be refused needs, beyond its stored cells, up to ``7 R`` per port that delivers to it
  (42 cells per port on Dual, 168 on Compact). The window fills with small frames at line
  rate, and fastest when both ports deliver to one queue that rxdma is also reading (an
  enqueue waits for the queue's dequeues in the list pipeline, see "Queue lists"); the
  figure that follows was seen when a single queue took one operation every three cycles
  (before enqueues were forwarded). Seen in a display-probed copy running flr_stall
  (Dual, seed 1, 60- to 128-byte frames at line rate on both ports into one queue): 13
  frames of the function in the window at once, 194 cells charged against about 116 stored.
  A replicated frame is decided one subscribed function at a time (lowest first), each
  replica charged R to its own function; the frame's physical reservation and a
  shared-frame slot are taken with its first admitted replica only.
  Both ports are decided in the same cycle: port 1's checks are computed both against the
  counters and against the counters plus port 0's charge (same function and bucket, and the
  pool and physical totals), and port 0's outcome selects, so two frames of one function at
  its quota edge are never both admitted when only one fits. Port 0 wins such a tie.
  Counts and limits: the use counts (quota and pool bucket per function, pool bucket of all
  functions) are 16 bits, as wide as the limits. Every comparison is ``use + R`` (or
  ``use + 2R`` for port 1) against the limit in two more bits, so a limit written below the
  use refuses without any subtraction that could wrap. A charge is made only when the count
  plus the charge is within a 16-bit limit, and releases return exactly what was charged to
  the bucket the frame's record (or replica node) names, so no count can overflow or
  underflow. The counts are not bounded by the buffer's cells: each replica of a frame stored
  once is charged to its own function, so the pool bucket of all functions can exceed the
  cells (on Compact, 8 stored maximum frames to 4 functions charge 768 cells to the pool).
  The limits are plain registers read by the decision logic, so a written value is used
  from the cycle its write is answered, earlier than the specification requires; the counts
  are never touched by a limit write. ``ebt_rxbuf_adm_chk`` asserts, per function and bucket,
  that no count underflows or wraps, that a ledger of all charges minus all releases as they
  arrive never goes negative and equals the count plus the releases still in the release
  stage, and that a count just charged is within the limit of its decision; that the
  uncommitted cells, with the returns in the release stage and those arriving, stay within
  the buffer; and that the shared-frame slots stay within their number.

Queue lists
  Frame records (length, flags, L3/L4 types, VLAN, RSS hash and type, function, bucket,
  queue, cells) are kept in a RAM indexed by the frame's first cell; queues are singly
  linked lists through a link RAM indexed by first cell (next frame and its length), with
  head and tail per queue in RAM and a non-empty bit per queue in flops. One list operation
  (enqueue, dequeue for rxdma, flush dequeue) enters a three-stage pipeline per cycle
  (read head/tail; read link and record or write the link; write head/tail). An enqueue may
  follow enqueues of its own queue in every cycle: their new head and tail are forwarded to
  it in the second stage (see "Interlock and forwarding rule"), so one queue takes an
  enqueue per cycle, which a flood of 64-byte frames from both ports into one queue needs
  (0.6 per cycle at line rate). A dequeue or flush dequeue waits while any operation of
  its queue is in the pipeline, and an enqueue waits while a dequeue of its queue is in it,
  so a queue being read takes one operation every three cycles when enqueues and dequeues
  alternate. A frame whose queue was disabled after admission, or an
  errored frame (IPv4 or L4 checksum bad, FCS error, runt, bad length, oversize) of a
  function with ``rx_discard``, is dropped by the enqueue engine (counted, cells walked back,
  reservation released).

Enqueue engine pipeline
  The enqueue engine takes stored frames from the port writers and issues one destination
  (an enqueue, or a drop at enqueue) per cycle into the list pipeline, in three stages:

  A (port arbitration, ``ebt_rxbuf_esel``)
    Round robin between the ports whose stored-frame FIFO has a frame ready (status arrived,
    last row written); the winner's frame (first cell, cells, length, classification,
    status, bucket, replication map and buckets) is popped from its port and written into
    a two-entry frame FIFO in flops. The grant depends only on the FIFO's count (a flop),
    never on the list pipeline, so the port FIFO heads and the arbitration end in flops.
    A unicast frame's charge is trimmed to its cells here (release ``d`` to admission, one
    per cycle), so its reservation ends when it leaves the port writer; a replica's is
    trimmed at issue.
  B (destination, ``ebt_rxbuf_esel``)
    From the frame FIFO's head: a unicast frame's function, queue and bucket; for a
    replicated frame the lowest subscribed function not yet served, its default queue made
    absolute, its bucket, and whether that queue is within the function's range, one
    destination per cycle (the head leaves the FIFO with its last destination). Also the
    frame's error flag under the function's ``rx_discard``, the replica count and whether
    this is the frame's first destination. All of it is registered (the destination
    register). The default queues and ``rx_discard`` are read in this cycle.
  C (issue, ``ebt_rxbuf_q``)
    From the destination register: the queue's enable bit is read (``qen`` indexed by the
    registered queue number, so an enable or disable up to the issue cycle counts), a
    replica takes a free list node, and the destination is dropped (disabled queue, out of
    range default queue, errored, no node) or, when the interlock allows, issued as the
    cycle's list operation. The frame record and the shared-frame slot are written, and a
    replica's charge trimmed (or a dropped destination's charge released), in this cycle. The destination register is reloaded
    from B in the cycle it is issued, so the stages pass one destination per cycle.

  Priority and throughput: one list operation per cycle, a dequeue for rxdma first, then
  the enqueue engine's destination, then the flush. The stages add latency only: stage A's
  frame FIFO and stage B's register take two cycles between a frame ready at a port writer
  and its issue, so status to head event is 6 cycles (4 in the unsplit engine of commit
  a339f8f). A frame per port every 3.4 cycles at 64-byte line rate (both ports, 0.6
  destinations per cycle) passes them with room, and the port writer's stored-frame FIFO
  (four frames) absorbs the stalls of stage C.

  Interlock and forwarding rule: the issue stage compares the destination's queue with the
  queues of the dequeues and flush dequeues in list stages s1 and s2 (registered values)
  and waits while either matches; a dequeue or a flush dequeue waits while any operation of
  its queue is in s1 or s2. An enqueue also waits while rxdma's dequeue request names its
  queue, so a stream of enqueues cannot keep a dequeue out. An enqueue behind enqueues of
  its queue reads a head and tail that they have not yet written: in s1 it takes, instead
  of the RAM's, the head and tail that the enqueue in s2 is writing (its new tail, the head
  kept or set), or, failing that, those written in the previous cycle (a register of the
  last enqueue's write and queue), and the queue counts as non-empty; the link from the old
  tail is written with these. Dequeues are never forwarded, so no forwarding multiplexer is
  in their RAM read addresses; the forwarded values come from flops. The issue stage's
  registered queue
  number keeps the compares off the selection path. ``ebt_rxbuf_q_chk`` asserts that at
  most one list operation is issued per cycle and that it is one of the three kinds; that
  an issued operation's queue is in neither s1 nor s2 unless the operation and those of
  its queue there are all enqueues (so every other operation reads a current head and
  tail); that no destination is lost or
  duplicated between the ports and the issue (a ledger of the destinations taken from the
  ports, one per unicast frame and one per admitted replica, minus those issued: never
  negative, at most the stages' capacity, zero whenever stages A and B are empty); and that
  no reference is lost or duplicated in the lists (references enqueued minus dequeued:
  never negative, zero exactly when every list is empty).

Flush
  An RX queue's disable, stop or scrub clears its enable bit and marks it for flushing; a
  priority encoder over the marks picks one queue at a time, whose frames are dequeued and
  dropped (QUEUE_OFF, counted, space released, cells walked back). When the list is empty a
  flushed event goes to rxdma behind every head event of the queue.

Channels between rxbuf and rxdma
--------------------------------

All in ``core_clk``; structs in ``ebt_rxbuf_pkg``.

``rxbuf_rxdma_qev_valid``, ``rxbuf_rxdma_qev_ready``, ``rxbuf_rxdma_qev`` (``ebt_rxbuf_qev_t``)
  Queue events in order. ``flushed = 0``: a frame of ``len`` bytes became the head of queue
  ``qid`` (enqueued on an empty queue, or the next frame after a dequeue). ``flushed = 1``:
  every frame of ``qid`` has been dropped after a disable, stop or scrub; it follows every
  head event of the queue. rxdma ignores head events of queues it holds disabled.

``rxdma_rxbuf_deq_valid``, ``rxdma_rxbuf_deq_ready``, ``rxdma_rxbuf_deq`` (``ebt_rxbuf_deq_t``)
  Take the head frame of ``qid``. rxdma asks only for queues it was told have a head and
  keeps at most ``FrmCredits`` (8) dequeued frames whose last row it has not yet released.

``rxbuf_rxdma_frm_valid``, ``rxbuf_rxdma_frm`` (``ebt_rxbuf_frm_t``), no ready
  One per dequeue, in order, three cycles after it: length and completion fields of the
  frame, or ``empty`` when the queue had been flushed in between (no rows follow).

``rxbuf_rxdma_row_valid``, ``rxbuf_rxdma_row``, ``rxbuf_rxdma_row_data``, ``rxdma_rxbuf_row_credit``
  Row (``ebt_rxbuf_row_t``) and row data (``4 * DataW`` bits), no ready; the credit is a
  pulse. The rows of each dequeued frame in frame order, frames in dequeue order: cell number, valid
  beats (1 to 4, beat ``i`` in bits ``[i*DataW +: DataW]``), last, and ``free`` (zero for a
  replica of a shared frame: its cells stay until the last replica). rxbuf sends a row only
  with a credit; it starts with ``RowCredits`` (4) and rxdma returns one per row it takes
  from its row buffer.

``rxdma_rxbuf_rel_valid``, ``rxdma_rxbuf_rel`` (``ebt_rxbuf_rel_t``), no ready
  A row's data has left on W (or the frame was discarded): rxbuf frees the cell when
  ``free`` (the row's flag, returned) is set; ``frame_end`` marks the frame's last row, when
  rxbuf releases the replica's accounted space and lowers a shared frame's count.
  At most one per cycle.

Other ports added to the interface specification
------------------------------------------------

``rxclass_rxbuf_defq [NumFunc]`` (``logic [QID_W-1:0]``, function-relative): the RX_DEFQ
register of every function, a flop array in rxclass wired to rxbuf (level, no handshake).

``rxbuf_stats_drop_valid [NumPorts + 2]``, ``rxbuf_stats_drop [NumPorts + 2]``
(``ebt_rxbuf_drop_t``: function, absolute queue, cause, length), no ready: one event per
dropped destination; index ``p`` is admission at port ``p``, ``NumPorts`` the enqueue engine
(queue disabled after admission, errored frame discarded), ``NumPorts + 1`` the flush. The
statistics unit counts them per function and, when the queue lies in the function's RX
range, per queue, except cause NO_DEST, which it counts per port (:doc:`unit_stats`). The cause ``RXB_DROP_DESC_ERR`` of ``ebt_rxbuf_drop_t`` is
never sent by rxbuf: rxdma uses the struct for its own drop events (:doc:`unit_rxdma`).

Registers
---------

RXB_QUOTA, RXB_POOL (per function through FSEL), RXB_POOL_SIZE and RXB_FREE as in
:doc:`registers`; answered the cycle after the request, ``err`` zero. Reset values are zero
as in the register map, so nothing is admitted until the PF assigns quotas or a pool.
RXB_FREE counts the cells not holding a frame (never-used cells plus the free FIFO).
RXB_USED (per function through FSEL) reads the function's cells charged to its quota bucket
in [15:0] and to its pool bucket in [31:16]; RXB_POOL_USED reads the pool bucket's cells of
all functions. Both include the reservations of frames between admission and enqueue (a
maximum frame each until the enqueue engine trims it, see "Admission"), so on an idle buffer
they equal the cells of the stored frames of the function (of all functions).

Changing a limit under traffic
  RXB_QUOTA, RXB_POOL and RXB_POOL_SIZE may be written at any time, with frames of the
  function stored, being received or being read. A written value is used by every admission
  decision made from the second cycle after the write is answered; decisions already made
  stand. A frame keeps the bucket it was charged to (its record holds the bucket) and its
  cells are released to that bucket, whatever the limits are meanwhile, so no count is ever
  charged in one bucket and released from another, and no count underflows or overflows.
  A limit lowered below the cells in use refuses every new frame of that bucket (NO_SPACE)
  until the use has fallen below the limit by a maximum frame; nothing stored is dropped,
  truncated or moved between buckets by the write. A raised limit admits from the next
  decision. Writes of the PF that change no value have no effect on any count.

Latency and throughput
----------------------

- Status (parse final) to head event on an idle block: 6 cycles when the frame's last row
  is written (the status is registered in the port writer, the enqueue engine's stages A
  and B take two, then the issue and the list pipeline's 3);
  classification to decision 3 to 5 cycles (one in the classification register slice); a
  row waits at most one round for its slot.
  Measured by the unit test (``dv/unit/rxbuf`` and ``dv/unit/rxbuf_compact``, seed 1): last
  beat to head event 18 cycles with the status 12 cycles after the last beat, status to
  head event 6 (16 and 4 with the unsplit enqueue engine of commit a339f8f).
- Admission: one decision per port every two cycles (250 M/s per port, above the 148.8 Mpps
  of 64-byte frames), so a flooding function is dropped at frame start at line rate.
- Storage: see "Cell RAM schedule". Frames of up to four beats take one row; 64-byte frames
  at line rate on both ports, all admitted, need 297.6 M row writes per second of the 500 M
  cycles, and every port can write up to a row every two cycles (one every cycle while the
  other port writes none).
- Reads: at most one row every two cycles (one frame per two cycles for frames of one
  cell), in the odd cycles the writes leave.

Front-end rate
  The receive front end of each port (port FIFO, rxparse, rxclass, admission, the port
  writer and the row writes) must take 64-byte frames at line rate on both ports at once:
  148.8 M frames/s per port, one frame per 3.36 core cycles per port (84 wire bytes at 100
  Gb/s, 500 MHz), whether they are admitted or refused, so that the port FIFO drops only
  while the core clock is stopped or the block is in reset (:doc:`unit_port`). 128-byte
  frames need one per 5.92 cycles. Per-frame cost of each stage on Dual for a frame of
  ``b`` beats (64 bytes per beat; one beat for a 64-byte frame), in core cycles, in this
  design and in the design of commit 26f190d, whose row write held the front end to one
  frame per 4 cycles per port:

  ==================================== ============================= =========================
  stage                                commit 26f190d                this design
  ==================================== ============================= =========================
  port FIFO read side                  ``b``, none between frames    ``b``, none between frames
  rxparse                              ``b`` (one window per cycle)  ``b`` (one window per cycle)
  rxclass                              1 per header per port         1 per header per port
  admission (request and decide/apply) 2 per destination; 4 when the 2 per destination
                                       decision FIFO still held a
                                       decision as the next came
  port writer (staging FIFO pops)      ``b + 1`` (a cycle between    ``b``
                                       frames to take the decision)
  row write                            4 per row: one write slot per up to 1 per cycle for the
                                       port per four-cycle round     block; at most one per
                                       (125 M rows/s per port)       two cycles per port over
                                                                     a frame's decisions
  enqueue engine (admitted only)       1 per destination, both ports 1 per destination, also
                                       together; 3 on one queue      on one queue (3 when
                                                                     enqueues and dequeues
                                                                     of it alternate)
  refused frame, beyond its decision   ``b + 1`` writer cycles, no   ``b`` writer cycles, no
                                       row, no enqueue               row, no enqueue
  ==================================== ============================= =========================

  In the design of commit 26f190d the row write set the rate: a one-row frame every 4
  cycles per port, 125 M of the 148.8 M frames/s, so admitted 64-byte traffic backed up
  into the port FIFO, which then dropped frames whole; admitted frames of both ports into
  one queue were held to one per three cycles by the list interlock (166.7 M/s for both
  ports together, against 223 M/s in the isolation test's flood before the function's quota
  fills). With the schedule
  above and enqueue forwarding every stage takes a 64-byte frame in at most 2 cycles per
  port (the admission's decision), under the 3.36 the line needs. A
  replicated frame takes two admission cycles per subscribed function, so broadcast or
  multicast 64-byte frames with two or more subscribers at line rate still exceed the
  admission's rate (a known limit).

  Measured at the top level on Dual (``dv/tests/run_test.sh TEST 0 SEED``, commit 048fe93):
  rx_isolation, a line-rate 64-byte flood on port 0 and the flood at the rest of the line
  beside 1518-byte frames on port 1, all to one queue without buffers, no port FIFO drop on
  seeds 1 to 5 (145 to 147 on port 0 on commit 26f190d); perf_rx64, 64-byte frames at line
  rate on both ports over 64 queues, no port FIFO drop (8,954 on commit 26f190d),
  but 22,287 of 100,000 frames refused at admission and 77.72% of the line delivered: an
  admitted 64-byte frame costs one row write and one row read, 1.19 accesses per cycle at
  line rate on both ports, and rxdma takes a frame every two cycles, so the buffer fills
  and admission refuses the rest (a known limit; see also "Short frames in less than a
  cell"). perf_rx (128-byte frames) delivers 100% with no drop, and rx_latency's idle
  64-byte latency is 69 cycles (Compact 75). The unit test: last beat to head event 18
  cycles, 3,000 128-byte frames at 167.4 Mpps on Dual.

Short frames in less than a cell (specified, not built)
-------------------------------------------------------

On Dual a frame of one beat holds a whole 256-byte cell, so 64-byte frames fill the
buffer at a quarter of its bytes (2,048 frames) and are charged 4 beats each. Planned:
cells of one beat (64 bytes; 8,192 cells on Dual) in four single-port banks of one beat
per row (2,048 x 512 bits each, the same 4 Mbit), a cell numbered by bank and row. A
row of the rxdma channel stays up to four beats: the cells of four consecutive beats of a
frame lie in four different banks (beat ``k`` in bank ``b0 + k``, two-bit add, ``b0``
chosen per frame from the banks' free counts), so a four-beat row is written (and read) in
one cycle as now, at a row address of its own in each bank. Free cells come from one free
list per bank. A short frame's write uses only its banks, so in one cycle the other
port's short frame in other banks, or a read of other banks, proceeds beside it; the
schedule of "Cell RAM schedule" becomes per bank (a row's banks are granted together).
The next-cell link is kept per row (the next row's first cell; its other cells follow by
bank), in a 1R1W RAM of 8,192 entries of 13 bits. Admission charges 64-byte cells: the
reservation R is 24 cells on Dual and the trim at enqueue gives back all but the frame's
own cells, so a 64-byte frame is charged one 64-byte cell and the buffer holds 8,192 of
them; the quota and pool limits and RXB_USED count 64-byte cells (a register map change).
Compact is unchanged: its cells are already 64 bytes, which a 64-byte frame fills. Cost
on Dual: the free lists grow from 2,048 to 8,192 entries of 13 bits (four RAM FIFOs), the
frame record and link RAMs indexed by first cell from 2,048 to 8,192 entries, and the cell
RAM becomes four macros of 2,048 x 512 instead of one of 2,048 x 2,048. Not built: the
rxdma row channel is unchanged by it, but its release of a row then names up to four
cells, and the growth of the RAMs indexed by cell is to be weighed first.

Error handling
--------------

Refused destinations are counted with their cause; frames are never truncated except beyond
the reservation (flagged oversize). A disabled, stopped or scrubbed queue's stored frames are
dropped and freed.

Function-level reset: while the function's ``flr_active`` is set its frames are refused at
their start (FUNC_OFF, counted per queue and function by stats). ``QOP_SCRUB`` of each of its
queues flushes them as above: cells return to the free list and to the function's quota or
pool bucket, replica reference counts drop. ``rxbuf_fm_idle [NumFunc]`` (a register per
function) is set while the function's used cells in both buckets are zero. A frame admitted
and not yet trimmed holds its whole reservation in those counts, so idle also means no frame
of the function between admission and its last cell; a frame waiting for its classification
has not been admitted and is refused once it comes. rxdma releases the rows it has read, so
the function's frames being read are covered too. Space is never over-committed: the checker asserts uncommitted cells never
exceed free cells and that the free list never overflows.

Replication
-----------

A classification with ``replicate`` set lists the subscribed functions in ``func_map``; each
replica goes to its function's default RX queue, which rxbuf takes function-relative from
rxclass's RX_DEFQ registers on ``rxclass_rxbuf_defq [NumFunc]`` and makes absolute with the
function's RX queue base (a value not below the function's queue count refuses the replica,
QUEUE_OFF). The frame is stored once. Its record is written with the first destination; a
shared-frame slot holds its first cell, cell count and a reference count set to the admitted
replicas. Each replica is a list node of its own (a pool of replica nodes beside the
first-cell nodes of unicast frames; a node carries the replica's function, bucket, queue and
slot), enqueued one per cycle. Rows of a shared frame carry ``free = 0``, so rxdma's releases
do not free its cells; each replica released after its last row, flushed, or dropped at
enqueue lowers the count, and at zero the chain is walked back to the free list and the slot
returns to admission. A replica that finds no free node is dropped at enqueue (REPLICA).
Throughput: two cycles per destination at admission and one at enqueue, so a frame with ``n``
subscribers takes about ``2n`` cycles of its port's admission.

Verification
------------

``dv/unit/rxbuf`` (Dual) and ``dv/unit/rxbuf_compact`` (Compact) run one test of rxbuf and
rxdma together (``tb_rxbuf``), with assertions on, seeds 1 to 4 passing in both
configurations with the reset drain checks and the limits changed under traffic (seeds 1 to
30 pass on commit 939424b, whose test has neither). Planted faults caught: a completion not
waiting for its write responses, port 1
ignoring port 0's same-cycle charge, a shared frame's count one short, a consumed frame's
cells released to the other bucket (Compact, by the checker's pool underflow assertion),
use counts as wide as the buffer's cell count (Compact, RXB_POOL_USED reads 256 for the 768
cells charged to the held replicas), and, by the list engine's checker (Compact, seed 1, each
on a copy of the design), a replicated frame leaving stage B with its first destination
(``a_dst_none_lost``) and the issue stage's interlock compare removed (``a_interlock``).
It drives every port
with random gaps, classifications late by up to ``RX_HDR_BEATS + 16`` cycles and statuses by up
to 16; models dfetch's descriptor cache and an AXI memory with random ready, write responses
with random latency in any order and error injection; and checks every completion against the
frame sent (host memory contents over every buffer, length, buffer count, descriptor index,
flags and fields), that no completion precedes a write response of its frame, that bursts stay
in their buffer and 4 KB page.
Directed parts: idle latency; replication (frames to four functions, one with an invalid
default queue: three replicas delivered and compared, one refused; replicas held on a queue
without buffers while enough other traffic passes to reuse every free cell, then delivered
intact; held replicas dropped by a disable, the slot and cells freed only then); random traffic
over eight queues with buffer sizes 256 B to 16 KB; line rate (Dual: 128-byte frames on both
ports over 64 queues, 200-cycle write responses: 3,000 frames at 167 Mpps for 168.9 offered, no
drop); quota edge with both ports admitting one function in the same cycle (exactly one of two
fits; both fit; pool edge); isolation (a queue without buffers fills its quota and is dropped
while another function flows, then drains); drain of a queue holding frames (flushed, counted,
acknowledged; on Compact its frames are sent one at a time, since its quota and pool hold
fewer than the seven reservations that back-to-back frames of one port may charge at once);
errored-frame discard; filter miss; function-level reset (frames of a function
in reset refused, a scrubbed queue's stored frames dropped, ``rxbuf_fm_idle`` of the function
low while it holds frames and high once the scrub has freed them, the free-cell count back
to its value before, the function receiving again afterwards; idle of every function at the
end); a write error (completion with DMA error, one error report, no later completion,
stop and drain); limits changed under traffic (below). At the end every cell, reservation
and accounted cell must have returned (RXB_FREE, internal counters).
Limits changed under traffic: two functions' frames are held on queues without buffers while
two other functions' traffic flows; the test keeps its own accounting from the admission
rule of this page (quota bucket if the use plus a maximum frame fits, else the pool bucket
if the function's pool use and the pool's use plus a maximum frame fit, else refused) and
predicts every decision, and on the idle buffer RXB_USED of the first functions and
RXB_POOL_USED must equal the cells of the held frames by bucket. Steps: quota filled with
one-cell frames; the quota lowered to one cell while a maximum frame decided before the
write is still being received (admitted and kept); new frames refused (NO_SPACE), then taken
by the pool; the quota raised (admitted at the next decision); lowered again and the use
falling as held frames are read, one buffer at a time, with a limit written while frames are
being read, refused until the use is a maximum frame below the limit; writes of unchanged
values changing no count; the pool size lowered below the pool's use of two functions while
a maximum pool frame is received, both functions refused, one function's quota raised (its
frame to the quota bucket while the pool refuses the other), the pool frames read one by
one lowering the pool bucket only (a frame keeps its bucket), the pool admitting again once
its use is a maximum frame below the size, the size raised; random writes of the quota,
pool limit and pool size of two functions every 2 to 30 cycles with their traffic and
others' flowing, RXB_USED and RXB_POOL_USED read meanwhile never above the largest limit
written, every admitted frame delivered, and all counts zero once drained; and replicas of
maximum frames to four functions held (as many as shared-frame slots) with 16-bit pool
limits, so that the pool bucket holds more than the buffer's cells (768 on Compact: this
wraps a count sized by the buffer's cells), read back exactly, then read out to zero.
Not tested: register access through ``regs`` (the test drives the register bus directly), the
Compact line-rate limit, back-to-back operations on one queue at the maximum rate, running
out of replica nodes or shared-frame slots, frames longer than the reservation (truncation).
