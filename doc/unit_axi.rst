AXI manager port (axi)
======================

``ebt_axi`` (``rtl/axi``) puts the four DMA clients of Ebbtide-NIC on the single AXI4 manager
port: read clients dfetch and txdma, write clients rxdma and cmpl (channels in
:doc:`interfaces`, section "AXI clients"; port list in :doc:`integration`). It also counts
the outstanding reads and writes of every function for function-level reset.

Files: ``ebt_axi.sv`` (arbitration, slices, routing), ``ebt_axi_outst.sv`` (ID-to-function
table and per-function counts, one instance per direction), ``ebt_axi_chk.sv``,
``ebt_axi_outst_chk.sv`` and ``ebt_axi_bind.sv`` (assertions).

ID map
------

========= ========= ===================================== ===============
AXI ID    channels  client                                bits [6:0]
========= ========= ===================================== ===============
0xxxxxxx  AR, R     dfetch (``AXI_RD_CLIENT_DFETCH`` = 0) dfetch's tag
1xxxxxxx  AR, R     txdma (``AXI_RD_CLIENT_TXDMA`` = 1)   txdma's tag
0xxxxxxx  AW, B     rxdma (``AXI_WR_CLIENT_RXDMA`` = 0)   rxdma's tag
1xxxxxxx  AW, B     cmpl (``AXI_WR_CLIENT_CMPL`` = 1)     cmpl's tag
========= ========= ===================================== ===============

AxID = ``{client, tag}`` (client constants in ``ebt_pkg``); R is routed by RID[7], B by
BID[7], and the client gets RID/BID[6:0] back as ``tag``. Each client keeps its tags unique
among its outstanding requests; rxdma may reuse a write tag, and then every write in flight
with that ID must belong to the same function (the outstanding table keeps one function per
ID; asserted).

Other request fields: AxADDR and AxLEN from the client, AxSIZE = the full beat (6 on Dual,
4 on Compact), AxBURST INCR, AxCACHE 0011 (modifiable, bufferable), AxPROT 000, AxUSER =
``fm_all_func_cfg[func].stream_id`` looked up when the request is granted.

Microarchitecture
-----------------

::

  dfetch AR --+                                  +--> m_axi_ar*
  txdma AR  --+-- rr_arb --> AxUSER lookup --> slice
  rxdma AW  --+                                  +--> m_axi_aw*
  cmpl AW   --+-- rr_arb --> AxUSER lookup --> slice
                      |
                      +--> order FIFO (8) of granted write clients
  rxdma W --+                                          +--> m_axi_w*
  cmpl W  --+-- mux by order FIFO head --> slice ------+
  m_axi_r* --> input register --> axi_dfetch_r / axi_txdma_r (by RID[7])
  m_axi_b* --> input register --> axi_rxdma_b / axi_cmpl_b (by BID[7])

- AR and AW: ``ebt_rr_arb`` between the two clients of the direction (fairness asserted by
  the arbiter's checker); the grant, the tag and the looked-up stream ID enter an
  ``ebt_reg_slice`` whose registered output drives the manager port. A client's ready is its
  grant and the slice's (and, for AW, the order FIFO's) ready.
- W ordering: each AW grant pushes the client index into an 8-entry ``ebt_fifo``. W beats are
  taken only from the client at the FIFO head; the entry pops on that client's WLAST, so a
  whole burst goes out before the next client's, in AW grant order. When the AW slice waits
  for AWREADY, the burst's first W beats may reach the port before its AW (AXI4 allows W
  before AW; the subordinate may hold WREADY low until it has the AW).
- R and B: registered once; RREADY and BREADY are flops that go high the cycle after reset
  and stay high, because every client accepts every beat (no ready on the client side).
- Reset: the arbiters, the slices' valid and skid flags, the order FIFO, the R and B valid
  flags and the outstanding counts are reset; the slices' data registers and the R and B
  input registers are datapath registers without a reset. The manager port's AR, AW and W
  fields (ID, address, length, AxUSER; data, strobes, WLAST) are the slice's output register
  while its valid is high and zero while it is low (an AND with the slice's valid flop
  between the register and the port), so every manager-port output is known from reset
  (:doc:`integration`, "Outputs after reset").
- Outstanding counts (``ebt_axi_outst``): a 256-entry flop table (256 x log2(functions)
  bits) records the function of each AXI ID at the manager-port handshake; the count of that
  function increments; on RLAST (reads) or B (writes) the function is looked up and its count
  decrements. Counts are 9 bits (``AXI_ID_W + 1``) per function.

