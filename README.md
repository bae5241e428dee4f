# Ebbtide-NIC

Ebbtide-NIC is the datapath of a dual-port 100 Gb/s Ethernet NIC for an I/O chiplet, in
SystemVerilog: 64 isolated host functions, 1,024 TX and 1,024 RX queues, descriptor DMA over a
512-bit AXI4 manager port, receive-side scaling, and checksum and TCP segmentation offload for
IPv4 and IPv6. The
top module is `ebt_nic` (`rtl/top/ebt_nic.sv`), one parameterised design in two shipped
configurations. The specification is in `doc/` (reStructuredText; start at `doc/index.rst`).

```
  AXI4-Lite --> regs --> qm --> dfetch ----------------+   AXI4 manager (DMA, MSI)
                  |       |        | descriptor caches  |        ^
                  fm      v        v                    |        |
                      txsched/p -> txdma (reorder, -----+--> axi +
                                     |  segmentation)   |        |
                    sav --> txoff/p + csum (TSO, SAV)   |        |
                                     v                  |        |
                 MAC TX <-- port/p (async FIFO)         |        |
                 MAC RX --> port/p --> rxparse/p + csum |        |
                                  --> rxclass --> rxbuf --> rxdma -> cmpl (rings, MSI)
                                                    stats (counters)
```

## Configurations

| figure | Dual-100G Server (`CfgSel=0`) | Single-25G Compact (`CfgSel=1`) |
|---|---|---|
| Ethernet ports | 2 | 1 |
| data path width | 512 bit | 128 bit |
| functions | 64 | 4 |
| TX / RX queues | 1,024 / 1,024 | 8 / 8 |
| MAC/VLAN filter (hashed / CAM) | 256 / 16 | 16 / 4 |
| RSS indirection entries per function | 128 | 16 |
| RX buffer | 512 KiB shared (256 KiB per port) | 16 KiB |
| TX buffer per port | 64 KiB | 8 KiB |
| descriptor / TX payload reads outstanding | 32 / 64 | 8 / 8 |
| RX payload writes outstanding | 128 | 4 |

The requirements name 32 RX writes outstanding; Dual has 128 because Little's law at the
200-cycle write latency for 128-byte frames at line rate on both ports needs about 70.

Clocks on the reference flow: core 500 MHz, each port 312.5 MHz.

## Features

Built, wired into `ebt_nic` and exercised by the top-level tests of `make test` (test names in
brackets; unit tests in `dv/unit/` cover each unit alone):

- Registers: AXI4-Lite subordinate with one 4 KB page per function, PF-reserved region
  answering SLVERR to other functions, DECERR above the function count, in-order answers with
  four accesses open. The register map is written once in `sw/ebt_regmap.toml`;
  `sw/gen_regmap.py` generates the RTL constants, the C header `sw/ebt_regs.h` and
  `doc/registers.rst` [regs_access].
- Function table written by the PF (queue ranges, stream ID, enable), function error status
  and count (every queue error and MSI write error counted, one MSI write error per cycle
  sustained), event MSIs, 64-byte mailboxes each way, every word 0 after each reset until
  written (a clear walk of 2,048 cycles on Dual, 128 on Compact, during which fm's registers
  wait) [mbox, drv, mbox_reset]. Function-level reset: requests from the
  PF or the function itself queued, the function quiesced, its queues scrubbed through the
  queue manager, its AXI transactions and RX buffer cells drained (bounded by 65,536 cycles,
  a timeout bit otherwise), its vectors, counters, mailboxes and RSS state scrubbed, done and
  an event MSI to the PF, while every other function runs on; the PF's assignment survives.
  Resets of several functions run at once, each with its own quiesce, drain, time-out and
  scrub progress, and a reset's length depends only on its own function's outstanding work
  plus the function manager page's bound (45,000 cycles Dual, 4,000 Compact); the drain
  waits for the function's own transmit work only, and a job of a reset function queued
  behind another function's is flushed whole [flr, flr_rx, flr_random, flr_stall,
  flr_timeout, flr_hold, flr_pair, flr_pf, flr_txbuf].
- Software: a small C99 driver `sw/ebt_drv.c` over `sw/ebt_regs.h` (init, function and queue
  setup, TX post with checksum, VLAN and TSO offload requests, RX post and poll, interrupt
  vectors, mailboxes, function-level reset request, RSS key and table, MAC/VLAN filter
  commands with their status, default queue and miss policy, transmit scheduler settings,
  receive-buffer quotas and use, source address check), its register and memory accesses
  through an access layer of callbacks; the testbench runs it against the RTL through DPI-C
  [drv, drv_steer].
- Queue manager: contexts for all TX and RX queues in SRAM behind a 32-entry write-back cache,
  doorbell coalescing, ownership check and translation of function-relative queue numbers,
  enable with configuration push, disable with drain, error stop through the same drain
  engine (Q_STATUS shows the error and the function event is raised only once the queue's
  taken work and its completions have ended), per-queue epoch; Q_STATUS.enabled reads the
  queue's real state, enable_pend while an enable is on its way [q_status]; a queue enabled
  the moment it shows a descriptor error loses none of the packets or frames before the
  failing index [desc_err_enable, rx_desc_err_enable].
- Descriptor fetcher: up to 8 descriptors per read, 16-entry per-queue caches, 32 reads
  outstanding (8 on Compact) returning out of order and reordered, refetch at half empty,
  never across the ring end, abort and late-data discard by epoch; an error in the middle of a
  batch keeps the descriptors before the failing beat and stops the queue there [tx_error,
  desc_err].
- Transmit scheduler per port: token bucket per function, deficit-weighted round robin by
  bytes among functions, round robin among a function's queues by a hierarchical bitmap search,
  credit-limited, one grant per cycle [perf_tx, tx_rate]; a large send is scheduled one
  segment per grant, so other functions and queues get their turns between segments, with
  segmentation-context credits (16 per port, 2 on Compact) that only large sends wait for
  [tx_tso, tx_tso_rand]; another function's small packets wait behind continuous large
  sends no more than the scheduler page's bound [tx_tso_wait]; whether a packet is a large
  send is known per packet from its announcement, so a queue's small packets between its
  large sends keep their rate [tx_tso_mix].
- Transmit DMA: gather of up to 16 buffers, reads of at most 1 KB that never cross 1 KB or
  4 KB, 64 outstanding (8 on Compact), a reorder buffer per port reserved at issue,
  realignment of unaligned buffers, reads paced to the one beat per cycle that R returns, so
  that a job's data is not spread over the reads issued after it, payload errors stop that
  queue only and are reported to its function, a large send's deferred one also when its
  queue is disabled before the send's end [tx_basic, tx_error, tso_err_disable]; an error
  stop of a queue (a descriptor, payload or completion write error) stops new work only, so
  a large send in flight runs to its end with its completion, a failed one with its failing
  segment's status [tso_desc_err, tso_stop_mid]; for a large send a segmentation context
  holds the send's descriptors and cursor, the header is read once and each segment reads
  only its payload, realigned behind the header; the large-send limits (MSS, header length,
  segment size, send size) are checked first [tx_tso_rand].
- Transmit offload per port: Ethernet, two VLAN tags, IPv4 with options, IPv6 with extension
  headers, TCP, UDP; IPv4 header and TCP/UDP checksum insertion over the pseudo-header (UDP
  zero sent as FFFF), VLAN insertion, padding to 60 bytes, a single-port TX buffer with fixed
  write and read slots, store and forward, drops with completion status for malformed and
  over-length packets [tx_basic, csum_example]. TCP segmentation over IPv4 and IPv6: the
  first segment's header kept as the context's template, each segment's length,
  identification + k, sequence number, FIN/PSH on the last segment and CWR on the first
  rewritten, the IPv4 header checksum by the incremental update and the TCP checksum from the
  pseudo-header, header and payload sums; one completion per send [tx_tso, tx_tso_rand,
  perf_tso]. Source MAC and VLAN check after VLAN insertion against each function's allowed
  set (four MACs, four VLAN IDs, untagged) in the SAV table (`ebt_txoff_sav`, registers
  SAV_*), a violation dropping the packet or the whole large send [tx_drops]. Every frame
  captured on the TX ports is rechecked with scapy (`dv/py/recheck_tx.py`), and the segments of
  each large send are regrouped and checked against the send's payload.
