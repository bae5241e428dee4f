Inter-unit interfaces
=====================

This page is the specification of every channel between the units of ``ebt_nic``. The
fields of every channel are the packed structs of ``ebt_pkg`` (``rtl/pkg/ebt_pkg.sv``); this
page gives their handshake, ordering and flow control. The host-visible formats are in
:doc:`host_interface`, the register map in :doc:`registers`.

Conventions
-----------

Naming
  A channel from unit ``a`` to unit ``b`` named ``x`` is the port set ``a_b_x_valid``,
  ``a_b_x_ready`` (when the channel has back-pressure) and ``a_b_x`` (the struct), with the same
  names on both units and on the wire in ``ebt_nic``. Data beats travel beside the struct as
  ``a_b_x_data``, ``a_b_x_keep`` and ``a_b_x_last``. Inside a unit, pipelined signals carry a
  stage suffix ``_s0``, ``_s1``, ... (``_s0`` is the stage where the input is registered); a
  unit port carries no suffix. A per-port channel of a unit with one instance is an unpacked
  array ``[NumPorts]``.

Handshake
  ``valid``/``ready`` channels transfer when both are high at a rising ``core_clk`` edge. Once
  ``valid`` is high, it and the payload hold until the transfer (checked by assertions on every
  channel). ``ready`` may depend on ``valid``; ``valid`` never depends on ``ready``. A channel
  marked *no ready* must be accepted in the cycle it is valid: its receiver has reserved room
  before the request was made (AXI read data, write responses, pushes, acknowledgements).

Clock and reset
  Every channel on this page is in the ``core_clk`` domain. Reset is ``core_rst_n``,
  active low, asserted asynchronously and released synchronously by ``ebt_rst_sync``. All
  ``valid`` outputs are low in reset. Port-clock signals exist only inside ``ebt_port``.

Configuration
  Every unit has one parameter ``Cfg`` of type ``ebt_cfg_pkg::ebt_cfg_t``; figures such as the
  number of ports, queues and the data width come from it. Identifier fields in the structs
  have the widths of the largest configuration; a smaller one leaves the upper bits zero.

Throughput figures below are the architecture's budget (Dual-100G Server, 500 MHz core).

Register bus (regs -> target)
-----------------------------

One request/response pair per target: ``regs_<t>_req_valid``, ``regs_<t>_req_ready``,
``regs_<t>_req`` (``ebt_reg_req_t``) and ``<t>_regs_rsp_valid``, ``<t>_regs_rsp``
(``ebt_reg_rsp_t``, *no ready*). A target answers every request exactly once, in request
order, after one or more cycles; it may hold several requests. ``regs`` keeps at most
``REG_OUTSTANDING`` (4) requests open and has room for all their answers. ``func`` is the page's
function for the function region (offsets below 0x800) and the function selected by the PF's
``FSEL`` register for the PF-reserved region (``pf`` set). ``regs`` itself answers SLVERR for the
PF region of a non-PF page and DECERR above the function count; those requests never reach a
target. A target answers offsets it does not implement with rdata zero and ``err`` zero.

Targets and their offset ranges are listed in :doc:`registers`.

Function table (fm -> all)
--------------------------

``fm_all_func_cfg [NumFunc]`` (``ebt_func_cfg_t``), a flop array broadcast to every unit that
needs it. A unit reads the entry of a function combinationally and registers the result.

Queue configuration push (qm -> units)
--------------------------------------

``qm_all_qcfg_valid``, ``qm_all_qcfg`` (``ebt_qcfg_t``), *no ready*. ``qm`` sends at most one
push every ``QCFG_GAP`` (8) cycles, so a receiver may take up to 8 cycles to store it. Receivers:
dfetch, txsched (every instance; each keeps the queues of its port), txdma, txoff, rxbuf,
rxdma, cmpl. Each stores the fields it needs (section "State ownership" of :doc:`architecture`).

- ``QOP_ENABLE``: the queue starts with producer, fetch and consumer indices zero, completion
  producer index zero and phase one, and the epoch given.
- ``QOP_DISABLE``: stop accepting new work; the push carries the new epoch (old + 1). Each
  unit in the queue's drain set acknowledges on ``<unit>_qm_qack`` when it holds no work of the
  queue. TX drain set: dfetch and the txsched instance of the queue's port (its ack means
  every job granted for the queue has left txoff, its completion request taken by cmpl);
  RX drain set: dfetch and rxdma (its ack means every frame selected before the disable has
  retired, its completion request taken by cmpl). A completion of the queue therefore
  enters cmpl before the drain request, whatever cmpl's room. When those
  acknowledgements are in, qm asks cmpl to drain the queue's completions on
  ``qm_cmpl_drain_valid``, ``_ready``, ``qm_cmpl_drain`` (``ebt_qack_t``); cmpl acknowledges on
  ``cmpl_qm_qack`` once every completion it holds for the queue is written and answered
  (their interrupts included). The drain request closes the queue in cmpl: a completion, a
  re-arm or a timer expiry of the queue that reaches cmpl after it is discarded and fires
  nothing, until the next ``QOP_ENABLE``. Then Q_STATUS.drained is set.
