/* ebt_drv.c: a small C99 driver for Ebbtide-NIC (see ebt_drv.h). Register offsets and
 * fields come from the generated ebt_regs.h; host formats follow the host programming
 * model (descriptors and completions little-endian, 16-byte TX descriptors, 8-byte RX
 * descriptors, 16-byte completions with the phase bit in bit 7 of byte 15). */
#include "ebt_drv.h"

#include <string.h>

/* Value v placed in field F of a register (F_SHIFT and F_MASK from ebt_regs.h). */
#define EBT_FLD(v, f) ((((uint32_t)(v)) << f##_SHIFT) & f##_MASK)
#define EBT_GET(r, f) ((((uint32_t)(r)) & f##_MASK) >> f##_SHIFT)

#define EBT_TX_DESC_BYTES 16u
#define EBT_RX_DESC_BYTES 8u
#define EBT_CMPL_BYTES 16u
#define EBT_MAX_TX_BUFS 16u

/* TX descriptor byte 10 flags (host programming model, TX descriptor). */
#define EBT_TXD_EOP 0x01u
#define EBT_TXD_IPCS 0x02u
#define EBT_TXD_L4CS 0x04u
#define EBT_TXD_TSO 0x08u
#define EBT_TXD_VLAN 0x10u

int ebt_reg_rd(ebt_dev_t *dev, unsigned func, uint32_t off, uint32_t *data) {
  int r = dev->io.reg_rd(dev->io.ctx, EBT_REG_PAGE(func) + off, data);
  return (r == 0) ? EBT_OK : EBT_E_RESP;
}

int ebt_reg_wr(ebt_dev_t *dev, unsigned func, uint32_t off, uint32_t data) {
  int r = dev->io.reg_wr(dev->io.ctx, EBT_REG_PAGE(func) + off, data);
  return (r == 0) ? EBT_OK : EBT_E_RESP;
}

/* Poll register off of page func until (value & mask) == want. */
static int poll_reg(ebt_dev_t *dev, unsigned func, uint32_t off, uint32_t mask, uint32_t want) {
  unsigned i;
  uint32_t v = 0;
  for (i = 0; i < EBT_POLL_LIMIT; i++) {
    int r = ebt_reg_rd(dev, func, off, &v);
    if (r != EBT_OK) return r;
    if ((v & mask) == want) return EBT_OK;
  }
  return EBT_E_TIMEOUT;
}

static void put_le(uint8_t *p, uint64_t v, unsigned n) {
  unsigned i;
  for (i = 0; i < n; i++) p[i] = (uint8_t)(v >> (8u * i));
}

int ebt_init(ebt_dev_t *dev, const ebt_io_t *io) {
  uint32_t v = 0;
  int r;
  if (dev == NULL || io == NULL || io->reg_rd == NULL || io->reg_wr == NULL ||
      io->mem_wr == NULL || io->mem_rd == NULL)
    return EBT_E_ARG;
  dev->io = *io;
  r = ebt_reg_rd(dev, 0, EBT_REG_NUM_FUNC, &v);
  if (r != EBT_OK) return r;
  dev->num_func = EBT_GET(v, EBT_REG_NUM_FUNC_FUNCS);
  dev->num_ports = EBT_GET(v, EBT_REG_NUM_FUNC_PORTS);
  dev->num_queues = EBT_GET(v, EBT_REG_NUM_FUNC_QUEUES);
  if (dev->num_func == 0u || dev->num_ports == 0u) return EBT_E_ARG;
  return EBT_OK;
}

int ebt_fn_setup(ebt_dev_t *dev, unsigned f, unsigned txq_base, unsigned txq_count,
                 unsigned rxq_base, unsigned rxq_count, uint16_t stream_id, unsigned rx_discard) {
  int r;
  if (f >= dev->num_func || txq_base + txq_count > dev->num_queues ||
      rxq_base + rxq_count > dev->num_queues)
    return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_FN_TXQ,
                   EBT_FLD(txq_count, EBT_REG_FN_TXQ_COUNT) |
                       EBT_FLD(txq_base, EBT_REG_FN_TXQ_BASE));
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_FN_RXQ,
                   EBT_FLD(rxq_count, EBT_REG_FN_RXQ_COUNT) |
                       EBT_FLD(rxq_base, EBT_REG_FN_RXQ_BASE));
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_FN_STREAM, EBT_FLD(stream_id, EBT_REG_FN_STREAM_STREAM_ID));
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_FN_CFG,
                   EBT_FLD(rx_discard != 0u, EBT_REG_FN_CFG_RX_DISCARD) |
                       EBT_FLD(1u, EBT_REG_FN_CFG_ENABLE));
  return r;
}