- Tunnel transmit offload (VXLAN, GENEVE) of packets: the TX descriptor's tunnel layout
  decoded by txdma (`tun`, inner checksum requests, header length in 2-byte units, 14-bit
  MSS) and its large-send limits checked; txoff parses the outer headers, the VXLAN header
  (I flag) or GENEVE header (version 0, Protocol Type 6558, options stepped over), the inner
  Ethernet header with one tag, inner IPv4 or IPv6 and TCP or UDP while the beats stream,
  and inserts, independently as requested, the outer IPv4 header, inner IPv4 header, inner
  TCP/UDP and outer UDP checksums (the outer over the inner ones as inserted, UDP zero sent
  as FFFF at both layers; zero written into the outer UDP checksum over outer IPv4 when it
  is not requested); a tunnel request that does not parse is MALFORMED; the source check
  reads the outer header [txoff unit test, tunnel phases; tun_tx_csum, tun_malformed,
  known failures on the packets past the plain window]. Not built: the larger tunnel
  header window and the segmentation of tunneled large sends (known issue 26).
- Checksum engine: 32-lane (8 on Compact) pipelined one's-complement adder tree with byte
  masks, and the incremental update HC' = ~(~HC + ~m + m') (the FPGA TCP/IP checksum paper,
  section on checksum incremental update); the worked example 1200 with 4006 -> 3006 giving
  2200 passes in the unit test and through the TX path [csum_example].
- Port: asynchronous packet FIFOs with Gray pointers; the RX side drops a frame that finds no
  room for a maximum frame at its start, whole, and counts it through a Gray-counter crossing.
  A core reset alone ends a TX frame in progress with a closing beat carrying tlast and
  `mac_tx_tuser` (the MAC discards it), and no RX frame is delivered joined across the reset;
  the MAC models check that every frame on the wire is whole or marked [core_reset]. Each
  domain sees the other domain's reset only through synchronizers, at its own clock edges,
  and each FIFO's reader side is reset before its writer side; the monitor of
  port_reset_async checks that the port's core-side outputs change only at `core_clk` edges
  while port resets are asserted at arbitrary times [port_reset, port_reset_async].
- Receive parser per port: parse while streaming, IPv4 header and L4 checksum check over the
  pseudo-header and the L4 bytes up to the IP length, flags for fragments, runts, FCS errors,
  bad lengths and oversize frames (delivered truncated to 1,536 bytes, flag oversize, L4 not
  checked) [rx_basic on the scapy corpus `dv/tests/cases/`].
- Receive classifier: hashed 4-way MAC/VLAN filter (256 entries, 16 on Compact) with an
  overflow CAM, PF add/delete commands placed by hardware, function bitmap, broadcast and
  multicast replication map, Toeplitz hash with each function's 40-byte key, indirection table
  (128, 16 on Compact), miss to the PF default queue or drop [rx_basic, rx_miss_pf]. The RSS key
  and table are double-buffered per function: writes go to a shadow copy and RSS_COMMIT switches
  every later frame to it in one cycle, so a frame is classified wholly with the old or the new
  key and table [rss_commit]; a function-level reset during the refresh that follows a commit
  leaves both copies zero [flr_rss_refresh]. Next release, built: the exact-match five-tuple
  table (2,048 entries in 512 four-way buckets plus an 8-entry overflow CAM on Dual, 64 + 4 on
  Compact), looked up by every single-destination IPv4 or IPv6 frame after the filter and before
  RSS without changing the classification latency or the one-header-per-cycle rate (a table copy
  per port): queue, drop, mark (completion hash type 7) or queue and mark,
  completion flag 12 on a hit, a hit counter per entry; add, delete, query and counter read
  through EM_* registers by the owning function or the PF, per-function quotas, statuses
  done, full, duplicate, not found, not owned; a function-level reset deletes the function's
  entries [em_regs, em_steer, rxclass, rxclass_compact, rxclass_em, rxclass_em_compact;
  known issue 24].
- Receive buffer: one shared cell buffer in a single-port RAM, row writes granted first
  (even cycles, and odd cycles when a port's writer is held) and reads in the odd cycles
  left, so that each port's front end takes 64-byte frames at line rate, admission at frame
  start against the function's guaranteed quota and the common pool, both
  ports accounted in the same cycle, per-queue frame lists, reference-counted replicas; the
  limits may be written under traffic and each function's use is readable (RXB_USED,
  RXB_POOL_USED) [rx_isolation, perf_rx].
- Receive DMA: round robin among functions then queues, multi-buffer frames, writes split at
  buffer and 4 KB boundaries, 128 outstanding (4 on Compact), cells freed as the data leaves,
  in-order retirement, completion only after every payload write response [rx_basic, perf_rx;
  the ordering monitor checks it on every run]. Every frame taken from the buffer without an
  ordinary completion is counted as a drop of its function and queue; the head frame after a
  descriptor-read error gets a no-buffer completion [rx_nobuf].
- Completions and interrupts: per-queue rings with phase bit, write combining, moderation by
  count and timer, re-arm through the completion-ring doorbell, 16 MSI vectors per function
  with mask and pending bits, MSI only after the write response of its completion [every test;
  the ordering monitor `dv/sva/ebt_order_mon.sv`].
- Statistics: packet, byte, drop and error counters per queue and per function, and RX FIFO
  drops and frames without a destination per port (PF region), 64-bit, in SRAM, readable by
  each function for its own queues [drv_steer, rx_filter, rx_miss_pf].
- AXI4 manager: read and write arbitration, ID map, whole-burst W order, AxUSER = stream ID of
  the requesting function, per-function outstanding counts.

Every feature of the first release is in RTL and wired into `ebt_nic`; what is still short
of its target or not yet run is in the known issues.

Next release, in progress: the exact-match five-tuple steering table (unit rxem, `ebt_rxem`,
classifier page) is in the classifier's pipeline with its registers and driver calls, tested
at the unit level and at the top level by em_regs and em_steer (known issue 24); VXLAN and
GENEVE
offload is specified (host interface, and the transmit offload, receive parser, classifier
and checksum pages); its transmit side is built for packets (Features), the rest not
(known issue 26).

## How to run

The test command is `make lint test elab coverage formal mutants` (what `.ci/run` calls after
installing scapy into `build/venv`, and ccache, ABC and SymbiYosys where the machine lacks
them; it gives the same targets longest first, `make -j<cores> test-top mutants test-unit
lint elab formal test coverage`, so that make starts those first). It needs Verilator 5,
slang, Verible, Yosys with `read_slang`, SymbiYosys, eqy, ccache, GNU make, g++ and
Python 3. Every simulation build compiles through ccache where it is installed (the cache in
`build/ccache`); the two top-level testbenches compile their model code with `TOP_OPT`
(default `-O1`), the unit tests with Verilator's default (`-Os`).

- `make lint`: Verilator `-Wall` and slang on both configurations of `ebt_nic` (waivers with
  reasons in `lint/verilator.vlt`), the Verible format check, and the register-map check (the
  generated files match `sw/ebt_regmap.toml`), and the C driver `sw/ebt_drv.c` compiled as C99
  with `-Wall -Wextra -Werror` (its DPI-C layer of the testbench as C++).
- `make test`: every unit test in `dv/unit/*` and the top-level tests of
  `dv/tests/tests.txt` on both configurations, assertions on, fixed seeds, every top-level run
  from a random initial state of every flop and RAM, one of them with a reset under traffic
  [reset_traffic]; the frames captured on the TX ports are rechecked with scapy. Every
  top-level test runs on at least two seeds. One Verilator build per configuration, with the
  coverage flags, serves every run; unit tests that differ only in their plusargs share one
  build. The closing line counts passes and unexpected failures;
  known failures (`dv/known_failures.txt`, listed below) are printed but do not fail the run.
- `make regress`: every top-level test on seeds 1 to 10 (not part of CI).
- `make elab`: slang's unassigned-variable check and Yosys (`syn/elab.ys`) on both
  configurations: hierarchy, no latch, no combinational loop, no multiply driven net.
- `make perf`: the long performance runs (not part of CI).
- `make pnr SYN_CFG=compact [PNR_UNITS="regs axi"] SYN_THREADS=2`: layout of Single-25G
  Compact unit by unit with the stock OpenROAD flow on ASAP7 (`FLOW_HOME`), floorplan to
  finish, then a check per unit (every net routed, no router DRC violation, setup at the slow
  and hold at the fast corner met, every port constrained); summary in
  `build/syn/pnr_compact.txt` (not part of CI; tens of minutes per unit,
  implementation page, "Layout").