Latency and throughput
----------------------

- Client AR or AW to the manager port: 1 cycle (slice). W: 1 cycle. R and B: 1 cycle.
- One AR, one AW and one W beat per cycle sustained; R and B one per cycle (the port's rate).
  Arbitration alternates between two requesting clients, so each gets at least every second
  grant.
- Write slots: the unit adds no limit of its own (the per-function counts hold up to 256,
  the two write clients' 128 each, and the order FIFO orders W behind AW without bounding
  the writes in flight); rxdma keeps at most ``rx_wr_outst``
  payload writes (128 Dual, 4 Compact) and cmpl at most ``cmpl_wr_outst`` completion and MSI
  writes (128 Dual, 4 Compact) between AW and B, which the checker asserts on the manager
  port. Between a B on the port and the AW that reuses its slot there are 3 cycles: the B
  input register, the client's AW register and the AW slice. With a memory that answers
  200 cycles after the last W beat, a burst of ``n`` beats therefore holds its slot for
  about ``n + 204`` cycles, not 200: on Compact, 4 slots carry 4 x 500 MHz / 224 = 8.93 M
  writes/s of 320 bytes (20 beats). The receive rates that follow from it are in
  :doc:`unit_rxdma` ("Latency and throughput").
- ``axi_fm_rd_outst`` / ``axi_fm_wr_outst``: +1 two cycles after the request's handshake
  cycle, -1 three cycles after the RLAST or B handshake cycle. The count is never below the
  true number of outstanding transactions, which is what function-level reset needs.

Timing: the AxUSER lookup is a NumFunc:1 multiplexer of 16 bits after the two-way
arbiter, before the slice; the ID-to-function lookup on the response side is a 256:1
multiplexer of 6 bits between two register stages.

Error handling
--------------

RRESP and BRESP are forwarded unchanged to the client of the ID (SLVERR and DECERR included);
the unit itself never creates an error. The clients act on errors (see :doc:`interfaces`).

Assertions (``ebt_axi_chk``, ``ebt_axi_outst_chk``)
---------------------------------------------------

Manager-port AR, AW and W payload stable while valid and not ready; client AR/AW held while
waiting; no burst crosses a 4 KB boundary (AR and AW addresses and lengths); requests name an
existing function; a read ID is never reissued while outstanding; a reused write ID keeps its
stream ID; R and B only for outstanding IDs; the order FIFO never overflows; writes
outstanding on the port per write client (by AWID[7] and BID[7]) within ``rx_wr_outst`` and
``cmpl_wr_outst``; counts never go below zero or past their maximum. Checks start the cycle after reset release.

Verification
------------

``dv/unit/axi`` (Dual-100G Server) and ``dv/unit/axi_compact`` (Single-25G Compact),
``tb_axi``: 1,500 random bursts per client (random function, address, 1 to 64 beats inside a
4 KB page, mostly aligned, some unaligned starts, unique tags, up to 24 outstanding per
client and a write client no more than its configured limit (4 each on Compact), random
valid gaps); W beats offered as soon as their AW is offered. A memory model with
random ready and latency returns read beats of different IDs interleaved and out of order,
answers writes out of order, and answers SLVERR and DECERR for two address regions. Checked:
every AR/AW field (ID, address, length, size, burst, cache, prot, AxUSER against the function
table), W beats belong to the oldest open AW with the right data, strobes and WLAST, every R
beat and B reaches the issuing client with its data and response, the per-function counts
equal an independent count taken on the manager port (at the latencies above) in every
cycle, and all counts are zero after the traffic. Back-pressure and client gaps change every
500 cycles. One reset in the middle of the traffic drops what is in flight (clients and memory
model forget it, counts restart at zero) and the traffic continues. Seeds 1-3 pass on both
configurations, the write clients at their limits. A planted fault (order FIFO popped on
every W beat instead of WLAST) fails the test on Compact; write clients
with 24 writes outstanding fail the checker's limit assertion on Compact.

Not done: per-function or per-client outstanding limits inside this unit (clients limit
themselves, as :doc:`interfaces` specifies; the per-client write limits are asserted, the
read limits are not). Line coverage (Verilator,
``dv/unit/axi``, seed 1): every line of ``ebt_axi``; branch and toggle coverage not
collected; formal not run.