int ebt_msi_setup(ebt_dev_t *dev, unsigned f, unsigned v, uint64_t addr, uint32_t data,
                  unsigned mask) {
  int r;
  if (v >= EBT_NUM_VEC || (addr & 3u) != 0u) return EBT_E_ARG;
  r = ebt_reg_wr(dev, f, EBT_REG_MSI_ADDR_LO(v), (uint32_t)addr & EBT_REG_MSI_ADDR_LO_ADDR_MASK);
  if (r == EBT_OK) r = ebt_reg_wr(dev, f, EBT_REG_MSI_ADDR_HI(v), (uint32_t)(addr >> 32));
  if (r == EBT_OK) r = ebt_reg_wr(dev, f, EBT_REG_MSI_DATA(v), data);
  if (r == EBT_OK) r = ebt_msi_mask(dev, f, v, mask);
  return r;
}

int ebt_msi_mask(ebt_dev_t *dev, unsigned f, unsigned v, unsigned mask) {
  if (v >= EBT_NUM_VEC) return EBT_E_ARG;
  return ebt_reg_wr(dev, f, EBT_REG_MSI_CTRL(v), EBT_FLD(mask != 0u, EBT_REG_MSI_CTRL_MASK));
}

int ebt_event_vec(ebt_dev_t *dev, unsigned f, unsigned v) {
  if (v >= EBT_NUM_VEC) return EBT_E_ARG;
  return ebt_reg_wr(dev, f, EBT_REG_FN_EVENT_VEC, EBT_FLD(v, EBT_REG_FN_EVENT_VEC_VECTOR));
}

/* Select q in the queue window of its function's page. */
static int q_select(ebt_queue_t *q) {
  return ebt_reg_wr(q->dev, q->func, EBT_REG_QSEL,
                    EBT_FLD(q->rx, EBT_REG_QSEL_RX) | EBT_FLD(q->rel, EBT_REG_QSEL_QUEUE));
}

int ebt_q_setup(ebt_dev_t *dev, ebt_queue_t *q) {
  int r;
  uint32_t opt;
  uint8_t zero[EBT_CMPL_BYTES];
  unsigned i;
  if (q->ring_log2 < 4u || q->ring_log2 > 15u || q->cq_log2 < 4u || q->cq_log2 > 15u ||
      (q->ring & 63u) != 0u || (q->cq & 63u) != 0u || q->vector >= EBT_NUM_VEC ||
      (q->rx != 0u && (q->buf_log2 < 8u || q->buf_log2 > 14u)))
    return EBT_E_ARG;
  q->dev = dev;
  q->prod = 0;
  q->cq_cons = 0;
  q->desc_free = 0;
  /* A cleared completion ring: phase 0 everywhere, so the first pass (phase 1) is new. */
  memset(zero, 0, sizeof zero);
  for (i = 0; i < (1u << q->cq_log2); i++)
    dev->io.mem_wr(dev->io.ctx, q->cq + (uint64_t)i * EBT_CMPL_BYTES, zero, sizeof zero);
  opt = q->rx ? EBT_FLD(q->buf_log2, EBT_REG_Q_OPT_BUF_LOG2) : EBT_FLD(q->port, EBT_REG_Q_OPT_PORT);
  r = q_select(q);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, q->func, EBT_REG_Q_RING_LO,
                   (uint32_t)q->ring & EBT_REG_Q_RING_LO_BASE_MASK);
  if (r == EBT_OK) r = ebt_reg_wr(dev, q->func, EBT_REG_Q_RING_HI, (uint32_t)(q->ring >> 32));
  if (r == EBT_OK) r = ebt_reg_wr(dev, q->func, EBT_REG_Q_RING_SIZE, q->ring_log2);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, q->func, EBT_REG_Q_CQ_LO, (uint32_t)q->cq & EBT_REG_Q_CQ_LO_BASE_MASK);
  if (r == EBT_OK) r = ebt_reg_wr(dev, q->func, EBT_REG_Q_CQ_HI, (uint32_t)(q->cq >> 32));
  if (r == EBT_OK) r = ebt_reg_wr(dev, q->func, EBT_REG_Q_CQ_SIZE, q->cq_log2);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, q->func, EBT_REG_Q_IRQ,
                   EBT_FLD(q->mod_timer, EBT_REG_Q_IRQ_MOD_TIMER) |
                       EBT_FLD(q->mod_count, EBT_REG_Q_IRQ_MOD_COUNT) |
                       EBT_FLD(q->vector, EBT_REG_Q_IRQ_VECTOR));
  if (r == EBT_OK) r = ebt_reg_wr(dev, q->func, EBT_REG_Q_OPT, opt);
  if (r == EBT_OK) r = ebt_reg_wr(dev, q->func, EBT_REG_Q_CTRL, EBT_REG_Q_CTRL_ENABLE_MASK);
  if (r == EBT_OK)
    r = poll_reg(dev, q->func, EBT_REG_Q_STATUS, EBT_REG_Q_STATUS_ENABLED_MASK,
                 EBT_REG_Q_STATUS_ENABLED_MASK);
  return r;
}

int ebt_q_disable(ebt_queue_t *q) {
  int r = q_select(q);
  if (r == EBT_OK) r = ebt_reg_wr(q->dev, q->func, EBT_REG_Q_CTRL, 0u);
  if (r == EBT_OK)
    r = poll_reg(q->dev, q->func, EBT_REG_Q_STATUS, EBT_REG_Q_STATUS_DRAINED_MASK,
                 EBT_REG_Q_STATUS_DRAINED_MASK);
  return r;
}