- `make gates [GATES_CHECKS=test|xcheck] [GATES_UNITS="axi regs port"]`: gate-level checks
  of Single-25G Compact on the ASAP7 cell models of the kit (`FLOW_HOME`) and the project's
  RAM macro models (in the Verilator build, the kit's sequential cells as models written
  from its Liberty by `dv/gates/gen_seq_models.py`, first compared with the kit's models in
  Icarus and checked in flop chains in Verilator): tx_basic (Compact, seed 1) on the
  whole-block netlist of `make synth
  SYN_CFG=compact` in place of the RTL, or with `GATES_UNITS` on the RTL top level with those
  units' netlists (`make synth SYN_CFG=compact SYN_UNIT=<unit>`, each in a shell with the
  RTL's ports generated by `dv/gates/gen_unit_gates.py`), checked against the model and
  rechecked with scapy; and the whole-block netlist (with `GATES_UNITS`, each unit netlist
  alone) started from X in Icarus, every output of the block checked known for 200 cycles
  after reset (`dv/gates/`); results in `build/gates/gates.txt` (not part of CI; a missing
  netlist fails; implementation page, "Gate-level checks").
- `make formal`: SymbiYosys (PDR, complete proofs) on the priority encoder, round-robin
  arbiter, register slice, FIFO (flop and RAM versions), bitmap search, the AXI unit's
  outstanding counts, the receive DMA writer's frame credits and the scheduler's job credits
  (needs SymbiYosys and ABC).
- `make coverage`: line, branch and covergroup coverage of the unit and top-level runs of
  `make test`, merged, known failures left out by name, report per unit against the 90%
  target, exclusions with their reasons in `dv/cov_exclusions.txt`.
- `make mutants`: the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each applied to
  its own copy of the tree under `build/mutants` and run against its named test (or eqy
  proof) after a baseline run of every named test; fails on an error, an unwaived survivor or
  more than two waivers (`MUT_JOBS`, default 2; needs eqy and, for the top-level rows,
  `PYTHON` with scapy); a row's line is found by its old text.

File lists: `rtl/ebt_nic.f` (everything, in compile order); `python3 syn/flist.py rtl/ebt_nic.f
--no-sva` gives the synthesis list without checker and bind files.

## Measured results

Measured on Dual-100G Server unless noted, with the memory model answering reads after 500
core cycles and writes after 200; each line names the make target and the test that measured it.

