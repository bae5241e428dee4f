Register map
============

The AXI4-Lite subordinate has one 4 KB page per function: page ``f`` at ``f * 0x1000``. A page
above the configured function count answers DECERR. Offsets 0x000-0x7FF are the function
region; 0x800-0xFFF is the PF-reserved region, which answers SLVERR on every page but page 0.
In the PF region, registers marked *(FSEL)* act on the function selected by FSEL. All
registers are 32 bits; byte strobes other than 0xF on a write are treated as 0xF except where
noted. Unlisted offsets read zero and ignore writes. Access: RW, RO (read-only), WO (write-only,
reads zero), W1C (write one to clear), W1S (write one to act).

This page is the specification; the machine-readable register map, the RTL constants
(``ebt_regmap_pkg``) and the C header (``sw/ebt_regs.h``) follow it.

Targets
-------

========= ================================================ ==========
target    offsets                                          unit
========= ================================================ ==========
qm        0x000-0x03F                                      qm
fm        0x040-0x0FF, 0x840-0x87F, 0x980-0x9FF            fm
cmpl      0x100-0x1FF                                      cmpl
rxclass   0x200-0x3FF, 0x900-0x93F                         rxclass
stats     0x400-0x7FF                                      stats
txsched   0x880-0x89F port 0, 0x8A0-0x8BF port 1           txsched
txoff     0x8C0-0x8FF                                      txoff (every port)
rxbuf     0x940-0x97F                                      rxbuf
regs      0x800-0x83F                                      regs
========= ================================================ ==========

A write to the txoff range goes to every txoff instance; a read is answered by port 0's.

Function region
---------------

====== =============== ====== ==============================================================
offset name            access fields
====== =============== ====== ==============================================================
0x000  TXDB            WO     [25:16] queue, [15:0] producer index
0x004  RXDB            WO     [25:16] queue, [15:0] producer index
0x008  CQDB            WO     [31] arm, [30] rx, [25:16] queue, [15:0] consumer index
0x00C  DB_DROPPED      RO     [31:0] doorbells and queue accesses ignored (foreign queue)
0x010  QSEL            RW     [16] rx, [9:0] function-relative queue of the window below
0x014  Q_RING_LO       RW     [31:6] descriptor ring base [31:6]
0x018  Q_RING_HI       RW     [31:0] descriptor ring base [63:32]
0x01C  Q_RING_SIZE     RW     [3:0] log2 entries (4..15)
0x020  Q_CQ_LO         RW     [31:6] completion ring base [31:6]
0x024  Q_CQ_HI         RW     [31:0] completion ring base [63:32]
0x028  Q_CQ_SIZE       RW     [3:0] log2 entries (4..15)
0x02C  Q_IRQ           RW     [31:16] moderation timer (ticks), [15:8] moderation count,
                              [3:0] vector
0x030  Q_OPT           RW     [19:16] RX buffer size log2 (8..14), [0] TX port
0x034  Q_CTRL          RW     [0] enable (write 1: enable; write 0: disable with drain)
0x038  Q_STATUS        RO     [31:16] error index, [15:12] error cause, [2] error,
                              [1] drained, [0] enabled
0x03C  Q_PROD          RO     [15:0] producer index last written
0x040  FN_STATUS       RO     [3] mailbox in valid, [2] error, [1] FLR done, [0] FLR busy
0x044  FN_CTRL         W1S    [0] request function-level reset of this function
0x048  FN_EVENT_VEC    RW     [3:0] MSI vector for function events
0x04C  FN_ERR_CAUSE    W1C    [15:0] one bit per queue error cause (bit = ebt_qerr_cause_e)
0x050  FN_ERR_COUNT    RO     [31:0] queue errors of the function
0x054  FN_TXQ_INFO     RO     [10:0] TX queues owned
0x058  FN_RXQ_INFO     RO     [10:0] RX queues owned
0x05C  MBOX_CTRL       RW     [0] W1S send outgoing, [1] RO outgoing busy, [8] RO incoming
                              valid, [9] W1S acknowledge incoming