int ebt_q_status(ebt_queue_t *q, uint32_t *status) {
  int r = q_select(q);
  if (r == EBT_OK) r = ebt_reg_rd(q->dev, q->func, EBT_REG_Q_STATUS, status);
  return r;
}

/* Descriptors the ring can still take. */
static unsigned ring_space(const ebt_queue_t *q) {
  unsigned used = (uint16_t)(q->prod - q->desc_free);
  return (1u << q->ring_log2) - used;
}

int ebt_tx_post(ebt_queue_t *q, const ebt_tx_buf_t *bufs, unsigned n,
                const ebt_tx_offload_t *off) {
  unsigned i;
  if (q->rx != 0u || n == 0u || n > EBT_MAX_TX_BUFS) return EBT_E_ARG;
  if (off != NULL && off->tso && (off->mss == 0u || off->hdr_len == 0u)) return EBT_E_ARG;
  for (i = 0; i < n; i++)
    if (bufs[i].len == 0u) return EBT_E_ARG;
  if (ring_space(q) < n) return EBT_E_BUSY;
  for (i = 0; i < n; i++) {
    uint8_t d[EBT_TX_DESC_BYTES];
    uint8_t fl = 0;
    uint64_t slot = q->prod & ((1u << q->ring_log2) - 1u);
    memset(d, 0, sizeof d);
    put_le(&d[0], bufs[i].addr, 8);
    put_le(&d[8], bufs[i].len, 2);
    if (i == n - 1u) fl |= EBT_TXD_EOP;
    if (i == 0u && off != NULL) {
      if (off->ip_csum) fl |= EBT_TXD_IPCS;
      if (off->l4_csum) fl |= EBT_TXD_L4CS;
      if (off->tso) fl |= EBT_TXD_TSO;
      if (off->vlan_ins) fl |= EBT_TXD_VLAN;
      d[11] = off->hdr_len;
      put_le(&d[12], off->mss, 2);
      put_le(&d[14], off->vlan_tci, 2);
    }
    d[10] = fl;
    q->dev->io.mem_wr(q->dev->io.ctx, q->ring + slot * EBT_TX_DESC_BYTES, d, sizeof d);
    q->prod = (uint16_t)(q->prod + 1u);
  }
  return EBT_OK;
}

int ebt_tx_doorbell(ebt_queue_t *q) {
  return ebt_reg_wr(q->dev, q->func, EBT_REG_TXDB,
                    EBT_FLD(q->rel, EBT_REG_TXDB_QUEUE) | EBT_FLD(q->prod, EBT_REG_TXDB_PROD_IDX));
}

int ebt_rx_post(ebt_queue_t *q, const uint64_t *bufs, unsigned n) {
  unsigned i;
  if (q->rx == 0u) return EBT_E_ARG;
  for (i = 0; i < n; i++)
    if ((bufs[i] & 63u) != 0u) return EBT_E_ARG;
  if (ring_space(q) < n) return EBT_E_BUSY;
  for (i = 0; i < n; i++) {
    uint8_t d[EBT_RX_DESC_BYTES];
    uint64_t slot = q->prod & ((1u << q->ring_log2) - 1u);
    put_le(d, bufs[i], 8);
    q->dev->io.mem_wr(q->dev->io.ctx, q->ring + slot * EBT_RX_DESC_BYTES, d, sizeof d);
    q->prod = (uint16_t)(q->prod + 1u);
  }
  return EBT_OK;
}

int ebt_rx_doorbell(ebt_queue_t *q) {
  return ebt_reg_wr(q->dev, q->func, EBT_REG_RXDB,
                    EBT_FLD(q->rel, EBT_REG_RXDB_QUEUE) | EBT_FLD(q->prod, EBT_REG_RXDB_PROD_IDX));
}

int ebt_cq_poll(ebt_queue_t *q, uint8_t entry[16]) {
  uint64_t slot = q->cq_cons & ((1u << q->cq_log2) - 1u);
  unsigned want = ((q->cq_cons >> q->cq_log2) & 1u) == 0u; /* phase 1 on the first pass */
  q->dev->io.mem_rd(q->dev->io.ctx, q->cq + slot * EBT_CMPL_BYTES, entry, EBT_CMPL_BYTES);
  if (((entry[15] >> 7) & 1u) != want) return 0;
  /* TX: byte 2 is the packet's descriptor count; RX: byte 2 is the buffer count. */
  q->desc_free = (uint16_t)(q->desc_free + entry[2]);
  q->cq_cons = (uint16_t)(q->cq_cons + 1u);
  return 1;
}

int ebt_cq_doorbell(ebt_queue_t *q, unsigned arm) {
  return ebt_reg_wr(q->dev, q->func, EBT_REG_CQDB,
                    EBT_FLD(arm != 0u, EBT_REG_CQDB_ARM) | EBT_FLD(q->rx, EBT_REG_CQDB_RX) |
                        EBT_FLD(q->rel, EBT_REG_CQDB_QUEUE) |
                        EBT_FLD(q->cq_cons, EBT_REG_CQDB_CONS_IDX));
}