- ``QOP_STOP``: an error stop (qm decided it from an error report, see "Error reports"
  below); like a disable it carries a new epoch and units stop new work, and the drain set
  of the queue's direction other than dfetch acknowledges it: the txsched instance of the
  queue's port (every job granted for the queue has left txoff with its completion request
  taken by cmpl, and the queue has no large send in progress) or rxdma (every frame
  selected before the stop has retired, its completion request taken by cmpl). Work already
  taken goes on as without the stop: on TX, txsched grants no further packet of the queue,
  and every job whose descriptors dfetch has given out, and every large send whose probe
  has them, runs to its end (txsched keeps granting the send's continuations, txdma keeps
  its context and the queue's epoch, txoff keeps its live send), each sent job with its
  completion; after a payload read error of the queue, though, txdma flushes the queue's
  later jobs of the epoch (no frame, no completion), a large send's segments included.
  dfetch holds a descriptor error's report until txdma has asked for every whole packet
  before the failing index (RX: until rxdma has read every cached descriptor before it),
  so those packets are sent, large sends among them, and those frames are written and
  completed. A packet granted before a stop raised by another unit's report whose
  descriptor request reaches dfetch after the stop gets a stale answer and is flushed
  without a completion, as at a disable. A large send that fails ends as in section "Large
  sends (TSO)". dfetch does not acknowledge a stop.
- ``QOP_SCRUB``: function-level reset; clear every per-queue field; carries a new epoch.

Epoch rule: every job, descriptor read, payload read, payload write and completion carries the
epoch of its queue when the work was created. Work whose epoch differs from the queue's
current epoch in the unit that holds it is discarded silently (no completion); its queue has
been disabled, stopped or scrubbed, and its rings restart on the next enable. cmpl keeps the
epoch of the last ``QOP_ENABLE`` (not of the disable) so that in-flight work of a queue being
drained still completes up to cmpl's drain request; a completion of an older epoch than that
is discarded.

Drain acknowledgement ``<unit>_qm_qack_valid``, ``<unit>_qm_qack`` (``ebt_qack_t``), *no ready*,
once per ``QOP_DISABLE`` (txsched and rxdma: also once per ``QOP_STOP``; cmpl: once per drain
request). ``qm`` handles one disable or stop at a time.

Error reports (units -> qm)
---------------------------

``<unit>_qm_qerr_valid``, ``<unit>_qm_qerr_ready``, ``<unit>_qm_qerr`` (``ebt_qerr_t``) from
dfetch, txdma, rxdma and cmpl (no txoff event stops a queue). A source reports a queue's
error once; later errors of a stopped queue are not reported. qm records the first error of
an enabled queue (cause, index) and stops it through its drain engine, which takes disables
and error stops one at a time: it sends ``QOP_STOP``, waits for the acknowledgement of the
txsched instance of the queue's port or of rxdma, asks cmpl to drain the queue's
completions and waits for ``cmpl_qm_qack``, and only then sets the queue's error state
(Q_STATUS shows the error, its cause and index) and notifies the function through fm
(``qm_fm_fn_err``). So when the error shows, every packet and frame the queue took before
the stop has been sent or written, its completion written and answered and its interrupt
fired; an enable or a disable written then finds none of them in flight. Until then
Q_STATUS reads the queue enabled and its doorbells are ignored; a disable written in that
time notifies the function at once and drains the queue as any disable does (the stop is
then not waited for).

``qm_fm_fn_err_valid``, ``qm_fm_fn_err_ready``, ``qm_fm_fn_err`` (``ebt_fn_err_t``): fm sets
the function's error status and asks cmpl for an MSI on the function's event vector over
``fm_cmpl_fn_msi_valid``, ``fm_cmpl_fn_msi_ready``, ``fm_cmpl_fn_msi`` (``ebt_fn_msi_t``).
An MSI write answered with an error is reported by cmpl on ``cmpl_fm_msi_err_valid``,
``cmpl_fm_msi_err_func`` (*no ready*); fm sets the function's error state (cause
``QERR_CMPL_WR``) without another MSI.

Doorbells
---------

Descriptor doorbell (qm -> dfetch): ``qm_dfetch_fetch_valid``, ``_ready``, ``qm_dfetch_fetch``
(``ebt_fetch_req_t``). One notification per queue is pending at a time: a doorbell to a queue
whose notification is still pending updates its producer index and sends nothing more
(coalescing). The producer index delivered is the latest. Doorbells to disabled, stopped or
foreign queues are dropped by qm (foreign ones counted). Sustained rate: one per cycle.

Completion-ring doorbell (qm -> cmpl): ``qm_cmpl_cqdb_valid``, ``_ready``, ``qm_cmpl_cqdb``
(``ebt_cq_db_t``) with the absolute queue after the ownership check.

Descriptor cache (dfetch -> transmit and receive)
-------------------------------------------------

TX availability, per port: ``dfetch_txsched_avail_valid [NumPorts]``, ``_ready``,
``dfetch_txsched_avail`` (``ebt_tx_avail_t``): one event per whole packet cached (every
descriptor of the packet returned, the last with ``eop``), in ring order per queue, on the port
of the queue. txsched keeps a count of cached packets per queue; the count can never exceed
16, the cache depth.