| target (requirements) | measured | by |
|---|---|---|
| TX 1518-byte frames, 64 queues over 16 functions, >= 98% of 100 Gb/s on both ports | port 0 100.00%, port 1 99.97% (wire bytes over the serialized wire time of the window's frames, never above the line; the window opens after the start-up, at each port's next frame once port 0 has sent 200 frames, and closes when every port has sent 2,000, so the time from the first doorbells is not in it); Compact 100.00% of 25 Gb/s, also over a window opened at the first frame (`+warm=0`) | `make test`, perf_tx |
| Large send: first beat of a 64 KB send at MSS 1460 within 1,200 core cycles of its doorbell | 1,103 cycles (ready reads answered whole, in any order); 1,106 with the read beats of different IDs interleaved | `make test`, perf_tso; tx_tso |
| Large send: the rest at line rate (>= 98% of 100 Gb/s) | 100.00% over the 45 segments | `make test`, perf_tso |
| Large sends preempted at segment boundaries: a 60-byte packet (64 on the wire) of another function behind one function's continuous 64 KB sends from two queues waits at most `tx_jobs_port` + 2 segment times (scheduler page: Dual 34, Compact 10) | longest 1,506 cycles = 24.48 segment times, mean 23.25, over 100 packets, the sends at 99.91% of the line; Compact longest 1,706 cycles = 6.93, mean 5.71, 99.79% | `make test`, tx_tso_wait |
| A queue's 64-byte packets between its own 64 KB sends at the rate of a queue without large sends | ratio 1.111 (56.65% and 62.92% of the 64-byte line); Compact 1.001 (99.95% and 100.03%) | `make test`, tx_tso_mix |
| RX 128-byte frames at line rate on both ports over 64 queues, no drops in 100,000 | 0 drops in 100,000 frames of 124 bytes before the FCS (128 on the wire), offered at 0.338 frames a core cycle (84.46 M frames/s per port, the test fails below the line rate), 16 functions of 4 RSS queues, moderation count 32 and timer 8 ticks on every queue, the driver polling every 128 cycles; 0.337 completions consumed a cycle, 0 port FIFO drops; with moderation count 4 or 1 and no timer 49,772 and 84,882 of 100,000 are dropped at admission (known issue 12) | `make test`, perf_rx; `dv/tests/run_test.sh perf_rx 0 1 +mod_count=4 +mod_timer=0` (and `=1`) |
| RX 64-byte idle latency, last beat to completion AW <= 150 cycles (payload write-response wait excluded) | 70 cycles (Compact 75) | `make test`, rx_latency |
| Isolation: a 64-byte flood with no buffers causes no drop for a function receiving 1518-byte frames at 50 Gb/s | 0 drops in 400 frames while 21,711 flood frames arrived, with a second line-rate flood on the other port, and 0 port FIFO drops on seeds 1 to 5; Compact 0 drops, 0 FIFO drops (7,200 flood frames, seed 1) | `make test`, rx_isolation (Dual seeds 1 to 5) |
| Function-level reset: done within the function manager page's bound after the later of its request and its own last response (45,000 Dual, 4,000 Compact), beside another function's writes held 10,000 cycles | 118 cycles (Compact 58) | `make test`, flr_hold |
| The same bound with the reset function's frames queued in the receive DMA writer behind another function's writes held past the drain time-out | 1,047 cycles after the request (the exact-match table's reset walk, 1,024 cycles on Dual, is most of it); Compact 158; timeout bit clear, the other function's writes still held | `make test`, flr_rxq |
| TX rate limit within 2% over a long window; weights 1:2:4 within 2% | shares 14.27 / 28.61 / 57.12% for 1/7, 2/7, 4/7 (port 0; Compact 14.40 / 28.59 / 57.01%); limited functions within 0.67% of TXS_RATE / TXS_PERIOD | `make test`, tx_rate |
| Compact receive at 25 Gb/s (architecture: line rate from about 330-byte frames in whole buffers) | 320-byte frames into 256-byte buffers (two writes each), moderation count 32 and timer 8 ticks: 2,460 of 5,000 dropped (known issue 5); 336-byte frames into 512-byte buffers (one write each): 0 drops in 5,000 | `make test`, perf_rx on Compact (known failure); perf_rx on Compact `+rx_frame_len=336 +rx_buf_log2=9` |
| 64-byte frames at line rate on both ports, 64 queues, no drop in 100,000 (architecture: front ends sustain 64-byte line rate) | 16 functions of 4 queues, moderation count 32 and timer 8 ticks: 77.21% of the line delivered (114.90 M of 148.81 M frames/s per port), 22,792 lost, all at admission, 0 in the port FIFOs; Compact (one function of 4 queues) 26.05%, 73,951 lost, all at admission (known issue 8) | `make test`, perf_rx64 (known failure) |
| 64-byte packets at line rate on both ports from 64 queues over 16 functions | 19.49% of 100 Gb/s (port 0); Compact 19.31% of 25 Gb/s (known issue 8) | `make test`, perf_tx64 (known failure) |

Every figure above was printed by its test (seed 1 unless noted) in the `.ci/run` of commit
36c5e2d, but the moderation count 4 and 1 figures of the 128-byte receive row,
which are of single runs on the design of commit f55df17 (`dv/tests/run_test.sh`, as named
there).

Synthesis and layout (implementation page, "Results": each figure with its commit and whether
the unit's RTL changed since; synthesis at the slow corner, before placement): the Compact whole
block (`make synth SYN_CFG=compact`, commit 4417462): 530,472 cells with 213 RAM macros,
meeting the 2.0 ns core clock by +253.7 ps after fanout buffering. Every Dual unit alone
(`make synth SYN_CFG=dual SYN_UNIT=<unit>`) meets 2.0 ns after fanout buffering, rxbuf by
the least (+43.1 ps, under the 100 ps margin, known issue 7); those of cmpl, rxparse, port, txsched, txdma, txoff, txoff_sav, rxdma, rxbuf, rxclass,
rxclass_hash, rxem, regs and fm are of this version's RTL. Layout (`make
pnr SYN_CFG=compact`, unit by unit, current constraints): regs, fm, qm, dfetch, txsched,
txdma, txoff, txoff_sav, rxparse, rxdma, cmpl, axi and port pass on this version's RTL;
rxbuf, stats and the classifier's three units (rxclass, rxclass_hash, rxem; each under the
unit limit) are not laid out (known issue 6).

## Release 1.0

Not tagged. What the release requires and where it stands on this version:

- First-release features: every one is built, wired into `ebt_nic` and passes its top-level
  tests on both configurations; the requirements' performance targets are met on Dual in
  `make test`. Still failing, listed in `dv/known_failures.txt`: Compact 320-byte receive
  into 256-byte buffers (known issue 5), the 64-byte receive and transmit rates (known
  issue 8; the refusals are at admission, none in the port FIFOs), the transmit DMA
  reader's large-send latency budget on one seed of its unit test (known issue 25) and the
  next release's tunnel tests (known issue 26). None is data corruption or a hang.
- Closure checks in CI (`make lint test elab coverage formal mutants` from `.ci/run`): see
  known issues 18, 20 and 23 for this version's run; the two-core CI time is not yet shown
  to be under the two-hour limit (known issue 20); `make regress` was not run.
- Layout (`make pnr SYN_CFG=compact`, unit by unit, the current constraints: `core_rst_n`
  timed in unit mode with the recovery and removal checks of its tree, crossings bounded by
  2,000 ps): regs (commit f55df17: setup +752.2 ps, hold +38.1 ps), fm (f55df17: +1,046.6 ps,
  +32.3 ps), qm (1ff63df: +234.5 ps, +32.3 ps), dfetch (e304f76: +161.8 ps, +6.8 ps),
  txsched (1ff63df: +374.5 ps, +35.7 ps), txdma (8993f77: +234.7 ps, +21.0 ps), txoff
  (37e5d9f: +118.4 ps, +17.7 ps), txoff_sav (f0b05d7: +1,015.0 ps, +36.6 ps),
  rxparse (4417462: +381.6 ps, +23.9 ps), cmpl (4417462, the same netlist as this version's:
  +102.9 ps, +0.8 ps), axi (4417462: +849.9 ps, +49.0 ps) and port (6fa2000: +637.7 ps on
  the core clock and +1,632.9 ps on the port clock, hold +12.4 and +28.4 ps) pass, each with
  0 DRC violations and every net routed, on their RTL of this version, and rxdma (328b98c:
  +151.9 ps, +29.3 ps) too; rxbuf (its layout stopped in its detailed route for memory),
  stats and the classifier's three units (rxclass, rxclass_hash and rxem, 44,292, 41,887
  and 33,250 cells on Compact) are not laid out.
  Compact has not passed `make pnr` (known issue 6).
- Gate level (`make gates`): the whole Compact netlist of commit 4417462 passes the reset from
  X in Icarus; the netlists of axi, regs, port, fm, txsched, qm, dfetch, txdma, txoff, rxdma,
  cmpl and rxparse of this version's RTL pass alone from X (qm, txsched, rxdma and dfetch
  those of their layouts of this version); tx_basic and rx_basic pass on the RTL top level
  with the netlists of axi, regs, port, fm, txsched, qm and cmpl joined, and with the
  netlists of dfetch and rxdma of their layouts of this version and those of txdma and txoff
  joined. The earlier joined failure was a dfetch netlist that lost the end-of-packet
  and large-send flags of cache slots 8 to 15 (a signed slot index that Verilator read as
  unsigned and the flow's front end as the language says; mended, dfetch laid out again;
  known issue 6). The top-level test on the whole netlist was not run.
- Timing: before placement Compact meets the core clock whole (+253.7 ps after buffering,
  commit 4417462, before this version's changes to txsched, txdma, txoff and rxclass); on
  Dual every unit alone that was synthesized meets it after buffering; of this version's
  RTL: cmpl +192.8, rxparse +570.8,
  port +1,113.6, txsched +158.9, txdma +219.7, txoff +437.9, rxdma +364.5, rxclass +437.3,
  rxclass_hash +898.3, rxem +549.7, txoff_sav +1,123.2, regs +999.5 and fm +876.6 ps, but
  rxbuf by only +43.1 ps (under the margin; known issue 7); the Dual block was not
  synthesized whole.

## Known issues

Each line: what, and why. The failing test cases are listed in `dv/known_failures.txt`, which
`make test` reports but does not count as unexpected failures.

1. Large-send figures are measured for one send on an idle block (perf_tso, tx_tso), for
   one function's continuous 64 KB sends from two queues beside another function's 60-byte
   packets on one port, at equal weights (tx_tso_wait), and for one queue alternating 64 KB
   sends and 64-byte packets (tx_tso_mix); sends of more queues or functions at once, other
   weights and sizes, and large sends beside heavier plain traffic are checked for content
   (tx_tso_rand) but have no rate or latency figure. The small packet's wait (about 25 of
   the 34 segment times the scheduler page allows on Dual) is set by the port's 32 job
   credits, each of which a segment can hold until it has left on the port; an in-flight
   byte limit sized to the bandwidth-delay product would shorten it (not built). In
   tx_tso_mix on Dual the reference queue itself reaches only 56.65% of the 64-byte line
   rate (`make test`, "Measured results"; see 8), so its ratio check (at least 95% of the
   reference) is weaker there.
2. txdma paces its reads to R's one beat per cycle (4 beats ahead), which keeps a job's data
   from waiting behind the reads issued after it as long as the memory answers reads roughly
   in the order they become ready; a memory whose latency varies from read to read can still
   return a job's read after later ones, and the in-order drain then waits for it.
   Descriptor reads of dfetch are not paced.
3. Function-level reset. A buffer of the reset function's old incarnation that reaches
   txdma's read walker only after the reset's done is dropped there without a read, but it
   counts in the function's transmit work until then: a next reset of the function that
   starts while such a buffer still waits behind another function's held reads waits for it
   or ends by its time-out (transmit DMA reader page, "Function-level reset"), and if it
   ends by its time-out while that buffer still waits, the buffer is read when it gets
   there. flr_cmpl_late (in the test list on Compact seeds 2 and 3, which pass in `make
   test`, the `.ci/run` of commit 36c5e2d) resets function 2 in each of 14 tries while the
   completion-ring writes of functions 1 and 3 are held 500 to 900 cycles and their packets
   fill the completion engine, 0 to 59 cycles after the answers to function 2's writes into
   each RX buffer that the try's last frame takes (found by address, so that frame has been
   classified before the reset); from each done the test reads it checks that no write goes
   to function 2's old completion rings or old MSI address, that no request of its stream ID
   starts before its new setup and none outside its memory, and then function 2's traffic
   with new rings and a new vector exactly. On commit 37e5d9f (the RTL and testbench of
   36c5e2d) it passes on Compact seeds 1 to 40 (`dv/tests/run_test.sh flr_cmpl_late 1
   SEED`; 10 to 14 of a run's 14 resets with function 2's last frame not completed before
   the done) and on Dual seeds 1 to 10 (`dv/tests/run_test.sh flr_cmpl_late 0 SEED`; 1 to 6
   such resets); Dual is not in the test list, and other seeds were not run. A run does not
   fail when no reset meets that case (it prints the count), and requests between the real
   done and the FN_STATUS poll that shows it (up to 98 cycles in these runs) are not
   checked. A payload write of the reset function that had already started when its queue
   was scrubbed still goes out, to the function's own old buffer under its own stream ID,
   and the drain waits for it. A
   job's credit waits until cmpl has taken its completion request, so a request of the reset
   function waiting in txoff's four-entry completion FIFO behind another function's holds
   the drain until cmpl takes it (and discards it, the function being in reset); while
   another function's completion writes are held, that wait can outlast the function manager
   page's bound, which assumes cmpl has room (drain_order's reset rounds place such a
   request there and check that no TX error of the old incarnation is counted after done).
   After a reset that ends by its time-out, its late transmit job is dropped with an error
   and counts one TX error of the new incarnation (printed, not compared). The RX write
   slots have no per-function share: one function's held writes can take every slot, and the
   other functions' frames then wait in the RX buffer (bandwidth, not reset length);
   answered entries waiting to retire behind another function's held write count against the
   retirement ring (twice the write slots, 256 on Dual). One RX queue fed by both ports with
   small frames at line rate needs up to 7 maximum-frame reservations per port of headroom
   in its function's quota (receive buffer page, "Admission"). The reset tests' TX check (no
   frame of the old incarnation ends on a TX wire after done plus the port's margin, 74
   cycles Dual, 120 Compact) skips a reset that ends by its time-out, and takes done from
   the polling read's return, up to about 50 cycles after the real done. On Dual flr_txbuf
   reaches its case (seeds 1 to 3 pass) but does not catch the planted fault that leaves the
   jobs sent to txoff out of txdma's work count (Dual seed 1, on a copy: the drain waits for
   the function's completion-write responses, which outlast its frames in the TX buffer); a
   shorter write latency for this test is not tried. flr_pair +payload passes on Compact
   seeds 6, 7 and 10 (outside the test list; `dv/tests/run_test.sh flr_pair 1 SEED +payload`
   on commit 37e5d9f: function 2's reset done 35 to 260 cycles after its request, function
   1's by its time-out).
4. Counters of a function reset under traffic are compared with the model at the end of
   every reset test (they restart from zero at done); after a drain time-out only the RX
   drops are compared and the other counters are printed, since late events of the old
   incarnation may still count; drops of frames sent to the function around its reset
   without a prediction (flr_rss_refresh, flr_timeout) are compared exactly where the
   frame's side of the scrub request is certain and within a window otherwise. rxdma's drop of a
   frame taken before its function's scrub carries the old generation and is discarded; only
   flr_hold on Dual exercises it (16 such drops in its run of `make test` recorded at commit
   1ca32e1; the stats unit test drives current-generation drops only). With one generation
   bit, a frame that waits in rxdma
   through two whole resets of its function would count in the newest incarnation (no test
   reaches it). The stats unit tests' "stale accumulator" step sees the lost event through
   STATS_LOST read a few cycles before the scrub request, so it relies on no event being lost
   between that read and the request.
5. Compact receive rate: 320-byte frames at 25 Gb/s into 256-byte buffers lose about half
   (perf_rx_c1_s1_frames_5000 fails: 2,460 of 5,000 dropped, all at admission, with
   moderation count 32 and timer 8 ticks). Each frame is two payload writes (256 and 64
   bytes), and the requirements' 4 writes outstanding, answered 200 cycles after their last
   beat, carry two frames per about 222 cycles (4.5 M of the 9.08 M frames/s of line rate).
   With one write per frame (512-byte buffers) a write of n beats holds its slot n + 204
   cycles, so line rate needs frames of about 330 bytes and more: 320-byte frames lose 53 of
   5,000, all at admission (`dv/tests/run_test.sh perf_rx 1 1 +frames=5000 +rx_frame_len=320
   +rx_buf_log2=9`, commit 37e5d9f), 336-byte frames none (`make test`, perf_rx on Compact
   `+rx_frame_len=336 +rx_buf_log2=9`; receive DMA writer page, "Latency and throughput";
   the architecture page states the same limit).
6. Size and layout: Compact synthesized whole (`make synth SYN_CFG=compact`, commit 4417462)
   is 530,472 cells (588,923 after fanout buffering), far over the 40,000 cells of a
   whole-block layout, so `make pnr` lays Compact out unit by unit. Units alone (`make synth
   SYN_CFG=compact SYN_UNIT=<unit>`; implementation page, "Units of Single-25G Compact
   alone"): the receive classifier is three units, cut at pipeline registers without
   changing its cycles (classifier page, "Units"): rxclass (filter, decision, queue
   selection, registers) 44,292 cells, rxclass_hash (RSS key and indirection copies,
   Toeplitz hash) 41,887 and rxem (the next release's exact-match table) 33,250 with 70
   macros (commit 1e991dc; as one unit, commit fa509fe, 105,610, over the 60,000-cell unit
   limit); cmpl 54,259 (53,134 laid out),
   close to the limit (its burst queue, skid FIFO and combining banks are flops); rxdma
   54,913 (commit 7893fb0); txoff 51,849 (commit 37e5d9f, 55,478 laid out; its record FIFOs
   and the rewritten fields of a segment are in register files and Compact shares one IPv4
   header checksum engine between the outer and inner headers: transmit offload page,
   "Size"); txdma 47,944; stats 42,010 (commit 539e695); rxbuf 26,002; txoff_sav (the source check's
   allowed-set tables, beside txoff in `ebt_nic`) 10,885 (commit b2d9f9d). A detailed route of 50,000 cells peaks
   at 18 to 21 GB (txoff's 20.5 GB), so on the project's 24 GB host the large units are laid
   out one at a time, three to six hours each with the host shared, and a unit of 25,000
   cells takes about 9 GB and two to four hours. Of the 18 units, regs, fm, qm, dfetch,
   txsched, txdma, txoff, txoff_sav, rxparse, rxdma, cmpl, axi and port pass `make pnr`
   with the current constraints on their RTL of this version; rxbuf, stats, rxclass,
   rxclass_hash and rxem are not laid out (rxbuf's run was stopped in its detailed route,
   after its global route, to free memory for the mended units' layouts).
   cmpl's hold
   slack at the fast corner is +0.8 ps (the state pipeline's operation register into the
   state RAM). The stats port counters' carries between their 16-bit segments are not
   reached by any test (the unit test counts about 30,000 port drops, under 2^16). Dual
   stats alone has 10,292 flop bits, the Dual block (`make size SIZE_CFGS=dual`, commit
   651a205) 289,485 flop bits and 1,356 macros. Gate level (`make gates`, Compact): the
   whole-block netlist of commit 4417462 started from X in Icarus passes (all 37 outputs
   known from the first sample after the release, over 200 cycles); the unit netlists of
   axi, regs, port, fm, cmpl and rxparse (4417462 or f55df17, their RTL unchanged since),
   and of qm, dfetch, txsched, txdma, txoff and rxdma (this version; qm, txsched, rxdma and
   dfetch those of their layouts) pass alone from X; tx_basic and rx_basic (seed 1) pass on
   the RTL top level with the netlists of axi, regs, port, fm, txsched, qm and cmpl joined,
   each in a shell generated from its netlist's port list, the other units in RTL, and
   tx_basic and rx_basic with the netlists of dfetch and rxdma (of their layouts of this
   version), txdma and txoff joined. That joined run failed before on an MSI the ordering monitor stopped: the
   dfetch netlist never set the end-of-packet and large-send flags of its cache slots 8 to
   15, whose index was a size cast of a signed sum (negative for those slots); Verilator
   took it as unsigned, the flow's front end and Icarus as the language says and dropped the
   writes. The index is unsigned now and dfetch is laid out again; no other size cast of a
   signed expression is used as an index in the RTL. `make gates GATES_CHECKS=shadow`
   runs a unit's netlist beside its RTL through its Compact unit test and compares every
   output (dfetch, txdma and txoff: no difference); `GATES_SHADOW=1` does the same in the
   top-level test (the four netlists through tx_basic and rx_basic: no difference). The
   Verilator build reads models of the kit's sequential cells generated from its Liberty
   (`dv/gates/gen_seq_models.py`, checked against the kit's models in Icarus before each
   build), since Verilator 5.052 simulates the kit's UDP flop models with a race. The
   top-level test on the whole-block netlist was not run: its Verilator build was stopped
   after 90 minutes in the front end at 5 GB, its memory needed by a layout. dfetch keeps its
   descriptor caches in 448 register-file tiles on Dual; a single-port cache would mainly
   cut the macro count, at the cost of a read-merge-write schedule; not built.
7. Timing (slow corner, before placement, after fanout buffering, units alone): Dual txsched
   meets by +158.9 ps (+271.1 ps as synthesized; `make synth SYN_CFG=dual SYN_UNIT=txsched
   SYN_THREADS=1`, commit 282ca13; 223,553 cells, 20,665 flops; worst path the current
   function register through the deficit update into the deficits, the stop's new
   acknowledgement read +1,205.1 ps); Compact txsched +661.7 ps (+771.4 ps as synthesized,
   an earlier commit). Dual rxdma (`make synth SYN_CFG=dual SYN_UNIT=rxdma SYN_THREADS=1`,
   commit 55c635f; 172,440 cells, 21,716 flops, 59 macros) meets by +364.5 ps (-658.5 ps as
   synthesized, an unbuffered fanout: the W row FIFO's read pointer into the row RAM's
   read-pending flop), its selection's word choice now registered in stage 1; worst path the
   selection's state RAM read into the per-function eligible counts (`elig_cnt`). The
   classifier's three units (commit a37a7af): rxclass +437.3 ps, rxclass_hash +898.3 ps,
   rxem +549.7 ps (implementation page, "Units of Dual-100G Server alone", with their worst
   paths).
   Dual rxbuf (`make synth SYN_CFG=dual SYN_UNIT=rxbuf SYN_THREADS=1`, commit a37a7af, the
   RTL of this version; 201,597 cells, 26,453 flops, 180 macros) meets by only +43.1 ps after
   buffering (-1,705.3 ps as synthesized, an unbuffered fanout: the port 1 staging FIFO head
   into the free list's count), short of the 100 ps margin: every path under 100 ps starts at
   a port writer's replication map (`rep_left`) and runs through its function encoder and
   admission's selects by that function into the fit compares (`a_fit`). Holding the next
   function to decide in a register loaded with the map (same decisions and cycles) gave
   +181.9 ps in a trial run with rxbuf's unit tests passing; that change is not in this
   version (it came after the last CI run). The flow's ABC failure of an earlier rxbuf run
   did not come back in two runs. Dual txoff_sav meets by +1,123.2 ps (a37a7af; 4,473
   cells). Dual
   stats meets by +293.5 ps (commit 539e695; 93,648 cells, 10,317 flops; the drop events'
   queue-range stage +641.9 ps). On this version's RTL (`make synth SYN_CFG=dual SYN_UNIT=<unit>
   SYN_THREADS=1`): cmpl +192.8 ps, rxparse +570.8 ps, port +1,113.6 ps (`port_clk0`
   +1,838.3 ps), txsched +158.9 ps (above), txdma +219.7 ps, txoff +437.9 ps (commit
   d831b08; 157,835 cells; worst path the input stage's keep input into its beat count),
   rxdma +364.5 ps (above), rxclass, rxclass_hash and rxem (above), regs +999.5 ps and fm
   +876.6 ps; the classifier as one unit, which this version no longer has (commit e0556be,
   `SYN_THREADS=2`), was +423.7 ps. qm and dfetch of this version (`make synth SYN_CFG=dual
   SYN_UNIT=<unit>`, 4 and 3 threads, commit 040b8b7) as synthesized only: qm +640.9 ps
   (82,190 cells, 10,946 flops, with its stop-pending bitmaps), dfetch -11,410.8 ps (98,759
   cells; an unbuffered fanout, as on its earlier RTL, whose figure after buffering was
   +250.9 ps); their figures after buffering are not measured. Units whose figures are of
   earlier states: on Dual axi; on Compact the
   units alone are timed by their
   layouts (implementation page, "Layout results"). Dual was not
   synthesized whole. Compact whole (`make synth SYN_CFG=compact`, commit 4417462) meets the
   core clock by +253.7 ps after buffering (530,472 cells; -1,145.0 ps as synthesized, the
   unbuffered fanout of the exact-match engine's state in rxclass; implementation page,
   "Compact, whole block").
8. 64-byte traffic. Receive: perf_rx64 fails, at admission only, with no port FIFO drop:
   with 16 functions of 4 queues and moderation count 32 and timer 8 ticks, Dual refuses
   22,792 of 100,000 frames and delivers 114.90 M of 148.81 M frames/s per port (77.21%);
   Compact (one function of 4 queues) refuses 73,951 and delivers 9.69 M of 37.20 M frames/s
   (26.05%; both `make test`, perf_rx64, as in "Measured results"). Every stage of a
   port's front end takes a 64-byte frame in at most 2 core cycles against the 3.36 of line
   rate on both ports (receive buffer page, "Latency and throughput"), and rx_isolation on
   Dual (a line-rate flood on port 0, the victim's port at full line) shows no port FIFO drop
   on seeds 1 to 5; what holds the rate is behind the front end: an admitted 64-byte frame
   costs one cell RAM write and one read (0.595 + 0.595 of the RAM's cycles at line rate on
   both ports, above its one access per cycle), rxdma takes a frame every two cycles
   (250 M/s), each frame holds a whole 256-byte cell (2,048 in the buffer), and writes come
   first, so the buffer fills and admission refuses the excess (on Compact the 4 writes
   outstanding, known issue 5). Smaller cells for short frames, with admission charging
   64-byte cells, are specified (receive buffer page, section "Short frames in less than a
   cell") and not built: the rxdma channel's row release names one cell per row. Replicated
   64-byte frames with two or more subscribers exceed the admission's rate (two cycles per
   destination). A queue being read takes a list operation every 3 cycles when its enqueues
   and dequeues alternate (enqueues alone are forwarded, one per cycle). The front end's
   grant, pop and forwarding paths are not timed (known issue 7). Transmit: perf_tx64 fails,
   19.49% of 100 Gb/s on Dual and 19.31% of 25 Gb/s on Compact (`make test`, perf_tx64, as in
   "Measured results"): one payload read per packet,
   and the requirements' 64 (8) reads outstanding at the 500-cycle read latency carry about
   29 M (7 M) packets/s per port; line rate would need about 300 (40). Not redesigned.
9. Header windows: txoff inserts an L4 checksum only when the L4 checksum field and the
   minimum L4 header (TCP 20 bytes, UDP 8) lie within the first 256 (Compact 128) bytes of
   the frame, and walks at most four IPv6 extension headers; otherwise a packet asking for it
   is MALFORMED (transmit offload page, "Header window and ring"). Behind two VLAN tags that
   is 168 (40) bytes of IPv6 extension headers before TCP and 184 (56) before UDP, more behind
   fewer tags. rxparse recognises TCP/UDP only when the first 8 L4 bytes are within the first
   192 (Dual) or 160 (Compact) bytes. Behind an IPv6 Routing header with Segments Left above
   zero, txoff takes the pseudo-header's destination from a type 2 header (RFC 6275) or
   Segment List[0] of a type 4 header (RFC 8754); another Routing type there, or a second such
   header, makes a checksum request MALFORMED (a large send's first segment status 5); rxparse
   gives no L4 verdict to such a frame, which is not at its final destination (receive parser
   and transmit offload pages).
10. The ordering monitor checks that a queue vector sends no more MSIs than its queues were
    armed (enables and re-arming completion-ring doorbells before the MSI) and each MSI after
    an answered completion; vectors that function events may use (vector 0 from reset, any
    vector written to FN_EVENT_VEC) are left out, so tests whose queues use vector 0 get no
    arming check (the firing rule, which counts the function events, covers them), and a
    re-arm of an already armed queue counts as an arming.
11. qm: more than 16 queued disables stall Q_CTRL writes; the moderation timer resolution on
    Dual is 2,048 cycles. mod_drain, which predicts a timer fire to within a tick, is listed
    for Compact only: on Dual (`dv/tests/run_test.sh mod_drain 0 1`) its RX measurement saw
    the fire 1,860 cycles after the completion with a 3-tick timer, inside the completion
    engine page's 2 to 12 ticks on Dual but outside the test's 2 to 4 ticks, and it stops
    there; its 24 TX tries before that saw no MSI after drained.
12. cmpl on Compact accepts 0.805 completions per cycle with 2-cycle write responses (4 writes
    outstanding; `make build/unit/cmpl_compact/result`, seeds 1 to 4), and its
    4 combining lines churn with more than two busy queues. A function in reset loses the
    completions still open in its combining lines, and its completions and interrupts between
    the state pipeline and the combining stage are dropped there, also after done (completion
    engine page, "Function-level reset"). A drain closes its queue in the state pipeline; the
    acknowledgements it follows (txoff's job credit, rxdma's retirement) come only after cmpl
    has taken the queue's completions (drain_order). After every reset cmpl clears
    its vector RAM in 1,024 cycles (64 on Compact); a register access to cmpl's page in that
    time waits, and the register port's later answers wait behind it. A queue configuration
    push that arrives while cmpl is still clearing its state RAMs after reset (2 x `num_txq`
    cycles) can be overwritten by the next one (no test pushes that early). Receive rate
    against moderation on Dual (perf_rx's 100,000 frames of 128 bytes at line rate on both
    ports over 64 queues, vectors masked, seed 1; `dv/tests/run_test.sh perf_rx 0 1
    +mod_count=C +mod_timer=T` on commit f55df17; completion engine page, "Bandwidth"): count
    32 and timer 8
    ticks (the test list's run) 0 drops, 0.336 completions a cycle at 1.525 entries a
    completion write; count 4 and no timer 49,772 dropped, 0.161 a cycle at 3.920 entries;
    count 1 and no timer 84,882 dropped, 0.043 a cycle at 1.093 entries; every drop at
    admission, none in the port RX FIFOs. At counts 1 and 4 almost every line leaves with an
    interrupt attached, and a line leaves only while the 8-entry wait FIFO of such interrupts
    has room, each entry held about 205 cycles for its write responses: 0.039 and 0.041
    completion writes a cycle were measured (about 8 / 205), while the write channel carried
    0.128 and 0.367 of its one beat a cycle. The write channel's own bound: a 128-byte frame
    is two payload beats, so line rate leaves 0.96 beats a frame for completions and MSIs,
    which needs at least 1.04 entries a completion write with masked vectors (0.897 beats a
    cycle at count 32) and allows at most 0.25 frames a cycle (74% of the line) with an MSI
    for every frame. The requirements fix no moderation; other counts and timers, unmasked
    vectors at line rate and other seeds are not run.
13. regs: the four open requests are shared by reads and writes. fm: FN_ERR_COUNT is exact
    once waiting MSI write errors are added, which can take up to 4 x functions + 2 cycles;
    event MSIs are coalesced per function (the PF's end-of-reset MSIs coalesce when resets
    end together); a reset of the PF scrubs its own event vector, so its end-of-reset MSI
    goes to vector 0 unless the PF writes FN_EVENT_VEC again.
14. txdma's reorder rings and several state RAMs need a true read and write each cycle; the
    ASAP7 mapping uses the kit's 1R1W register files for them.
15. Planted faults: three txsched faults that no input sequence shows (no grant-time credit
    guard, no count check at grant, and the hold of a granted queue's bit against
    availabilities kept for the first of its two cycles only) are proved equivalent by
    SymbiYosys on the Compact queue search only (`dv/formal/txsched_guard`, in `make
    formal`); Dual is not proved. txdma freeing a context twice in one cycle is caught only
    when its race is met (9 of 10 runs of the txdma unit tests on seeds 1 to 5 of both
    configurations, recorded at commit 73c18f2; the test does not require it), txdma's work count
    without the jobs sent to txoff only on Compact (known issue 3), and the rxdma and txdma
    cases time their stimulus with hierarchical probes into the unit (verification page,
    "Faults the tests did not catch").
16. Not yet tested at top level: seeds beyond the two of CI (`make regress`, seeds 1 to 10,
    was not run on this version). A core reset during a large send (mid-segment, at a
    segment's header beat and at a segment boundary) is tested by core_reset_tso, two core
    resets in one run by core_reset_twice (seeds 1 to 3 on both configurations), and a
    function-level reset during an RSS shadow refresh by flr_rss_refresh. The reset tests
    compare the reset function's RX drops after done with the model's prediction (a frame
    refused after the scrub request counts in the new incarnation): the testbench sees
    neither a frame's admission decision nor the scrub request, so a frame whose decision
    window overlaps the scrub request's bounds is accepted counted or not and settled by the
    count read (3 to 13 such frames a run of flr_rss_refresh on seeds 1 and 2; about 1,000
    cycles of window on Dual in its round without withheld writes).
17. rx_limit_change predicts admission within windows around each decision and trim (about
    twice the specified latencies); frames inside a window are accepted either way and then
    rechecked against the others' outcomes, and up to 40% of frames may stay open; a slower
    block could make its exact predictions wrong. On Compact only 4 MSI responses can be
    withheld at once, so msi_err_count sees back-to-back errors only a few times a run.
18. Coverage (`make coverage`, in CI; on commit 75d06ab, its `.ci/run`'s runs merged by `make
    -o test coverage` with the known failures of this version): the 294 passing unit and
    top-level runs of both configurations merged, the 19 known failures left out by name:
    lines 99.5%, branches 98.9% in total, every unit at or above 95.0% of branches (txsched
    lowest; rxem 100.0%, rxclass 99.5%), 451 points excluded with their reasons, the points never hit listed by the run
    in build/cov/missed.txt, every test-plan cover bin hit (Dual-only bins on Dual runs) but
    those of the tunnel covergroups (cg_tun_*), which are excluded from the cover-bin check
    (dv/cov_exclusions.txt) while their tests are known failures (known issue 26).
19. The bitmap search (`ebt_bitmap_rr`) is not strictly round robin: formally, a requester that
    stays set is granted before N + Ways other grants, not N (a requester set in the cycle of
    the look-ahead summary search can see its word skipped once).
20. CI time on two cores is not shown to be under the two-hour limit. On the shared host (the
    other six cores running other builds, memory full, swap in use) the two-core `.ci/run`
    recorded at commit c5cbef5, in a fresh clone with an empty HOME, took 7,268 s for its make
    step (about 67 minutes in the top-level part, 30 in the unit tests, 21 in the mutants),
    and the two-core runs recorded at commits 5e425d5 and 9105348 gave no verdict (one
    stopped by a full disk after 116 minutes, one stopped at 120 minutes with its top-level
    part ended after 76 and none of its 47 unit-test builds finished; verification page,
    "Continuous integration"); no run was made on a host whose two cores are the run's own. On
    8 cores the `.ci/run` of commit 36c5e2d passed in 2,884 s for its make step (290 passed,
    0 failed, 11 known failures; coverage, 18 proofs and the mutants passing). The `.ci/run`
    of commit 75d06ab took 3,700 s for its make step on 8 cores shared with a gate-level
    build and a synthesis: lint, elab, 18 proofs and the mutants passed; `make test` gave 294
    passed and 4 failed, the four runs of tso_stop_race (then listed as known failures; they
    pass since the ordering monitor's mend of known issue 27), so its coverage ran after it,
    as in 18. The `.ci/run` of commit f511576 (fresh clone, HOME empty, 8 cores shared with a
    layout's detailed route and gate-level builds) passed: 4,547 s for its make step; lint,
    elab, 18 proofs and the mutants (26 killed, 2 equivalent, 2 waived, 0 survived); `make
    test` 316 passed, 0 failed, 11 known failures; coverage lines 99.5%, branches 99.0%, 509
    points excluded by the unchanged exclusion list, every cover bin hit but the tunnel
    covergroups' bins excluded for the tunnel tests' known failures (known issue 26). `make regress` (seeds 1 to 10) was not run.
21. Frames without a destination (filter miss with RX_MISS = 0) are counted per port in
    STATS_PORT_NODEST, for no function; a single destination whose RSS entry and RX_DEFQ are
    both outside its queue range (a misconfiguration) is counted there too, not for the
    function (rx_qrange checks it against the model). The driver's RSS call has no hash-type
    enables to set: the register map has
    only RSS_CTRL.enable. The filter has no duplicate status: an add of a key present updates
    it in place (the driver returns done with the same slot).
22. Port resets: two resets of one port's link closer together than the return of the
    previous release (about three cycles of each clock) are outside the port's reset
    ordering (port page, "Resets"). On RX, frames that start while the port side is still in
    reset are dropped whole.
23. Mutation testing (`make mutants`, in CI; verification page, "Mutation testing"): in the
    `.ci/run` of commit 75d06ab 26 of the 30 planted faults are killed, M06 and M19 proved
    equivalent by eqy, M01 and M04 waived, the most allowed (M01: the scheduler's refill
    walk started by reset, visible only if a rate and burst are written within NumFunc + 2
    cycles of reset; M04: a default of txoff's job record that is rewritten before use,
    equivalent but not provable with eqy's paired state). M07 and M15 plant their fault on
    the line that holds the logic of their drawn line, which the RTL does not have; M09's
    drawn fault names txdma's stop bits, which the RTL does not have (an error stop keeps a
    queue's work running), so M09 ties the looked-up hold bit to zero.
24. Next release: the exact-match five-tuple table is in the classifier's pipeline on both
    configurations, with its registers (EM_*), the completion mark and flag 12, the
    function-level reset walk and the driver calls. It is tested at the unit level (`make
    build/unit/rxclass/result`, `rxclass_compact`, `rxclass_em`, `rxclass_em_compact`) and at
    the top level by em_regs (commands, statuses, quota, SLVERR from another page, a
    function-level reset through the function manager, no frames) and em_steer (with
    traffic, against the reference model's table; `dv/tests/run_test.sh em_steer CFG SEED`,
    seeds 1 and 2 pass on both configurations: Dual 4,213 and 3,024 frames under 94 and 66
    commands, Compact 350 and 314 frames under 40). Frames fall in a command's window rarely
    on Dual (about one in 40 commands; em_steer goes on until two have, at most 400
    commands). Not tested at the top level: a function-level reset with entries under
    traffic (em_regs resets without frames; the unit test has it), IPv6 fragments, an
    out-of-range RX_DEFQ behind a queue entry, the walk meeting a command; a frame inside a
    command's window has its queue and bytes checked, not its completion fields. The table
    is the unit rxem: it takes its lookups from rxclass's registers and answers from its
    own, so an exact-match register access takes three cycles more than within rxclass
    (classifier page, "Units"). Compact rxem is 33,250 cells (commit 1e991dc, +738.7 ps after
    buffering); not synthesized on Dual, where the table costs 2,267,136 bits of entry RAM
    (a copy per port and the engine's, for one lookup per cycle per port) plus 263,168 of
    counters; p3
    holds the 325-bit bucket hash before the entry RAM address and eight 325-bit CAM
    compares. A drop action is counted as a port no-destination drop, not for the function
    (the statistics page has no cause for it). While a command waits in the engine behind a
    function-level reset walk (up to about 2,100 cycles on Dual), another EM_CMD write waits
    on the register bus and holds it. The tunnel completion layout has no place for the hit
    flag. The engine's own valid-bit sample a cycle late is equivalent by construction
    (nothing writes the valid bits between its read and decision cycles), not proved with
    eqy. RSS keys and tables take 512,000 bits of RAM on Dual with the shadow copies. VXLAN
    and GENEVE offload: see 26 (its planned registers are not in the register map).
25. A large send's grant to its first payload AR takes 30 cycles against the 12-cycle budget
    of the transmit DMA reader page ("Latency and throughput") when the job intake takes a
    1518-byte frame of port 1 one cycle before the send: the ports share the read pipeline
    and its read pacing (`pace_owed` in `ebt_txdma_rd`), so the send's one-beat header read
    waits behind the frame's reads (7 and 16 beats). The unit test txdma_perf_s2 (txdma_perf
    on seed 2, `make build/unit/txdma_perf_s2/result`) fails on it; run with `+seed=1` to
    `+seed=10`, the txdma_perf binary measures 30 cycles on seeds 2, 4, 7, 8 and 9 and 10 on
    the others; the suite's txdma_perf (seed 1) passes. The top-level large-send target holds
    (perf_tso).
26. VXLAN and GENEVE transmit offload is built for packets only. Not built: the larger
    tunnel header window (Dual 512, Compact 256 bytes): txoff uses the plain window (Dual
    256, Compact 128), so a tunneled packet whose headers reach past it (on Compact an inner
    IPv6 header with TCP, 144 bytes, or more than a few bytes of GENEVE options or IPv4
    options) is MALFORMED when it asks for a checksum; segmentation of tunneled large sends
    (refused with status 5, nothing sent); the receive side (parser, classifier, completion
    layout, TUN_PORT registers). The top-level tests fail on these parts only
    (`dv/tests/run_test.sh T CFG 1`): Compact tun_tx_csum, 37 of its 99 packets (exactly
    those whose headers, as sent, pass 128 bytes) complete MALFORMED where the model says OK,
    the first tun_vxlan_ov4_iv4_tcp_t01_g0_p900_r0111_v1_badoil (inner TCP header at bytes
    132 to 151); Compact tun_malformed, 17 of its 30 sent packets for the same reason (every
    dropped case completes with the corpus' status); Dual tun_tx_csum, 12 of its 111 packets
    (exactly those whose headers pass 256 bytes, all with 112 to 252 bytes of GENEVE options),
    the first tun_geneve_ov4_iv6_udp_t11_g252_p64_r1101_v0_badoil (inner UDP header at bytes
    364 to 371); tun_tso on both configurations, its first send (the 64 KB VXLAN send)
    refused with status 5. With the packets past the window left out of the corpus
    (`+tun_corpus=`), Compact tun_tx_csum (62 packets) and tun_malformed (30 dropped, 30 sent)
    pass, scapy recheck included; Dual tun_tx_csum passes without its 12 (99 packets), and
    Dual tun_malformed passes. The throughput and large-send targets with tunneled traffic are
    not measured. The parse chain's three tunnel stages add three cycles to every frame's
    last beat in to frame valid at the port (transmit offload page, "Latency"). Size with
    the tunnel stages for packets: on commit a86619e (this version's txoff but for its input
    stage's error-stop rule; `nice -n 10 make synth SYN_CFG=<compact|dual> SYN_UNIT=txoff
    SYN_THREADS=2`; implementation page, "Units of Single-25G Compact alone" and "Units of
    Dual-100G Server alone") Compact txoff 51,720 cells as synthesized, 7,665 flops, 31
    macros, +696.7 ps and +637.1 ps after buffering, under the 60,000-cell unit limit
    (known issue 6), and Dual 157,601 cells, 24,103 flops, 30 macros, +442.5 ps and +397.3 ps
    after buffering; on commit 1ad07c8 (per-frame records in register-file RAMs, without
    a86619e's size cut) Compact 58,238 cells (+745.7 ps, 65,496 cells and +681.1 ps after buffering;
    9,259 flops, 32 macros, 12,778 um2) and Dual 167,011 cells (27,745 flops, 31 macros,
    48,371 um2, +410.8 ps, +312.5 ps and 185,887 cells after buffering). The larger window's
    cells were not estimated. Compact txoff, laid out on commit 37e5d9f (implementation page, "Layout results"), passes.
27. Checks with gaps: the gate-level build has neither the function-event tap nor the
    completion-ring doorbell tap (the whole-block netlist is flat), so there the ordering
    monitor's firing rule leaves out the vectors that function events may use and takes
    every CQDB with the arm bit as possibly reaching the completion engine after a firing,
    each firing still needing its own count or timer of answered completions (on the RTL a
    CQDB counts as an arming only when it reaches the engine after a firing; top-level
    verification page, "Ordering monitor"). A TX completion has no placement bound seen from
    the AXI port, so for a TX queue the rule counts every CQDB with the arm bit after the
    previous arming. At the test list's default lag tx_disable_caught flushes every packet
    (no completion or MSI of the queue is written before drained); its lines with
    +disable_lag=450 (Dual) and +disable_lag=600 (Compact) send most of them. tso_stop_mid
    accepts either outcome for a packet whose descriptor request falls within 8 cycles after
    a stop (sent with its completion, or neither); tso_stop_race makes that case happen and
    requires the one outcome the descriptor fetcher page fixes. An enable of a queue whose
    last Q_STATUS read showed the error state starts a new interrupt chain in the monitor
    (the completion ring restarts at index 0); an enable written from the error state
    without such a read is still taken as an arming of the old chain, whose completion
    indices then do not match the new ring's.
    rx_qrange tests the queue-range check (an indirection entry outside the function's
    queues falls back to RX_DEFQ with its hash reported; an RX_DEFQ outside them makes a
    single destination a port no-destination drop; a replica whose RX_DEFQ is outside its
    function's range is that function's RX drop), but not an exact-match mark action on an
    out-of-range indirection entry, nor a function in reset whose RX_DEFQ is outside its
    range.
28. A large send that ends early (its first segment refused by txoff's header or source
    check, or a payload read error in a segment before its last) ends with an end-of-send
    job that reads nothing; the statistics unit counts that job as one TX packet of 0 bytes
    (transmit DMA reader page, "Large sends"). A failed send's status is kept in three
    places (txdma's context and drain, txoff's finalize stage), matched by job number and by
    the order of meta and report. An error stop ends new work only, so a large send in
    flight at a stop of its queue runs to its end with its completion; but a packet or probe
    granted just before a stop raised by another unit's report (a completion-write error,
    say), whose descriptor request reaches dfetch after the stop, gets dfetch's stale answer
    and is flushed without a completion, as at a disable (inter-unit interfaces page,
    `QOP_STOP`). tso_stop_race sweeps a completion-write error's stop over such requests and
    requires each to be sent with its completion or flushed with neither (it passes on both
    configurations, seeds 1 and 2, in `make test`). A descriptor-read error cannot cause
    this: dfetch holds its report until txdma has asked for every whole packet before the
    failing index, and qm shows any error only once the stop's drain has ended (every job of
    the queue back, its completions written and their interrupts fired), so an enable or a
    disable written on seeing it finds none of that work in flight (desc_err_enable,
    rx_desc_err_enable).
29. Found this version and not mended or not verified:
    - mod_drain fails on Dual (it is in the test list on Compact only): in its measuring try
      the RX queue's timer MSI comes 1,860 cycles after the completion with 3 ticks of 256
      set (the test allows 3 ticks plus 100 cycles); the same on commit f0b05d7, before this
      version's changes (`dv/tests/run_test.sh mod_drain 0 1`); whether the block's timer or
      the test's completion time is wrong on Dual is not triaged.
    - qm's drain engine matches an acknowledgement by queue, not by epoch: an
      acknowledgement of a drain that a function-level reset abandoned, arriving very late,
      could count for a later disable or stop of the same queue (queue manager page); no test
      reaches it.
    - A receive frame selected before a stop raised by another unit's report (a payload-write
      or completion-write error), whose descriptor request reaches dfetch only after the
      stop, keeps its epoch in rxdma and is written to the buffer that dfetch's answer for
      the stopped queue names; whether that answer can name a buffer the driver no longer
      owns is not checked by any test.
    - The dfetch unit test (`make test` runs seed 1) fails on the RTL on Compact seeds 2
      ("qerr on 9 at 46, expected 62", which looks like the testbench injecting a read error
      before the failing index is produced) and 7 ("no rest request after a last RX
      availability"); neither is triaged.
    - The ordering monitor's count rule counts function-event MSIs on a vector that a queue
      shares (vector 0 is the default event vector), so a queue error's event on such a
      vector can be reported as an ordering failure instead of the error itself.
    - An error stop and a disable share qm's drain engine, one at a time: an error shows only
      after any drain ahead of it, and a disable waits behind a stop's drain (up to a large
      send's remaining segments on TX).