int ebt_mbox_send(ebt_dev_t *dev, unsigned f, unsigned from_pf, const uint32_t *words) {
  unsigned page = from_pf ? 0u : f;
  uint32_t ctrl = from_pf ? EBT_REG_MBOX_PF_CTRL : EBT_REG_MBOX_CTRL;
  unsigned i;
  int r = EBT_OK;
  if (f >= dev->num_func) return EBT_E_ARG;
  if (from_pf) r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  /* The previous message must have been acknowledged: its words are read-only until then.
   * The busy bit has the same place in MBOX_CTRL and MBOX_PF_CTRL. */
  if (r == EBT_OK)
    r = poll_reg(dev, page, ctrl,
                 from_pf ? EBT_REG_MBOX_PF_CTRL_OUT_BUSY_MASK : EBT_REG_MBOX_CTRL_OUT_BUSY_MASK,
                 0u);
  if (r == EBT_E_TIMEOUT) return EBT_E_BUSY;
  for (i = 0; i < EBT_MBOX_WORDS && r == EBT_OK; i++)
    r = ebt_reg_wr(dev, page, from_pf ? EBT_REG_MBOX_PF_OUT(i) : EBT_REG_MBOX_OUT(i), words[i]);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, page, ctrl,
                   from_pf ? EBT_REG_MBOX_PF_CTRL_SEND_MASK : EBT_REG_MBOX_CTRL_SEND_MASK);
  return r;
}

int ebt_mbox_recv(ebt_dev_t *dev, unsigned f, unsigned at_pf, uint32_t *words) {
  unsigned page = at_pf ? 0u : f;
  uint32_t ctrl = at_pf ? EBT_REG_MBOX_PF_CTRL : EBT_REG_MBOX_CTRL;
  uint32_t v = 0;
  unsigned i;
  int r = EBT_OK;
  if (f >= dev->num_func) return EBT_E_ARG;
  if (at_pf) r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK) r = ebt_reg_rd(dev, page, ctrl, &v);
  if (r != EBT_OK) return r;
  if ((v & (at_pf ? EBT_REG_MBOX_PF_CTRL_IN_VALID_MASK : EBT_REG_MBOX_CTRL_IN_VALID_MASK)) == 0u)
    return EBT_E_EMPTY;
  for (i = 0; i < EBT_MBOX_WORDS && r == EBT_OK; i++)
    r = ebt_reg_rd(dev, page, at_pf ? EBT_REG_MBOX_PF_IN(i) : EBT_REG_MBOX_IN(i), &words[i]);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, page, ctrl,
                   at_pf ? EBT_REG_MBOX_PF_CTRL_IN_ACK_MASK : EBT_REG_MBOX_CTRL_IN_ACK_MASK);
  return r;
}

int ebt_flr(ebt_dev_t *dev, unsigned f, unsigned by_pf) {
  int r;
  if (f >= dev->num_func) return EBT_E_ARG;
  if (by_pf) {
    r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
    if (r == EBT_OK) r = ebt_reg_wr(dev, 0, EBT_REG_FN_FLR, EBT_REG_FN_FLR_REQ_MASK);
    if (r == EBT_OK)
      r = poll_reg(dev, 0, EBT_REG_FN_FLR, EBT_REG_FN_FLR_DONE_MASK, EBT_REG_FN_FLR_DONE_MASK);
  } else {
    r = ebt_reg_wr(dev, f, EBT_REG_FN_CTRL, EBT_REG_FN_CTRL_FLR_MASK);
    if (r == EBT_OK)
      r = poll_reg(dev, f, EBT_REG_FN_STATUS, EBT_REG_FN_STATUS_FLR_DONE_MASK,
                   EBT_REG_FN_STATUS_FLR_DONE_MASK);
  }
  return r;
}

int ebt_stats_rd64(ebt_dev_t *dev, unsigned f, uint32_t off_lo, uint64_t *value) {
  uint32_t lo = 0;
  uint32_t hi = 0;
  int r = ebt_reg_rd(dev, f, off_lo, &lo);
  if (r == EBT_OK) r = ebt_reg_rd(dev, f, off_lo + 4u, &hi);
  if (r == EBT_OK) *value = ((uint64_t)hi << 32) | lo;
  return r;
}

int ebt_port_nodest(ebt_dev_t *dev, unsigned port, uint64_t *value) {
  if (port >= dev->num_ports) return EBT_E_ARG;
  return ebt_stats_rd64(dev, 0u, EBT_REG_STATS_PORT_NODEST_LO(port), value);
}


/* ---- Receive-side scaling ---------------------------------------------------------- */

int ebt_rss_enable(ebt_dev_t *dev, unsigned f, unsigned enable) {
  if (f >= dev->num_func) return EBT_E_ARG;
  return ebt_reg_wr(dev, f, EBT_REG_RSS_CTRL, EBT_FLD(enable != 0u, EBT_REG_RSS_CTRL_ENABLE));
}