TX descriptor read (txdma -> dfetch): ``txdma_dfetch_desc_req_valid``, ``_ready``,
``txdma_dfetch_desc_req`` (``ebt_tx_desc_req_t``) asks for the next packet of a queue;
``dfetch_txdma_desc_rsp_valid``, ``dfetch_txdma_desc_rsp`` (``ebt_tx_desc_rsp_t``, *no ready*)
returns the packet's descriptors one per cycle in ring order, ``last`` on the eop descriptor,
in request order across requests. The slots are freed as they are read. If the queue's epoch
differs from the request's (queue disabled after the grant), one response with ``stale`` set
and ``last`` set is returned instead. txdma reserves room for 16 descriptors per request.

RX availability: ``dfetch_rxdma_avail_valid``, ``_ready``, ``dfetch_rxdma_avail``
(``ebt_rx_avail_t``): descriptors newly valid in an RX queue's cache, in ring order. rxdma
keeps a count per queue. ``last`` is set on the event of the read that failed (its count is
the descriptors before the failing beat, possibly zero): no further descriptor of the queue
will become available until it is enabled again.

RX descriptor read (rxdma -> dfetch): ``rxdma_dfetch_desc_req_valid``, ``_ready``,
``rxdma_dfetch_desc_req`` (``ebt_rx_desc_req_t``); ``dfetch_rxdma_desc_rsp_valid``,
``dfetch_rxdma_desc_rsp`` (``ebt_rx_desc_rsp_t``, *no ready*), ``count`` descriptors one per
cycle. rxdma only asks for descriptors it has been told are available.

Transmit path
-------------

Job (txsched -> txdma), per port: ``txsched_txdma_job_valid [NumPorts]``, ``_ready``,
``txsched_txdma_job`` (``ebt_tx_job_t``). One job is one packet or one segment of a large
send. A grant needs a credit: each port starts with ``Cfg.tx_jobs_port`` credits, and txoff
returns one per job when the job has left txoff (sent or dropped, and its completion
request, if any, taken by cmpl) on ``txoff_txsched_credit``
(pulse, at most one per cycle, in job order: a flushed job's credit, and a dropped job's,
wait for the earlier jobs of the port; per port instance; txdma takes the same pulse as ``txoff_txdma_credit [NumPorts]`` for
the reset drain, see "Function-level reset"). ``seq`` increments by one per job of the port. ``probe`` and
``cont`` are described under "Large sends" below; a job with neither is a plain packet.

Charge (txdma -> txsched), per port: ``txdma_txsched_charge_valid [NumPorts]``,
``txdma_txsched_charge`` (``ebt_tx_charge_t``, *no ready*): exactly one per job, in job order,
once the job's descriptors are read (a packet) or its segment is cut (a segment): ``bytes`` is
the packet's or segment's bytes as read from host memory, header included (zero for a stale
job); txsched subtracts them from the function's token bucket and deficit.

Job data (txdma -> txoff), per port: meta ``txdma_txoff_meta_valid [NumPorts]``, ``_ready``,
``txdma_txoff_meta`` (``ebt_tx_meta_t``), then the job's beats ``txdma_txoff_valid``,
``_ready``, ``txdma_txoff_data``, ``_keep``, ``_last``, ``_err`` and ``_flush`` (both valid with
``last``, never both: ``err``, a payload read failed, drop the packet or segment with status
``TXS_RD_ERR``; ``flush``, the job's queue was disabled or scrubbed, or its function's reset
walk ended, after its meta was sent: drop it with no completion, as a flushed job). Jobs in
``seq`` order. A meta with ``flush``, ``tso_bad`` or ``seg_end`` set has no data beats. The meta
of a job whose reads txdma discards (``flush``, ``tso_bad``) follows the answers of those reads. Byte 0 of a packet or first segment is in lane 0 of the
first beat and ``keep`` is contiguous from lane 0, all ones but on the last beat. A
continuation segment's first payload byte is in lane ``lane`` of its first beat (``keep``
clear below it), so that it lands right after the header that txoff prepends.

Frame out (txoff -> port), per port instance: ``txoff_port_valid``, ``_ready``,
``txoff_port_data``, ``_keep``, ``_last``: whole frames only, at one beat per cycle once
started (the frame is released from the TX buffer only when complete).

TX completion (txoff -> cmpl), per port: ``txoff_cmpl_req_valid [NumPorts]``, ``_ready``,
``txoff_cmpl_req`` (``ebt_cmpl_req_t``, entry an ``ebt_tx_cmpl_t``): one per packet (one per
large send) in the queue's ring order, after the frame is committed to the TX buffer or the
packet dropped; a large send's after its last job (its last segment, or the end of a failed
send, meta ``seg_end``) is committed or dropped. No read of a packet's or send's buffers is
issued or outstanding then: txdma drains a port in job order, each job's data after its reads
are answered, and ends a failed send before requesting any further read of it. A job flushed
(a flush meta, or ``flush`` on its last beat) has no completion.

Large sends (TSO)
-----------------

A large send is a packet whose first descriptor has ``tso`` set. It is cut into segments of
``mss`` payload bytes (the last may be shorter, down to one byte), each sent as its own frame
behind a copy of the packet's first ``hdr_len`` bytes (the header template). Each segment is
one job, so the port re-arbitrates after every segment (preemption at segment boundaries) and
the send keeps its queue's place in the round robin.

