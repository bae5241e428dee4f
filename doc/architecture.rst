Architecture
============

Ebbtide-NIC is the datapath of a dual-port 100 Gb/s Ethernet NIC on an I/O chiplet: 64 isolated
host functions share 1,024 TX and 1,024 RX queues, descriptor DMA over one 512-bit AXI4 manager
port, receive-side scaling, and checksum and segmentation offload for IPv4 and IPv6. This page
describes the block as built; the channels between units are specified in :doc:`interfaces`, the
host's view in :doc:`host_interface` and :doc:`registers`, and each unit in its own page.

Block diagram
-------------

::

       AXI4-Lite                                AXI4 manager (512 b, 64 b address, 8 b ID,
           |                                    AxUSER = stream ID of the function)
      +---------+  register bus  +---------------------------^--------------------------+
      |  regs   |--------------->|  axi: AR and AW arbiters, ID map, W order, AxUSER,    |
      +---------+                |       per-function outstanding counts                |
           | doorbells           +--^--------^-----------------------^-----------^------+
      +---------+ fetch  +--------+ |desc     |payload                |payload    |cmpl
      |   qm    |------->| dfetch |-+reads    |reads                  |writes     |+MSI
      +---------+        +--------+           |                       |           |
           | qcfg push      | per-queue descriptor caches             |           |
           v                v                 |                       |           |
    +-------------+ job +-----------+---------+                       |           |
    | txsched /p  |---->|  txdma    | reorder buffer per port         |           |
    +-------------+     +-----------+                                 |           |
                              | in-order packets per port             |           |
                        +-----v------+   +------+                     |           |
                        | txoff /p   |<->| csum |                     |           |
                        | TX buffer  |   +------+                     |           |
                        +-----+------+                                |           |
                              v  async FIFO (port clock) --> MAC TX   |           |
       MAC RX --> async FIFO (port)                                   |           |
                        +-----v------+   +------+                     |           |
                        | rxparse /p |<->| csum |                     |           |
                        +-----+------+   +------+                     |           |
                      hdr |   | data, status                          |           |
                   +------v-+ |                                       |           |
                   | rxclass| |  filter, replication map, RSS         |           |
                   +------+-+ |                                       |           |
                      cls |   |                                       |           |
                        +-v---v------+   +--------+                   |           |
                        |   rxbuf    |-->| rxdma  |-------------------+           |
                        | cells, adm.|   +---+----+                               |
                        +------------+       | completion requests                |
                                       +-----v--------------------+               |
                                       | cmpl: rings, combining,  |---------------+
                                       | moderation, MSI vectors  |
                                       +--------------------------+
      +---------+  function table, events            +---------+
      |   fm    |----------------------------------->|  stats  |
      +---------+                                    +---------+

Units
-----

========= ========= ==========================================================================
unit      instances function
========= ========= ==========================================================================
pkg       -         shared types, the two configurations, register-map constants
common    -         RAM wrappers, clock gate, synchronizers, FIFOs, register slice, arbiters, CAM
regs      1         AXI4-Lite subordinate, page-per-function decode, PF-reserved check, bus
fm        1         function table written by the PF, function status and events
qm        1         queue contexts behind a 32-entry write-back cache, doorbells, ownership,
                    enable and drain, queue error state, epoch
dfetch    1         batched descriptor prefetch into per-queue caches, reorder by AXI ID
txsched   per port  token buckets, deficit-weighted round robin among functions, round robin
                    among a function's queues, credit-limited jobs
txdma     1         gather of up to 16 buffers, reads of at most 1 KB, reorder buffer per port
txoff     per port  parse, checksum insertion, VLAN insertion, padding, TX buffer
csum      per user  one's-complement adder tree with end-around carry, incremental update
rxparse   per port  header parse while streaming, checksum check, error flags
rxclass   1         MAC/VLAN filter with overflow CAM, replication map, Toeplitz hash, RSS table
rxbuf     1         shared cell buffer, admission at frame start, per-queue frame lists
rxdma     1         queue selection, payload writes, in-order retirement, completion requests
cmpl      1         completion rings, write combining, moderation, MSI vectors
axi       1         the AXI4 manager port
port      per port  asynchronous packet FIFOs and the MAC-side stream adapters
top       1         ``ebt_nic``: wiring only
========= ========= ==========================================================================

Clocks and resets
-----------------

``core_clk`` (500 MHz on the reference flow) runs every unit. Each Ethernet port has its own
``port_clk[p]`` (312.5 MHz), used only by the port side of its two asynchronous packet FIFOs and
by the MAC-side adapters. Pointers cross as Gray codes through ``ebt_sync``; the RX drop count
crosses as pulses through ``ebt_pulse_sync``. No other signal crosses a clock domain.

Resets are active low, asserted asynchronously and released synchronously by ``ebt_rst_sync``
in each domain. Control state is reset; datapath registers have enables and no reset. A
function-level reset is a sequence in the datapath, not a reset net.

Data flow
---------

Transmit: a doorbell (regs to qm) updates the queue's producer index; qm coalesces and notifies
dfetch, which reads up to 8 descriptors per AXI read into the queue's 16-entry cache, reserving
slots at issue so that out-of-order returns land in place. Each whole packet cached is an event
to the port's txsched, which grants one job per packet under its credit limit. txdma reads the
job's descriptors, issues payload reads of at most 1 KB that never cross 1 KB or 4 KB, reserves
each read's place in the port's reorder buffer at issue, and drains packets in order, realigned
to byte lane 0. txoff parses the headers, inserts checksums and VLAN tags, pads short frames,
stores the frame in the TX buffer and releases it whole to the port FIFO; it then asks cmpl for
the TX completion.