int ebt_rss_set(ebt_dev_t *dev, unsigned f, const uint8_t key[EBT_RSS_KEY_BYTES],
                const uint16_t *table, unsigned n, unsigned enable) {
  unsigned i;
  int r;
  if (f >= dev->num_func || key == NULL || table == NULL || n == 0u || (n & 1u) != 0u ||
      n > EBT_RSS_TABLE_MAX)
    return EBT_E_ARG;
  for (i = 0; i < n; i++)
    if (table[i] > (EBT_REG_RSS_IND_ENTRY_EVEN_MASK >> EBT_REG_RSS_IND_ENTRY_EVEN_SHIFT))
      return EBT_E_ARG;
  /* The key and the table are written into the shadow copy, which no frame uses; the
   * commit then switches every later frame to them in one cycle. A call that disables RSS
   * clears the enable first. */
  r = EBT_OK;
  if (enable == 0u) r = ebt_rss_enable(dev, f, 0u);
  for (i = 0; i < EBT_REG_RSS_KEY_COUNT && r == EBT_OK; i++) {
    uint32_t w = ((uint32_t)key[4u * i] << 24) | ((uint32_t)key[4u * i + 1u] << 16) |
                 ((uint32_t)key[4u * i + 2u] << 8) | (uint32_t)key[4u * i + 3u];
    r = ebt_reg_wr(dev, f, EBT_REG_RSS_KEY(i), w);
  }
  for (i = 0; i < n / 2u && r == EBT_OK; i++)
    r = ebt_reg_wr(dev, f, EBT_REG_RSS_IND(i),
                   EBT_FLD(table[2u * i + 1u], EBT_REG_RSS_IND_ENTRY_ODD) |
                       EBT_FLD(table[2u * i], EBT_REG_RSS_IND_ENTRY_EVEN));
  /* The commit is held by the block while an earlier commit's shadow refresh runs; its
   * response means the switch is made. */
  if (r == EBT_OK) r = ebt_reg_wr(dev, f, EBT_REG_RSS_COMMIT, EBT_REG_RSS_COMMIT_COMMIT_MASK);
  if (r == EBT_OK && enable != 0u) r = ebt_rss_enable(dev, f, 1u);
  return r;
}

/* ---- Receive classification (PF) ---------------------------------------------------- */

int ebt_rx_defq(ebt_dev_t *dev, unsigned f, unsigned rel) {
  int r;
  if (f >= dev->num_func || rel >= dev->num_queues) return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK) r = ebt_reg_wr(dev, 0, EBT_REG_RX_DEFQ, EBT_FLD(rel, EBT_REG_RX_DEFQ_QUEUE));
  return r;
}

int ebt_rx_miss(ebt_dev_t *dev, unsigned to_pf) {
  return ebt_reg_wr(dev, 0, EBT_REG_RX_MISS, EBT_FLD(to_pf != 0u, EBT_REG_RX_MISS_TO_PF));
}

/* One filter command (add or delete) on the key in FILT_MAC_*; waits for busy low. */
static int filt_cmd(ebt_dev_t *dev, uint64_t mac, unsigned match_vlan, unsigned vid,
                    uint64_t func_map, uint32_t cmd, unsigned *slot) {
  unsigned i;
  uint32_t v = 0;
  int r;
  if ((mac >> 48) != 0u || vid > (EBT_REG_FILT_MAC_HI_VID_MASK >> EBT_REG_FILT_MAC_HI_VID_SHIFT))
    return EBT_E_ARG;
  if (dev->num_func < 64u && (func_map >> dev->num_func) != 0u) return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FILT_MAC_LO, (uint32_t)mac);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_FILT_MAC_HI,
                   EBT_FLD(match_vlan != 0u, EBT_REG_FILT_MAC_HI_MATCH_VLAN) |
                       EBT_FLD(vid, EBT_REG_FILT_MAC_HI_VID) |
                       EBT_FLD((uint32_t)(mac >> 32), EBT_REG_FILT_MAC_HI_MAC));
  if (r == EBT_OK) r = ebt_reg_wr(dev, 0, EBT_REG_FILT_MAP_LO, (uint32_t)func_map);
  if (r == EBT_OK) r = ebt_reg_wr(dev, 0, EBT_REG_FILT_MAP_HI, (uint32_t)(func_map >> 32));
  if (r == EBT_OK) r = ebt_reg_wr(dev, 0, EBT_REG_FILT_CMD, cmd);
  if (r != EBT_OK) return r;
  /* The write is answered before the command ends: read until busy is low. */
  for (i = 0; i < EBT_POLL_LIMIT; i++) {
    r = ebt_reg_rd(dev, 0, EBT_REG_FILT_CMD, &v);
    if (r != EBT_OK) return r;
    if ((v & EBT_REG_FILT_CMD_BUSY_MASK) == 0u) break;
  }
  if (i == EBT_POLL_LIMIT) return EBT_E_TIMEOUT;
  if (slot != NULL) *slot = EBT_GET(v, EBT_REG_FILT_CMD_SLOT);
  switch (EBT_GET(v, EBT_REG_FILT_CMD_STATUS)) {
    case 0u: return EBT_OK;
    case 1u: return EBT_E_FULL;
    case 2u: return EBT_E_NOENT;
    default: return EBT_E_RESP;
  }
}