Availability: dfetch's ``ebt_tx_avail_t.tso`` is set for a packet whose first descriptor
has ``tso`` set.

Segmentation contexts: each port has ``Cfg.tso_ctx`` contexts (Dual 16, Compact 2). txsched
counts context credits per port (reset: ``Cfg.tso_ctx``). A send holds one from its first
segment to its last. txdma owns the contexts' cursors and allocates the context number; txoff
keeps the header template of each context of its port.

txsched rules, per queue ``q`` of the port:

- A packet grant of ``q`` is a *probe* (``probe`` set) exactly when the packet it grants
  (``q``'s oldest cached packet not yet granted) was announced with ``tso``: it needs and
  takes one context credit. txsched keeps each cached packet's flag in announcement order.
  Any other packet grant is plain: it needs no credit and does not hold the queue, whatever
  the queue's other cached packets are.
- ``seg_active[q]`` is set by a charge with ``seg_more``; a grant of ``q`` while it is set is
  a *continuation* (``cont`` set, no packet count taken). It is cleared by a charge without
  ``seg_more`` and by ``QOP_DISABLE`` and ``QOP_SCRUB`` of ``q``. ``QOP_STOP`` leaves it and
  ``hold`` as they are: after a stop, ``q`` gets no packet or probe grant, but its send in
  progress (a held probe or continuation, or ``seg_active``) keeps its continuations to its end.
- After a probe or continuation grant, ``q`` is not granted again until the job's charge
  (``hold``) arrives. Plain packet grants keep their rate.
- With no context credit, queues whose next grant would be a probe are skipped; every other
  queue is scheduled as usual, so ordinary packets still flow when all contexts are busy.
- Credits return on ``ctx_rel`` of a charge and on ``txdma_txsched_ctx_free[p]`` (pulse).

txdma rules, per port:

- A probe whose packet is not a large send (or whose response is stale) is charged with
  ``hold`` and ``ctx_rel``: the credit returns at once.
- A probe whose packet is a large send allocates a free context (one always exists: credits
  never exceed free contexts), keeps the send's descriptors (up to 16) and cursor in it, and
  emits the first segment: ``hdr_len + min(mss, payload)`` bytes from the packet's start,
  ``seg_first``, ``seg_idx`` 0, ``seg_off`` 0. Its charge has ``hold`` and ``seg_more`` unless
  this segment is also the last.
- A continuation reads only the next ``min(mss, bytes left)`` payload bytes from the cursor
  (reads of at most 1 KB, never across 1 KB or 4 KB, as for packets); the header is read only
  for the first segment. ``seg_idx`` = k, ``seg_off`` = k x ``mss``, ``len`` = ``hdr_len`` plus
  the segment's payload, ``lane`` = (``hdr_len`` + 4 when ``vlan_ins``) mod the beat's bytes.
  Every segment's meta repeats the send's ``first_idx``, ``desc_count``, offload fields,
  ``mss`` and ``hdr_len``.
- The context is freed when the last segment is cut (``seg_last``; its charge has ``ctx_rel``
  and no ``seg_more``), or when ``QOP_DISABLE`` or ``QOP_SCRUB`` of the owning queue arrives
  with the send unfinished (``txdma_txsched_ctx_free`` pulse). ``QOP_STOP`` frees no context
  and does not end a probe that is collecting its descriptors. A continuation
  job that finds no context of its queue is a stale job: flush meta, charge with ``hold``,
  zero bytes and no ``seg_more``.
- Limits checked by txdma on the first segment (the specification's limits, ``ebt_pkg``):
  ``mss`` at least ``TSO_MIN_MSS`` (64), ``hdr_len`` at least ``TSO_MIN_HDR`` (54),
  ``hdr_len + mss`` (+ 4 with ``vlan_ins``) at most ``Cfg.max_frame_bytes``, at least one
  payload byte, total length at most ``TSO_MAX_SEND`` (262,143 bytes, header included). A
  send outside them is not segmented: one meta with ``tso_bad`` (no data), its charge with
  ``hold`` and ``ctx_rel``; txoff completes it with ``TXS_TSO_BAD``.
- A send fails at segment k by a payload read error there (its last beat carries ``err``)
  or by txoff's report of its first segment (below). txdma then ends the send: the next
  continuation granted for it reads nothing and is sent as the send's end, a meta with
  ``seg``, ``seg_last`` and ``seg_end`` and no data (charge of zero bytes with ``hold`` and
  ``ctx_rel``, no ``seg_more``; the context freed); segments cut before it are sent as they
  are. A payload read error in a segment that does not end its send is reported
  (``QERR_PAY_RD``) with the send's last job, after which the queue's later jobs in that epoch
  are flushed and qm's ``QOP_STOP`` follows; a ``QOP_DISABLE`` or ``QOP_SCRUB`` that frees
  the context first ends the send without the report and without a completion.
- Failure report (txoff -> txdma), per port: ``txoff_txdma_fail_valid [NumPorts]`` (pulse),
  ``txoff_txdma_fail [NumPorts]`` (``ebt_tx_seg_fail_t``: context and the first segment's
  ``seq``), no ready, at most one per cycle: the first segment of a send that does not end
  it failed in txoff. txdma applies it only to the live send of that context whose first
  segment had that ``seq`` (the context may have been freed and taken by another send).

txoff rules, per port:

- The first segment is parsed like a packet. Its header (after VLAN insertion) is checked:
  TCP over IPv4 or IPv6, not a fragment, header inside the header window, and the TCP
  header's end equal to ``hdr_len`` (+ 4 with ``vlan_ins``); else the send is refused with
  ``TXS_TSO_BAD``. It is also the source-address-check point of the whole send. The header
  is stored as the context's template.
- Each segment is built from the template: IPv4 total length or IPv6 payload length from the
  segment's length, IPv4 identification + k, TCP sequence number + ``seg_off``, FIN and PSH
  only on the last segment, CWR only on the first; the IPv4 header checksum by the
  incremental update HC' = ~(~HC + ~m + m') from the template's (the FPGA TCP/IP checksum
  paper, section on checksum incremental update); the TCP checksum over the pseudo-header
  with the segment's TCP length, the header and the segment's payload. A large send implies
  both checksums whatever ``ip_csum`` and ``l4_csum`` say.