0x080  MBOX_OUT[0..15] RW     outgoing mailbox to the PF, 16 words
0x0C0  MBOX_IN[0..15]  RO     incoming mailbox from the PF, 16 words
0x100  MSI_ADDR_LO[v]  RW     at 0x100 + 16 v: [31:2] address [31:2]
0x104  MSI_ADDR_HI[v]  RW     [31:0] address [63:32]
0x108  MSI_DATA[v]     RW     [31:0] message data
0x10C  MSI_CTRL[v]     RW     [1] RO pending, [0] mask (reset 1)
0x200  RSS_KEY[0..9]   RW     key bytes 4i..4i+3, byte 4i in [31:24]
0x230  RSS_CTRL        RW     [0] enable RSS (else every unicast hit goes to the default queue)
0x300  RSS_IND[0..63]  RW     entries 2w ([9:0]) and 2w+1 ([25:16]): function-relative queue;
                              Compact has 16 entries (words 0..7)
0x400  stats           RO     counters (specified with the statistics unit)
====== =============== ====== ==============================================================

PF-reserved region (page 0 only)
--------------------------------

====== =============== ====== ==============================================================
offset name            access fields
====== =============== ====== ==============================================================
0x800  FSEL            RW     [5:0] function acted on by the *(FSEL)* registers
0x804  NUM_FUNC        RO     [7:0] functions, [15:8] ports, [31:16] queues per direction
0x840  FN_TXQ          RW     *(FSEL)* [26:16] TX queue count, [9:0] first absolute TX queue
0x844  FN_RXQ          RW     *(FSEL)* [26:16] RX queue count, [9:0] first absolute RX queue
0x848  FN_STREAM       RW     *(FSEL)* [15:0] stream ID
0x84C  FN_CFG          RW     *(FSEL)* [1] discard errored RX frames, [0] enable
0x850  FN_FLR          RW     *(FSEL)* [0] W1S request function-level reset, [1] RO done
0x880  TXS_RATE        RW     *(FSEL)* port 0: [31] unlimited (reset 1), [23:0] bytes added
                              to the bucket per refill period
0x884  TXS_BURST       RW     *(FSEL)* port 0: [23:0] bucket depth in bytes
0x888  TXS_WEIGHT      RW     *(FSEL)* port 0: [15:0] DWRR quantum in bytes (reset 2048)
0x890  TXS_PERIOD      RW     port 0: [15:0] refill period in core cycles (reset 1024)
0x8A0  TXS_*           RW     port 1: as 0x880-0x89F
0x8C0  SAV_CTRL        RW     *(FSEL)* [0] check source MAC and VLAN on transmit
0x8C4  SAV_MAC_LO[i]   RW     *(FSEL)* at 0x8C4 + 8 i, i < 4: allowed source MAC [31:0]
0x8C8  SAV_MAC_HI[i]   RW     *(FSEL)* [31] valid, [15:0] MAC [47:32]
0x8E4  SAV_VLAN        RW     *(FSEL)* [31] untagged allowed, [11:0] allowed VLAN ID
0x900  RX_DEFQ         RW     *(FSEL)* [9:0] default RX queue, function-relative
0x904  RX_MISS         RW     [0] filter miss: 1 PF default queue, 0 drop (reset 1)
0x910  FILT_MAC_LO     RW     [31:0] MAC [31:0] of the filter command
0x914  FILT_MAC_HI     RW     [28] match the VLAN, [27:16] VLAN ID, [15:0] MAC [47:32]
0x918  FILT_MAP_LO     RW     [31:0] functions 0..31 of the entry
0x91C  FILT_MAP_HI     RW     [31:0] functions 32..63 of the entry
0x920  FILT_CMD        RW     write: [0] add, [1] delete; read: [31] busy, [17:16] status
                              (0 done, 1 full, 2 not found), [11:0] slot (CAM slots above the
                              hashed entries)
0x924  FILT_MISSES     RO     [31:0] frames that missed the filter
0x940  RXB_QUOTA       RW     *(FSEL)* [15:0] guaranteed cells
0x944  RXB_POOL        RW     *(FSEL)* [15:0] common-pool limit in cells
0x948  RXB_POOL_SIZE   RW     [15:0] cells in the common pool
0x94C  RXB_FREE        RO     [15:0] free cells
0x980  MBOX_PF_*       RW     *(FSEL)* PF side of the function's mailboxes
====== =============== ====== ==============================================================
