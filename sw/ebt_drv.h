/* ebt_drv.h: a small C99 driver for Ebbtide-NIC over the generated register header.
 *
 * Every register and host-memory access goes through an access layer (ebt_io_t): on
 * hardware its callbacks map the register window and the DMA memory; in the testbench they
 * are served by the simulation. The driver keeps no global state: a device handle
 * (ebt_dev_t) and one handle per queue (ebt_queue_t) hold everything.
 *
 * Waiting (queue enable, drain, mailbox busy, function-level reset) is done by polling a
 * register a bounded number of times; every call returns EBT_OK or a negative EBT_E_* code.
 * Ring and buffer memory is allocated by the caller and given as device (IOVA) addresses.
 */
#ifndef EBT_DRV_H
#define EBT_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "ebt_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define EBT_OK 0
#define EBT_E_TIMEOUT (-1) /* a polled register never reached the expected state */
#define EBT_E_RESP (-2)    /* a register access was answered SLVERR or DECERR */
#define EBT_E_ARG (-3)     /* an argument is out of range */
#define EBT_E_BUSY (-4)    /* mailbox still holds an unread message */
#define EBT_E_EMPTY (-5)   /* nothing to receive */
#define EBT_E_QERR (-6)    /* the queue reports an error (see ebt_q_status) */
#define EBT_E_FULL (-7)    /* filter add: no free way in the set and no free CAM slot */
#define EBT_E_NOENT (-8)   /* filter delete: no entry with that key */
#define EBT_E_DUP (-9)     /* exact-match add: the key is present */
#define EBT_E_NOTOWN (-10) /* exact-match: slot of another function, or owner in reset */

#define EBT_NUM_VEC 16u
#define EBT_MBOX_WORDS 16u
#define EBT_POLL_LIMIT 2000u
#define EBT_RSS_KEY_BYTES 40u
#define EBT_RSS_TABLE_MAX 128u /* indirection entries (Dual 128, Compact 16) */
#define EBT_SAV_MACS 4u
#define EBT_SAV_VLANS 4u

/* Access layer. Register addresses are AXI4-Lite byte addresses (page included); the
 * register callbacks return 0 for OKAY, else the AXI response code. Memory addresses are
 * device addresses as the block's DMA sees them. */
typedef struct ebt_io {
  void *ctx;
  int (*reg_rd)(void *ctx, uint32_t addr, uint32_t *data);
  int (*reg_wr)(void *ctx, uint32_t addr, uint32_t data);
  void (*mem_wr)(void *ctx, uint64_t addr, const uint8_t *src, size_t n);
  void (*mem_rd)(void *ctx, uint64_t addr, uint8_t *dst, size_t n);
} ebt_io_t;

typedef struct ebt_dev {
  ebt_io_t io;
  unsigned num_func;   /* from NUM_FUNC */
  unsigned num_ports;  /* from NUM_FUNC */
  unsigned num_queues; /* per direction, from NUM_FUNC */
} ebt_dev_t;

/* One TX or RX queue of a function, as the driver set it up. */
typedef struct ebt_queue {
  ebt_dev_t *dev;
  unsigned func;      /* owning function (its page) */
  unsigned rel;       /* function-relative queue number */
  unsigned rx;        /* 1 RX queue, 0 TX queue */
  uint64_t ring;      /* descriptor ring, 64-byte aligned */
  unsigned ring_log2; /* 4..15 */
  uint64_t cq;        /* completion ring, 64-byte aligned */
  unsigned cq_log2;   /* 4..15 */
  unsigned vector;    /* MSI vector of the queue */
  unsigned mod_count; /* interrupt moderation: completions (0 means 1) */
  unsigned mod_timer; /* interrupt moderation: ticks of 256 core cycles (0: none) */
  unsigned port;      /* TX: Ethernet port */
  unsigned buf_log2;  /* RX: buffer size log2, 8..14 */
  uint16_t prod;      /* producer index of the descriptor ring */
  uint16_t cq_cons;   /* consumer index of the completion ring */
  uint16_t desc_free; /* descriptors known consumed (TX: from completions) */
} ebt_queue_t;

/* One TX buffer and, for the first buffer of a packet, the offload request. */
typedef struct ebt_tx_buf {
  uint64_t addr;
  uint16_t len;
} ebt_tx_buf_t;

typedef struct ebt_tx_offload {
  unsigned ip_csum;  /* insert the IPv4 header checksum */
  unsigned l4_csum;  /* insert the TCP or UDP checksum */
  unsigned tso;      /* segment at mss */
  unsigned vlan_ins; /* insert vlan_tci */
  uint8_t hdr_len;   /* TSO header length */
  uint16_t mss;      /* TSO payload bytes per segment */
  uint16_t vlan_tci;
} ebt_tx_offload_t;

/* Device */
int ebt_init(ebt_dev_t *dev, const ebt_io_t *io);
int ebt_reg_rd(ebt_dev_t *dev, unsigned func, uint32_t off, uint32_t *data);
int ebt_reg_wr(ebt_dev_t *dev, unsigned func, uint32_t off, uint32_t data);