- A send failed at segment k (``TXS_TSO_BAD``, ``TXS_SRC_DENIED``, ``TXS_TOO_LONG``,
  ``TXS_RD_ERR``) has its later segments dropped silently (credits returned, nothing sent)
  and gets its one completion, with segment k's status, at its last job (its last segment or
  its end, ``seg_end``), when no read of it is left. A first segment that fails and is not the
  send's last is reported to txdma on ``txoff_txdma_fail`` at its commit. A send whose
  segments all pass gets ``TXS_OK`` when its last segment is committed. A send whose context
  is forgotten by a ``QOP_DISABLE`` or ``QOP_SCRUB`` of its queue (``QOP_STOP`` forgets
  nothing), or whose segment ends with ``flush``, has no completion.
- A context number may be reused by a new send's first segment immediately after the old
  send's last segment in the port's job order: txoff reads what a segment needs of its
  context before it takes the next job's first beat, and writes a template no earlier than
  its first segment's first beat.

Source address check (sav -> txoff)
-----------------------------------

``ebt_txoff_sav`` (one instance, in ``rtl/txoff``) holds each function's allowed set
(``ebt_sav_entry_t``: check enable, untagged allowed, ``SAV_MACS`` source MACs and
``SAV_VLANS`` VLAN IDs with valid bits) and is the register target of 0x8C0-0x8FF. Per port a
lookup ``txoff_sav_req_valid [NumPorts]``, ``txoff_sav_req_func [NumPorts]`` (*no ready*, at
most one per cycle per port) is answered ``SAV_LAT`` (2) cycles later on ``sav_txoff_rsp
[NumPorts]`` (``ebt_sav_entry_t``). txoff checks every frame after VLAN insertion: with the
check enabled, the source MAC must equal a valid entry and the outer VLAN ID a valid entry
(an untagged frame passes only with ``untagged_ok``); else ``TXS_SRC_DENIED``, nothing sent.
A register write takes effect for frames looked up from the cycle after it is answered.

Receive path
------------

Frame in (port -> rxparse), per port instance: ``port_rxparse_valid``, ``_ready``,
``port_rxparse_data``, ``_keep``, ``_last``, ``_err`` (MAC frame error, with ``last``). The core
side drains the FIFO faster than the line; ``ready`` low for a few cycles is absorbed by the
FIFO.

Parsed frame (rxparse -> rxclass, rxbuf), per port instance: headers
``rxparse_rxclass_hdr_valid``, ``_ready``, ``rxparse_rxclass_hdr`` (``ebt_rx_hdr_t``), once per
frame; data ``rxparse_rxbuf_valid``, ``_ready``, ``_data``, ``_keep``, ``_last`` (the frame
unchanged); status ``rxparse_rxbuf_status_valid``, ``_ready``, ``rxparse_rxbuf_status``
(``ebt_rx_status_t``), once per frame, at most 16 cycles after its last data beat. All three
are in frame order. A frame's header record is sent no later than its last data beat and no
later than its ``RX_HDR_BEATS`` (Dual 3, Compact 10) data beat, whichever is first.

Classification (rxclass -> rxbuf), per port: ``rxclass_rxbuf_cls_valid [NumPorts]``,
``_ready``, ``rxclass_rxbuf_cls`` (``ebt_rx_cls_t``), once per frame in frame order, at most
``RX_CLS_LAT`` (16) cycles after its header record. Sustained: one per cycle per port.
rxbuf drives ``_ready`` from a flop (the record enters a register slice with a skid entry),
so the ready carries no path from rxbuf's admission back into rxclass. rxbuf holds up to ``RX_HDR_BEATS + RX_CLS_LAT`` data beats per port until the frame's
classification arrives, then admits or drops the frame before writing any cell.

Default queues (rxclass -> rxbuf): ``rxclass_rxbuf_defq [NumFunc]``, each function's
function-relative RX_DEFQ, a flop array read by rxbuf to place replicas.