int ebt_filt_add(ebt_dev_t *dev, uint64_t mac, unsigned match_vlan, unsigned vid,
                 uint64_t func_map, unsigned *slot) {
  return filt_cmd(dev, mac, match_vlan, vid, func_map, EBT_REG_FILT_CMD_ADD_MASK, slot);
}

int ebt_filt_del(ebt_dev_t *dev, uint64_t mac, unsigned match_vlan, unsigned vid,
                 unsigned *slot) {
  return filt_cmd(dev, mac, match_vlan, vid, 0u, EBT_REG_FILT_CMD_DEL_MASK, slot);
}

/* ---- Exact-match table ------------------------------------------------------------- */

/* Operand words of key k and action a on page pg (act NULL: the action words untouched). */
static int em_operands(ebt_dev_t *dev, unsigned pg, const ebt_em_key_t *k,
                       const ebt_em_act_t *a) {
  unsigned i;
  int r = EBT_OK;
  if (k->l3_type < 1u || k->l3_type > 2u || k->l4_type > 2u) return EBT_E_ARG;
  for (i = 0; i < 4u && r == EBT_OK; i++)
    r = ebt_reg_wr(dev, pg, EBT_REG_EM_KEY_SRC(i), k->src_ip[i]);
  for (i = 0; i < 4u && r == EBT_OK; i++)
    r = ebt_reg_wr(dev, pg, EBT_REG_EM_KEY_DST(i), k->dst_ip[i]);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, pg, EBT_REG_EM_KEY_PORT,
                   EBT_FLD(k->src_port, EBT_REG_EM_KEY_PORT_SRC_PORT) |
                       EBT_FLD(k->dst_port, EBT_REG_EM_KEY_PORT_DST_PORT));
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, pg, EBT_REG_EM_KEY_TYPE,
                   EBT_FLD(k->l3_type, EBT_REG_EM_KEY_TYPE_L3_TYPE) |
                       EBT_FLD(k->l4_type, EBT_REG_EM_KEY_TYPE_L4_TYPE));
  if (r == EBT_OK) r = ebt_reg_wr(dev, pg, EBT_REG_EM_KEY_VNI, 0u);
  if (r == EBT_OK && a != NULL) {
    if (a->type > 3u || a->queue > (EBT_REG_EM_ACT_QUEUE_MASK >> EBT_REG_EM_ACT_QUEUE_SHIFT))
      return EBT_E_ARG;
    r = ebt_reg_wr(dev, pg, EBT_REG_EM_ACT,
                   EBT_FLD(a->type, EBT_REG_EM_ACT_TYPE) |
                       EBT_FLD(a->queue, EBT_REG_EM_ACT_QUEUE));
    if (r == EBT_OK) r = ebt_reg_wr(dev, pg, EBT_REG_EM_MARK, a->mark);
  }
  return r;
}

/* Starts operation op on page pg and waits for busy low; status to a return code. */
static int em_cmd(ebt_dev_t *dev, unsigned pg, unsigned op, unsigned owner, unsigned slot_in,
                  unsigned *slot) {
  unsigned i;
  uint32_t v = 0;
  int r;
  if (owner >= dev->num_func || slot_in > (EBT_REG_EM_CMD_SLOT_MASK >> EBT_REG_EM_CMD_SLOT_SHIFT))
    return EBT_E_ARG;
  r = ebt_reg_wr(dev, pg, EBT_REG_EM_CMD,
                 EBT_FLD(op, EBT_REG_EM_CMD_OP) | EBT_FLD(owner, EBT_REG_EM_CMD_OWNER) |
                     EBT_FLD(slot_in, EBT_REG_EM_CMD_SLOT));
  if (r != EBT_OK) return r;
  for (i = 0; i < EBT_POLL_LIMIT; i++) {
    r = ebt_reg_rd(dev, pg, EBT_REG_EM_CMD, &v);
    if (r != EBT_OK) return r;
    if ((v & EBT_REG_EM_CMD_BUSY_MASK) == 0u) break;
  }
  if (i == EBT_POLL_LIMIT) return EBT_E_TIMEOUT;
  if (slot != NULL) *slot = EBT_GET(v, EBT_REG_EM_CMD_SLOT);
  switch (EBT_GET(v, EBT_REG_EM_CMD_STATUS)) {
    case 0u: return EBT_OK;
    case 1u: return EBT_E_FULL;
    case 2u: return EBT_E_DUP;
    case 3u: return EBT_E_NOENT;
    case 4u: return EBT_E_NOTOWN;
    default: return EBT_E_RESP;
  }
}