/* Physical function: resources of function f, then enable. */
int ebt_fn_setup(ebt_dev_t *dev, unsigned f, unsigned txq_base, unsigned txq_count,
                 unsigned rxq_base, unsigned rxq_count, uint16_t stream_id, unsigned rx_discard);

/* Interrupts: vector v of function f; mask 0 enables it. */
int ebt_msi_setup(ebt_dev_t *dev, unsigned f, unsigned v, uint64_t addr, uint32_t data,
                  unsigned mask);
int ebt_msi_mask(ebt_dev_t *dev, unsigned f, unsigned v, unsigned mask);
int ebt_event_vec(ebt_dev_t *dev, unsigned f, unsigned v);

/* Queues: the caller fills func, rel, rx, ring, ring_log2, cq, cq_log2, vector, mod_count,
 * mod_timer and port or buf_log2; ebt_q_setup programs and enables the queue and waits for
 * Q_STATUS.enabled. ebt_q_disable disables it and waits for Q_STATUS.drained. */
int ebt_q_setup(ebt_dev_t *dev, ebt_queue_t *q);
int ebt_q_disable(ebt_queue_t *q);
int ebt_q_status(ebt_queue_t *q, uint32_t *status);

/* Transmit: writes the packet's descriptors (1 to 16 buffers); ebt_tx_doorbell exposes
 * every descriptor written so far. off (may be NULL) goes in the first descriptor: IPv4
 * header checksum, TCP/UDP checksum, VLAN insertion of vlan_tci, TSO at mss with hdr_len
 * header bytes (both nonzero with tso). Arguments are checked before any descriptor is
 * written, so a refused packet leaves the ring as it was. */
int ebt_tx_post(ebt_queue_t *q, const ebt_tx_buf_t *bufs, unsigned n,
                const ebt_tx_offload_t *off);
int ebt_tx_doorbell(ebt_queue_t *q);

/* Receive: posts n buffers (64-byte aligned, the queue's buffer size each). */
int ebt_rx_post(ebt_queue_t *q, const uint64_t *bufs, unsigned n);
int ebt_rx_doorbell(ebt_queue_t *q);

/* Completions: takes the entry at the consumer index if its phase says it is new (returns
 * 1 and the 16 bytes), else returns 0. ebt_cq_doorbell reports the consumer index and, with
 * arm, re-arms the queue's interrupt. A TX completion frees its descriptors. */
int ebt_cq_poll(ebt_queue_t *q, uint8_t entry[16]);
int ebt_cq_doorbell(ebt_queue_t *q, unsigned arm);

/* Mailboxes: from_pf selects the PF side (PF page, FSEL = f) or the function's own page.
 * Send waits while the previous message is unread; receive returns EBT_E_EMPTY when no
 * message is waiting, else reads the 16 words and acknowledges. */
int ebt_mbox_send(ebt_dev_t *dev, unsigned f, unsigned from_pf, const uint32_t *words);
int ebt_mbox_recv(ebt_dev_t *dev, unsigned f, unsigned at_pf, uint32_t *words);

/* Function-level reset of f, requested by the PF (by_pf) or by f on its own page; waits for
 * the done bit. */
int ebt_flr(ebt_dev_t *dev, unsigned f, unsigned by_pf);

/* Receive-side scaling of function f, on its own page. The 40 key bytes and the n table
 * entries (function-relative queues; n even, the configuration's table size) are written
 * into the shadow copy (RSS_KEY, RSS_IND), then RSS_COMMIT switches every later frame to
 * them in one cycle, then RSS_CTRL.enable is set to enable (with enable 0 it is cleared
 * first). While RSS stays enabled, every frame uses the old key and table or the new ones,
 * never a mix. The register map has no per-type hash enables: TCP and UDP frames that are
 * not fragments are hashed with their ports, other IPv4 and IPv6 frames over their
 * addresses. */
int ebt_rss_set(ebt_dev_t *dev, unsigned f, const uint8_t key[EBT_RSS_KEY_BYTES],
                const uint16_t *table, unsigned n, unsigned enable);
int ebt_rss_enable(ebt_dev_t *dev, unsigned f, unsigned enable);

/* Receive classification set by the PF: the default queue of function f (function-relative),
 * the filter miss policy (to_pf 1: the PF's default queue, 0: drop), and filter entries by
 * the command interface. mac is the 48-bit address as a number (first byte in [47:40]);
 * with match_vlan the entry matches only frames whose outer tag carries vid. Add of a key
 * already present updates its function map in place (the block reports no duplicate). The
 * call waits for the command to finish and returns EBT_OK with the entry's slot, EBT_E_FULL
 * or EBT_E_NOENT; slot may be NULL. */
int ebt_rx_defq(ebt_dev_t *dev, unsigned f, unsigned rel);
int ebt_rx_miss(ebt_dev_t *dev, unsigned to_pf);
int ebt_filt_add(ebt_dev_t *dev, uint64_t mac, unsigned match_vlan, unsigned vid,
                 uint64_t func_map, unsigned *slot);
int ebt_filt_del(ebt_dev_t *dev, uint64_t mac, unsigned match_vlan, unsigned vid,
                 unsigned *slot);