rxbuf to rxdma: the queue events ``rxbuf_rxdma_qev`` and dequeue requests ``rxdma_rxbuf_deq``
(valid/ready), the frame and row streams ``rxbuf_rxdma_frm``, ``rxbuf_rxdma_row`` and
``rxbuf_rxdma_row_data`` (no ready; rows are credited by ``rxdma_rxbuf_row_credit``), and the
release of read frames ``rxdma_rxbuf_rel`` (no ready); specified in :doc:`unit_rxbuf`.

Drop events (rxbuf -> stats): ``rxbuf_stats_drop_valid [NumPorts + 2]``,
``rxbuf_stats_drop`` (``ebt_rxbuf_drop_t``: function, queue, cause, length), *no ready*; drop
events (rxdma -> stats): ``rxdma_stats_drop_valid``, ``rxdma_stats_drop`` (the same struct,
causes ``RXB_DROP_DESC_ERR`` and ``RXB_DROP_QUEUE_OFF``, length zero), *no ready*, at most
one per cycle, for every frame rxbuf handed to rxdma that gets no ordinary completion
(:doc:`unit_rxdma`, "Drop events"); and per port ``port_stats_rx_drop`` (a core-domain pulse
per frame dropped at the port FIFO).

RX completion (rxdma -> cmpl): ``rxdma_cmpl_req_valid``, ``_ready``, ``rxdma_cmpl_req``
(``ebt_cmpl_req_t``, entry an ``ebt_rx_cmpl_t``), per queue in ring order, only after every
payload write of the frame has its response.

Classifier units (rxclass -> rxclass_hash, rxclass -> rxem)
-----------------------------------------------------------

The receive classifier is laid out as three units: ``rxclass`` (filter lookup, decision,
queue selection, output FIFO, filter command engine, the register target of the classifier's
offsets and the RSS register side), ``rxclass_hash`` (every port's copies of the RSS keys and
indirection tables, the Toeplitz hash and the indirection read) and ``rxem`` (the exact-match
five-tuple table and its registers). Every signal between them leaves its unit from a register
(a RAM's read data counts as one), so that each unit is timed and laid out alone with the
input and output delays of the unit constraints. Cycles are those of the classifier's lookup
pipeline (:doc:`unit_rxclass`, "Lookup pipeline"): a header accepted in cycle ``H`` is in p2
in ``H + 3`` and in p5 in ``H + 6``; the split changes none of them.

RSS hash (rxclass -> rxclass_hash, per port): ``rxclass_hash_valid [NumPorts]``,
``rxclass_hash_map [NumPorts]`` (64 bits, the filter's function map of the frame before the
enables) and ``rxclass_hash_in [NumPorts]`` (``RSS_IN_W`` bits, the Toeplitz input) are
rxclass's p2 registers, *no ready*, one frame per cycle per port. rxclass_hash takes from them,
in the same cycle as rxclass's p2, the frame's function (first function of the map with
``FN_CFG.enable``; for a single destination the only one) and its active copy from
``rxclass_hash_bank [NumFunc]`` (rxclass's active-copy registers), reads that row of its key
copies, and returns, for the frame in rxclass's p5 (three cycles later), the hash
``hash_rxclass_hash [NumPorts]`` (32 bits, a register) and the indirection word of each copy
``hash_rxclass_ind [NumPorts]`` (``ebt_rss_ind_words_t``, the RAMs' read data; only the frame's
copy is read, the other holds its last word). rxclass uses both only for a single-destination
frame and selects the copy it took in p2. A frame of another decision reads a row rxclass
does not use.

RSS copy writes (rxclass -> rxclass_hash): ``rxclass_hash_key_wr`` (``ebt_rss_key_wr_t``: one
key word, or every word of a copy, of one function) and ``rxclass_hash_ind_wr``
(``ebt_rss_ind_wr_t``: one indirection word into the copies whose enable is set), *no
ready*, at most one of each per cycle, registered in rxclass: every port's copy is written one
cycle after the RSS register side makes the write (the register image is written in the cycle
itself). Order and timing of the writes are the RSS register side's (:doc:`unit_rxclass`,
"RSS key and table: shadow and active copies").

Exact-match lookup (rxclass -> rxem, per port): ``rxclass_rxem_lk_valid [NumPorts]`` and
``rxclass_rxem_lk_key [NumPorts]`` (``ebt_em_key_t``) are rxclass's p3 registers (set at the end
of p2), *no ready*: a lookup of a single-destination IPv4 or IPv6 frame whose function is not
in its function-level reset, at most one per cycle per port, in cycle ``L = H + 4``. rxem
answers every lookup exactly two cycles later, from registers: ``rxem_rxclass_res_valid
[NumPorts]`` (``res_valid`` in ``L + 2`` equals ``lk_valid`` in ``L``), ``rxem_rxclass_res_hit
[NumPorts]`` and ``rxem_rxclass_res_act [NumPorts]`` (``ebt_em_act_t``), used by rxclass in
p5. The table's state a lookup sees is that sampled at the end of ``L``.