Receive: the port FIFO delivers frames to rxparse, which parses and checks them while they
stream. The header record goes to rxclass, which looks the destination up in the MAC/VLAN
filter, computes the Toeplitz hash and picks the queue. rxbuf admits or drops each destination
at frame start against the function's quota and the common pool, stores the frame in 4-beat
cells and enqueues a reference on the queue. rxdma picks queues that have a frame and enough
cached descriptors, writes the payload into consecutive buffers, frees the cells as the data
leaves on W, and requests the completion only after every write response of the frame.

Ordering rules
--------------

- Descriptors of a queue are used in ring order; TX completions and RX completions of a queue
  are written in ring order.
- An RX completion is written only after every write response of its payload; an MSI is
  written only after the write response of the last completion it reports.
- Packets of one TX queue leave their port in ring order. Across queues the order is the
  scheduler's and is not specified.
- AXI W beats of a burst follow their AW in AW order; a client's W beats are never interleaved
  with another client's.

Errors
------

============================================= ====================================================
event                                         effect
============================================= ====================================================
SLVERR/DECERR on a descriptor read            descriptors of beats before the error are kept;
                                              the queue stops at the failing index, error state
                                              with cause and index, function notified
SLVERR/DECERR on a payload read               the packet is dropped whole, TX completion with
                                              error, the queue stops, function notified
error on an RX payload write                  completion with DMA-error flag, queue stops
error on a completion or MSI write            queue (or function) error state and counter
malformed header with offload, too long       packet dropped with completion status; queue goes on
RX no space for a destination                 replica dropped at frame start, counted
doorbell to a queue not owned                 ignored, counted, OKAY response
============================================= ====================================================

Isolation
---------

Queues: every doorbell and queue register is checked against the function's queue range.
Buffer space: RX admission against quotas. Bandwidth: TX token buckets and weights; RX DMA
round robin among functions. DMA tagging: AxUSER carries the function's stream ID on every
request. Errors stop one queue and are reported to its owner. Every queue has an epoch that
changes on disable, error stop and function-level reset; all outstanding work carries it, and
work of a stale epoch is discarded, so late data never reaches a reused queue.

Performance arithmetic (Dual-100G Server, 500 MHz core, memory reads 500 cycles, writes 200)
--------------------------------------------------------------------------------------------

- A 100 Gb/s port moves 12.5 GB/s: one 64-byte beat per 2.56 core cycles at full payload.
- TX 1518-byte frames on both ports: 16.3 M frames/s, 390 M read beats/s of the 500 M the read
  channel carries. Little's law at 500 cycles: 12.5 KB in flight per port, 33 reads of 1 KB in
  flight for both ports; 64 are allowed.
- Large send: doorbell to descriptor AR 24 cycles, descriptor return to grant 16, grant to the
  first payload AR 12, two 500-cycle reads, 24 beats of the first segment, last beat to segment
  final 24, and 24 to the MAC: about 1,120 of the 1,200 allowed.
- RX 128-byte frames on both ports: 84.5 Mpps per port (with 20 bytes of preamble and gap per
  frame), 169 Mpps in the core: one frame per 2.96 cycles through rxdma, two payload beats plus
  at most one completion beat per frame (3 W beats per frame, 507 M of 500 M, when no two
  completions share a line; 2.25 with full lines). Little's law at 200 cycles of write
  latency: about 70 payload writes in flight, 128 allowed; spread over 64 queues a queue has a
  completion only every 190 cycles or so, so completion lines carry one or two entries and
  the completion writes need about 72 in flight at one entry a write: cmpl keeps 128
  (:doc:`unit_cmpl`, "Bandwidth").
- RX front end at 64-byte line rate on both ports: 148.8 Mpps per port, one frame per 3.36
  core cycles per port, admitted or refused. Every stage of each port's front end (port FIFO
  read side, rxparse, rxclass, admission, the RX buffer's port writer and row write) takes
  such a frame in at most 2 cycles, so the port FIFO drops frames only while the core clock
  is stopped or the block is in reset; the per-stage costs and the cell RAM's schedule are in
  :doc:`unit_rxbuf` (sections "Cell RAM schedule" and "Latency and throughput"). Admitted
  64-byte frames on both ports take 0.595 of the cell RAM's cycles for their row writes,
  leaving at least 0.405 (202 M rows/s) to the reads; each such frame still holds a whole
  cell (256 bytes), and rxdma takes one frame per two cycles, so 64-byte frames are stored
  at line rate but delivered at less (known limit, in the README's known issues).
- RX latency budget, last beat to completion AW: FIFO 8, parse final 12, enqueue 8, select to
  payload AW 20, completion 12: 60 of the 150 allowed, plus the payload's write response.
- Single-25G Compact keeps 8 reads and 4 writes outstanding. A write holds its slot for its
  own beats, the 200-cycle response and about 4 cycles of registers, so with one write per
  frame (a buffer that holds the frame whole) it sustains 4 x 500 MHz / (beats + 204) RX
  frames/s: 25 Gb/s line rate for frames of about 330 bytes and more. An estimate of 200
  cycles per write (about 10 M frames/s, line rate from about 300 bytes) leaves out the
  burst's beats and the turnaround; the arithmetic is in :doc:`unit_rxdma`. A frame spread
  over two buffers takes two slots and halves the rate.