/* Exact-match five-tuple steering (classifier page, "Exact-match five-tuple table"). Calls
 * are made on the page of function page (its own operand registers and EM_CMD); on the PF's
 * page (page 0) owner names the function whose entry is meant, on any other page owner is
 * ignored (the page's function owns the entry). Each call writes the operands, starts the
 * command and polls EM_CMD until busy is low. Returns EBT_OK (with the slot), EBT_E_FULL
 * (no room or the owner's quota reached), EBT_E_DUP (add of a key present; slot of that
 * entry), EBT_E_NOENT (not found; counter read of an empty slot) or EBT_E_NOTOWN. */
#define EBT_EM_QUEUE 0u      /* action: steer to queue */
#define EBT_EM_DROP 1u       /* action: drop */
#define EBT_EM_MARK 2u       /* action: mark the completion (hash_type 7) */
#define EBT_EM_QUEUE_MARK 3u /* action: both */

typedef struct ebt_em_key {
  unsigned l3_type;   /* 1 IPv4, 2 IPv6 */
  unsigned l4_type;   /* 1 TCP, 2 UDP, 0 other or a fragment (ports then zero) */
  uint32_t src_ip[4]; /* address bits [32i+31:32i]; IPv4 in [0], the rest zero */
  uint32_t dst_ip[4];
  uint16_t src_port;
  uint16_t dst_port;
} ebt_em_key_t;

typedef struct ebt_em_act {
  unsigned type;  /* EBT_EM_* */
  unsigned queue; /* function-relative RX queue */
  uint32_t mark;
} ebt_em_act_t;

int ebt_em_add(ebt_dev_t *dev, unsigned page, unsigned owner, const ebt_em_key_t *k,
               const ebt_em_act_t *a, unsigned *slot);
int ebt_em_del(ebt_dev_t *dev, unsigned page, unsigned owner, const ebt_em_key_t *k,
               unsigned *slot);
int ebt_em_query(ebt_dev_t *dev, unsigned page, unsigned owner, const ebt_em_key_t *k,
                 ebt_em_act_t *a, unsigned *slot);
/* Hits of a slot since its entry was added (wrapping at 2^32). */
int ebt_em_count(ebt_dev_t *dev, unsigned page, unsigned slot, uint32_t *count);
/* PF: the most entries function f may hold, and the entries it holds. */
int ebt_em_quota(ebt_dev_t *dev, unsigned f, unsigned quota);
int ebt_em_used(ebt_dev_t *dev, unsigned f, unsigned *used);

/* Transmit scheduler of function f on port p: with unlimited the token bucket is off, else
 * rate bytes are added per refill period, up to burst bytes (both below 2^24); weight is the
 * DWRR quantum in bytes (below 2^16). The refill period (1 to 65535 cycles; the block
 * stretches one shorter than the function count to it) is per port. */
int ebt_txs_set(ebt_dev_t *dev, unsigned f, unsigned p, unsigned unlimited, uint32_t rate,
                uint32_t burst, uint32_t weight);
int ebt_txs_period(ebt_dev_t *dev, unsigned p, uint32_t cycles);

/* Shared receive buffer, in cells: the common pool's size; function f's guaranteed quota
 * and common-pool limit; the use of f (cells charged to its quota and to the pool), and the
 * free cells and the pool's use by all functions. Limits are 16 bits. */
int ebt_rxb_pool_size(ebt_dev_t *dev, uint32_t cells);
int ebt_rxb_set(ebt_dev_t *dev, unsigned f, uint32_t quota, uint32_t pool);
int ebt_rxb_use(ebt_dev_t *dev, unsigned f, uint32_t *quota_used, uint32_t *pool_used);
int ebt_rxb_totals(ebt_dev_t *dev, uint32_t *free_cells, uint32_t *pool_used_all);

/* Source address check of function f's transmitted frames: up to four allowed source MACs
 * and four allowed VLAN IDs; entries past n_mac and n_vlan are invalidated. An entry being
 * rewritten is invalidated first, so while the call runs a frame is allowed only a source
 * the old or the new setting allows. SAV_CTRL (check, untagged allowed) is written last
 * when the check is on, first when it is turned off. */
typedef struct ebt_sav {
  unsigned check;       /* check the source MAC and VLAN */
  unsigned untagged_ok; /* frames without a VLAN tag are allowed */
  unsigned n_mac;
  uint64_t mac[EBT_SAV_MACS];
  unsigned n_vlan;
  uint16_t vlan[EBT_SAV_VLANS];
} ebt_sav_t;

int ebt_sav_set(ebt_dev_t *dev, unsigned f, const ebt_sav_t *s);

/* Counters: a 64-bit counter read low word first (the low read latches the high word). */
int ebt_stats_rd64(ebt_dev_t *dev, unsigned f, uint32_t off_lo, uint64_t *value);
/* PF: frames of a port dropped for want of a destination (STATS_PORT_NODEST, PF region). */
int ebt_port_nodest(ebt_dev_t *dev, unsigned port, uint64_t *value);

#ifdef __cplusplus
}
#endif

#endif /* EBT_DRV_H */