Exact-match registers (rxclass -> rxem): rxclass accepts an exact-match register request
(EM_KEY_SRC to EM_COUNT in the function region, EM_QUOTA and EM_USED in the PF region) like
any other, then sends it on ``rxclass_rxem_req_valid`` (a one-cycle pulse) with
``rxclass_rxem_req`` (``ebt_reg_req_t``), both registers, and accepts no other request until
rxem's answer ``rxem_rxclass_rsp_valid`` (a one-cycle pulse, a register) with
``rxem_rxclass_rsp`` (``ebt_reg_rsp_t``): at most one request outstanding, one answer per
request, *no ready* either way. rxem holds the request in a register from the cycle after the
pulse until it may proceed (an EM_CMD write while a command is in progress, an operand access
while the command loader uses the operand RAM), takes it, and answers one cycle after taking a
flop register or any write, two cycles after taking an operand read. rxclass answers on the
register bus one cycle after rxem's answer.

Exact-match walk (rxem -> rxclass): ``rxem_rxclass_walk_busy [NumFunc]``, a register, high from
the cycle after the function's ``flr_active`` rises until the cycle after the last cycle of the
walk that deletes its entries. rxclass ORs it into ``rxclass_fm_scrub_busy`` with its RSS scrub
busy, which is high from the cycle of the rise, so fm sees the function busy without a gap.

Function-level reset (fm -> all)
--------------------------------

fm runs the function-level resets (FLR) of any number of functions at once, each with its own
progress through the steps below; a request for a function already in reset is absorbed.
Where a step uses a shared engine (qm's walk, the function scrub of stats and fm, cmpl's
vector walk), the functions waiting for it are served in turn without waiting for each
other's drain (the function manager's page, section "Function-level reset", and its bound
in section "Reset length bound").

1. Quiesce: ``fm_all_func_cfg[f].flr_active`` rises. From that cycle qm ignores (and counts
   in DB_DROPPED) the function's doorbells and queue register writes, txsched schedules none
   of its queues (a large send stops at its next segment boundary), rxclass and rxbuf refuse
   its frames at frame start (counted as drops of the function), cmpl discards its completion
   and MSI requests, and its work already in cmpl short of AXI, which stays discarded after
   done (a completion already issued on AXI finishes), and fm sends it no event.
2. Queue scrub: ``fm_qm_flr_valid``, ``_ready``, ``fm_qm_flr_func``. qm scrubs every TX and RX
   queue of the function's ranges: the context returns to its reset state with the epoch
   advanced (disabled), a disable in progress is abandoned, and a ``QOP_SCRUB`` push goes to
   every unit (at most one push per ``QCFG_GAP`` cycles). ``qm_fm_flr_done`` (pulse) follows
   the last push. Units treat ``QOP_SCRUB`` like ``QOP_DISABLE`` (with no acknowledgement) plus
   clearing the queue's state:
   dfetch drops the queue's cache and marks its reads in flight stale, txdma and txoff free
   its segmentation context, rxbuf frees the queue's frames (cells and replica reference
   counts return to the pool and to the function's quota), rxdma and cmpl clear the queue's
   ring state.