int ebt_em_add(ebt_dev_t *dev, unsigned page, unsigned owner, const ebt_em_key_t *k,
               const ebt_em_act_t *a, unsigned *slot) {
  int r = em_operands(dev, page, k, a);
  if (r == EBT_OK) r = em_cmd(dev, page, 1u, page == 0u ? owner : page, 0u, slot);
  return r;
}

int ebt_em_del(ebt_dev_t *dev, unsigned page, unsigned owner, const ebt_em_key_t *k,
               unsigned *slot) {
  int r = em_operands(dev, page, k, NULL);
  if (r == EBT_OK) r = em_cmd(dev, page, 2u, page == 0u ? owner : page, 0u, slot);
  return r;
}

int ebt_em_query(ebt_dev_t *dev, unsigned page, unsigned owner, const ebt_em_key_t *k,
                 ebt_em_act_t *a, unsigned *slot) {
  uint32_t v = 0;
  int r = em_operands(dev, page, k, NULL);
  if (r == EBT_OK) r = em_cmd(dev, page, 3u, page == 0u ? owner : page, 0u, slot);
  if (r == EBT_OK && a != NULL) {
    r = ebt_reg_rd(dev, page, EBT_REG_EM_ACT, &v);
    a->type  = EBT_GET(v, EBT_REG_EM_ACT_TYPE);
    a->queue = EBT_GET(v, EBT_REG_EM_ACT_QUEUE);
    if (r == EBT_OK) r = ebt_reg_rd(dev, page, EBT_REG_EM_MARK, &a->mark);
  }
  return r;
}

int ebt_em_count(ebt_dev_t *dev, unsigned page, unsigned slot, uint32_t *count) {
  int r = em_cmd(dev, page, 4u, page, slot, NULL);
  if (r == EBT_OK) r = ebt_reg_rd(dev, page, EBT_REG_EM_COUNT, count);
  return r;
}

int ebt_em_quota(ebt_dev_t *dev, unsigned f, unsigned quota) {
  int r;
  if (f >= dev->num_func || quota > (EBT_REG_EM_QUOTA_QUOTA_MASK >> EBT_REG_EM_QUOTA_QUOTA_SHIFT))
    return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK) r = ebt_reg_wr(dev, 0, EBT_REG_EM_QUOTA, EBT_FLD(quota, EBT_REG_EM_QUOTA_QUOTA));
  return r;
}

int ebt_em_used(ebt_dev_t *dev, unsigned f, unsigned *used) {
  uint32_t v = 0;
  int r;
  if (f >= dev->num_func) return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK) r = ebt_reg_rd(dev, 0, EBT_REG_EM_USED, &v);
  if (r == EBT_OK) *used = EBT_GET(v, EBT_REG_EM_USED_USED);
  return r;
}

/* ---- Transmit scheduler (PF) -------------------------------------------------------- */

int ebt_txs_set(ebt_dev_t *dev, unsigned f, unsigned p, unsigned unlimited, uint32_t rate,
                uint32_t burst, uint32_t weight) {
  uint32_t base = EBT_REG_TXS_PORT1_SIZE * p;
  int r;
  if (f >= dev->num_func || p >= dev->num_ports ||
      rate > (EBT_REG_TXS_RATE_BYTES_MASK >> EBT_REG_TXS_RATE_BYTES_SHIFT) ||
      burst > (EBT_REG_TXS_BURST_BYTES_MASK >> EBT_REG_TXS_BURST_BYTES_SHIFT) ||
      weight > (EBT_REG_TXS_WEIGHT_QUANTUM_MASK >> EBT_REG_TXS_WEIGHT_QUANTUM_SHIFT))
    return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_TXS_BURST + base, EBT_FLD(burst, EBT_REG_TXS_BURST_BYTES));
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_TXS_WEIGHT + base,
                   EBT_FLD(weight, EBT_REG_TXS_WEIGHT_QUANTUM));
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_TXS_RATE + base,
                   EBT_FLD(unlimited != 0u, EBT_REG_TXS_RATE_UNLIMITED) |
                       EBT_FLD(rate, EBT_REG_TXS_RATE_BYTES));
  return r;
}

int ebt_txs_period(ebt_dev_t *dev, unsigned p, uint32_t cycles) {
  if (p >= dev->num_ports || cycles == 0u ||
      cycles > (EBT_REG_TXS_PERIOD_CYCLES_MASK >> EBT_REG_TXS_PERIOD_CYCLES_SHIFT))
    return EBT_E_ARG;
  return ebt_reg_wr(dev, 0, EBT_REG_TXS_PERIOD + EBT_REG_TXS_PORT1_SIZE * p,
                    EBT_FLD(cycles, EBT_REG_TXS_PERIOD_CYCLES));
}

/* ---- Receive buffer (PF) ------------------------------------------------------------ */

int ebt_rxb_pool_size(ebt_dev_t *dev, uint32_t cells) {
  if (cells > (EBT_REG_RXB_POOL_SIZE_CELLS_MASK >> EBT_REG_RXB_POOL_SIZE_CELLS_SHIFT))
    return EBT_E_ARG;
  return ebt_reg_wr(dev, 0, EBT_REG_RXB_POOL_SIZE, EBT_FLD(cells, EBT_REG_RXB_POOL_SIZE_CELLS));
}