3. Drain: fm waits until ``axi_fm_rd_outst[f]`` and ``axi_fm_wr_outst[f]`` are zero,
   ``rxbuf_fm_idle[f]`` (the function holds no RX buffer cell and no frame in admission) is
   set and ``txdma_fm_tx_busy[f]`` (txdma -> fm, a level per function) is low, for at most
   ``FLR_DRAIN_CYCLES`` (65,536) cycles from the end of step 2; on expiry the reset goes on
   and FN_FLR.timeout is set. Late responses are absorbed by the epoch checks.
   ``txdma_fm_tx_busy[f]`` is high while the function has transmit work of its own that can
   still make a payload read or a frame: a job of it taken by txdma and waiting for its
   descriptors or its cut, a buffer of it not yet cut into reads (only until the end of
   step 2, below, except a buffer of its previous incarnation, which counts until txdma
   drops it), a payload read of it cut
   and not yet answered, or a job of it sent to txoff without ``flush`` whose credit txoff
   has not yet returned (its frame has left on the port or was dropped, and its completion
   request was taken by cmpl). A job of the
   function waiting in txdma's job queue behind another function's job, its reads all
   answered, is not its work: the queue scrub of step 2 has changed its queue's epoch, so
   it is flushed whole when it reaches the head of the port's drain (flush meta, no data,
   no completion), whatever it waited for. A job granted before step 1 and still in
   txsched's job FIFO is taken by txdma after step 2 and gets a stale answer from dfetch
   (or finds no context, for a continuation): it reads nothing. The drain therefore does
   not wait for another function's held reads. ``fm_txdma_flr_walked[f]`` (fm -> txdma, a
   level per function from flops) is high from the end of step 2 (``qm_fm_flr_done`` of
   the function's walk) until done: txdma drops a buffer of the function that is not yet
   cut into reads without a read (a segment record without ring beats, which ends its job
   with ``flush``) and leaves such buffers out of ``txdma_fm_tx_busy[f]``, so a buffer waiting
   behind another function's buffer for reorder space does not hold the drain either; one
   that reaches the read walker only after done is dropped there too (it was pushed before
   done, which changes txdma's generation of the function).
   txsched's jobs in flight are not part of
   the drain. The AXI counts alone do not suffice: they are zero between two
   jobs' reads while txdma still holds a buffer of the function, whose reads would then be
   issued after the drain.
4. Function scrub: ``fm_all_flr_scrub_valid`` (pulse) with ``fm_all_flr_scrub_func``. cmpl
   clears the function's 16 vectors (address, data, mask, pending), stats its function counters
   and the counters of the queues in its ranges (a walk of one counter row per cycle),
   rxclass its RSS key and indirection table, fm its mailboxes both ways, error cause and count
   and event vector. cmpl and stats answer ``cmpl_fm_scrub_done`` (with
   ``cmpl_fm_scrub_done_func``) and ``stats_fm_scrub_done`` (pulses); rxclass walks from the
   rise of ``flr_active`` and shows ``rxclass_fm_scrub_busy[f]`` until its walk has ended.
   ``fm_all_flr_scrub_tmo`` tells cmpl that the drain timed out (it then does not wait for
   the function's outstanding bursts).
5. Done: ``flr_active`` falls, FN_FLR.done sets (cleared by the next request of the function)
   and the PF gets an event MSI on its event vector. The function can enable its queues again
   at once. The PF-written assignment (queue ranges, stream ID, enable, RX discard, quotas, TX
   rates and weights, filter entries, SAV entries) survives.

A reset of the PF (function 0, requested by itself) follows the same steps for the PF's own
queues and state; the function table and every other PF-written assignment survive.

AXI clients (-> axi)
--------------------

Read clients dfetch (``dfetch_axi_``) and txdma (``txdma_axi_``):
``<c>_axi_ar_valid``, ``_ready``, ``<c>_axi_ar`` (``ebt_axi_req_t``); ``axi_<c>_r_valid``,
``axi_<c>_r_data``, ``axi_<c>_r`` (``ebt_axi_rinfo_t``), *no ready*. Write clients rxdma and
cmpl: ``<c>_axi_aw_valid``, ``_ready``, ``<c>_axi_aw`` (``ebt_axi_req_t``); ``<c>_axi_w_valid``,
``_ready``, ``<c>_axi_w_data``, ``_strb``, ``_last``; ``axi_<c>_b_valid``, ``axi_<c>_b``
(``ebt_axi_binfo_t``), *no ready*. A client's W beats follow its AW order; the axi unit sends a
client's whole W burst after granting its AW and before another client's W. AxID is
``{client, tag}`` (ID map in :doc:`unit_axi`); AxSIZE is the full beat, AxBURST INCR, AxUSER the
stream ID of ``func``. A client limits its own outstanding requests to its tag space (a write
client to ``rx_wr_outst`` or ``cmpl_wr_outst`` writes) and keeps
tags unique among its outstanding requests (rxdma may reuse a write tag: same-ID writes are
answered in order).

Statistics (observed channels): the statistics unit observes, without driving their ready,
``txdma_txoff_meta`` (TX packets and bytes), ``txoff_cmpl_req`` (TX errors), ``rxdma_cmpl_req``
(RX packets, bytes and errors), the rxbuf drop events and the port drop pulses; it is the
register target of 0x400-0x7FF (:doc:`unit_stats`).

Outstanding per function: ``axi_fm_rd_outst [NumFunc]`` and ``axi_fm_wr_outst [NumFunc]``
(counts, for function-level reset). RX buffer use per function: ``rxbuf_fm_idle [NumFunc]``.

Unit instance summary
---------------------

============ =========== =================================================================
unit         instances   channels in / out
============ =========== =================================================================
regs         1           AXI4-Lite / register bus to each target (stats included)
fm           1           regs, qm fn_err, flr done, axi counts, rxbuf idle, TX busy, scrub dones /
                         func_cfg, fn_msi, flr to qm, function scrub
qm           1           regs, qerr, qack, flr / qcfg, fetch, cqdb, fn_err, flr done
dfetch       1           qcfg, fetch, AXI R, desc requests / AXI AR, avail, desc responses
txsched      per port    qcfg, avail, charge, ctx free, credit, regs / job, qack, TX busy
txdma        1           qcfg, jobs, desc responses, AXI R, credit, fail / AXI AR, desc requests,
                         meta+data
txoff        per port    qcfg, meta+data, sav rsp / frame to port, cmpl req, credit, sav req, fail
sav          1           regs, sav req per port / sav rsp per port
port         per port    frame to MAC, frame from MAC / frame in
rxparse      per port    frame in / hdr, data, status
rxclass      1           hdr per port, regs, hash and em results, em answers, walk busy / cls per
                         port, defq, hash requests and copy writes, em lookups and requests
rxclass_hash 1           hash requests per port, copy writes, func_cfg / hash and indirection
                         words per port
rxem         1           em lookups per port, em requests, func_cfg / em results per port, em
                         answers, walk busy
rxbuf        1           cls, data, status per port, qcfg, regs, defq / frames to rxdma, drops
rxdma        1           rxbuf, desc, qcfg, AXI B / AXI AW W, cmpl req, qerr, qack
cmpl         1           cmpl reqs, cqdb, qcfg, fn_msi, regs, AXI B / AXI AW W, qerr, qack
axi          1           client channels / AXI4 manager port
stats        1           observed channels, drop events, regs / register answers
============ =========== =================================================================