int ebt_rxb_set(ebt_dev_t *dev, unsigned f, uint32_t quota, uint32_t pool) {
  int r;
  if (f >= dev->num_func ||
      quota > (EBT_REG_RXB_QUOTA_CELLS_MASK >> EBT_REG_RXB_QUOTA_CELLS_SHIFT) ||
      pool > (EBT_REG_RXB_POOL_CELLS_MASK >> EBT_REG_RXB_POOL_CELLS_SHIFT))
    return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK)
    r = ebt_reg_wr(dev, 0, EBT_REG_RXB_QUOTA, EBT_FLD(quota, EBT_REG_RXB_QUOTA_CELLS));
  if (r == EBT_OK) r = ebt_reg_wr(dev, 0, EBT_REG_RXB_POOL, EBT_FLD(pool, EBT_REG_RXB_POOL_CELLS));
  return r;
}

int ebt_rxb_use(ebt_dev_t *dev, unsigned f, uint32_t *quota_used, uint32_t *pool_used) {
  uint32_t v = 0;
  int r;
  if (f >= dev->num_func) return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK) r = ebt_reg_rd(dev, 0, EBT_REG_RXB_USED, &v);
  if (r != EBT_OK) return r;
  *quota_used = EBT_GET(v, EBT_REG_RXB_USED_QUOTA_CELLS);
  *pool_used = EBT_GET(v, EBT_REG_RXB_USED_POOL_CELLS);
  return EBT_OK;
}

int ebt_rxb_totals(ebt_dev_t *dev, uint32_t *free_cells, uint32_t *pool_used_all) {
  uint32_t v = 0;
  int r = ebt_reg_rd(dev, 0, EBT_REG_RXB_FREE, &v);
  if (r != EBT_OK) return r;
  *free_cells = EBT_GET(v, EBT_REG_RXB_FREE_CELLS);
  r = ebt_reg_rd(dev, 0, EBT_REG_RXB_POOL_USED, &v);
  if (r != EBT_OK) return r;
  *pool_used_all = EBT_GET(v, EBT_REG_RXB_POOL_USED_CELLS);
  return EBT_OK;
}

/* ---- Source address check (PF) ------------------------------------------------------ */

static int sav_ctrl(ebt_dev_t *dev, const ebt_sav_t *s) {
  return ebt_reg_wr(dev, 0, EBT_REG_SAV_CTRL,
                    EBT_FLD(s->untagged_ok != 0u, EBT_REG_SAV_CTRL_UNTAGGED) |
                        EBT_FLD(s->check != 0u, EBT_REG_SAV_CTRL_CHECK));
}

int ebt_sav_set(ebt_dev_t *dev, unsigned f, const ebt_sav_t *s) {
  unsigned i;
  int r;
  if (f >= dev->num_func || s == NULL || s->n_mac > EBT_SAV_MACS || s->n_vlan > EBT_SAV_VLANS)
    return EBT_E_ARG;
  for (i = 0; i < s->n_mac; i++)
    if ((s->mac[i] >> 48) != 0u) return EBT_E_ARG;
  for (i = 0; i < s->n_vlan; i++)
    if (s->vlan[i] > (EBT_REG_SAV_VLAN_VID_MASK >> EBT_REG_SAV_VLAN_VID_SHIFT)) return EBT_E_ARG;
  r = ebt_reg_wr(dev, 0, EBT_REG_FSEL, f);
  if (r == EBT_OK && s->check == 0u) r = sav_ctrl(dev, s);
  /* Each entry is seen register by register: its valid bit is cleared before its address
   * changes and set with the new address's high half. */
  for (i = 0; i < EBT_SAV_MACS && r == EBT_OK; i++) {
    r = ebt_reg_wr(dev, 0, EBT_REG_SAV_MAC_HI(i), 0u);
    if (r == EBT_OK && i < s->n_mac) {
      r = ebt_reg_wr(dev, 0, EBT_REG_SAV_MAC_LO(i), (uint32_t)s->mac[i]);
      if (r == EBT_OK)
        r = ebt_reg_wr(dev, 0, EBT_REG_SAV_MAC_HI(i),
                       EBT_REG_SAV_MAC_HI_VALID_MASK |
                           EBT_FLD((uint32_t)(s->mac[i] >> 32), EBT_REG_SAV_MAC_HI_MAC));
    }
  }
  for (i = 0; i < EBT_SAV_VLANS && r == EBT_OK; i++)
    r = ebt_reg_wr(dev, 0, EBT_REG_SAV_VLAN(i),
                   (i < s->n_vlan) ? (EBT_REG_SAV_VLAN_VALID_MASK |
                                      EBT_FLD(s->vlan[i], EBT_REG_SAV_VLAN_VID))
                                   : 0u);
  if (r == EBT_OK && s->check != 0u) r = sav_ctrl(dev, s);
  return r;
}
