// ebt_drv_dpi.cpp: runs the C driver (sw/ebt_drv.c) against the simulated block over DPI-C.
// A C function called through DPI-C cannot wait on simulation time, so each driver call
// (an "operation") runs on its own thread, and the driver's access layer turns every register
// and memory access into a request that the SystemVerilog side (ebt_drv_port) fetches with
// ebt_dpi_next, serves on the AXI4-Lite driver or the host memory, and answers with
// ebt_dpi_answer. Only one of the two threads runs at a time: the driver thread waits for the
// answer, the simulation waits in ebt_dpi_next for the next request or the operation's end.
// Arguments go in with ebt_dpi_arg before ebt_dpi_start; results come out with
// ebt_dpi_result. Driver state (device and queue handles) lives here between operations.
#include <pthread.h>
#include <stdint.h>
#include <string.h>

#include "../../sw/ebt_drv.h"

namespace {

enum Op {
  kOpInit = 1,
  kOpFnSetup = 2,
  kOpMsiSetup = 3,
  kOpMsiMask = 4,
  kOpEventVec = 5,
  kOpQSetup = 6,
  kOpQDisable = 7,
  kOpQStatus = 8,
  kOpTxPost = 9,
  kOpTxDoorbell = 10,
  kOpRxPost = 11,
  kOpRxDoorbell = 12,
  kOpCqPoll = 13,
  kOpCqDoorbell = 14,
  kOpMboxSend = 15,
  kOpMboxRecv = 16,
  kOpFlr = 17,
  kOpStatsRd64 = 18,
  kOpRssSet = 19,
  kOpRssEnable = 20,
  kOpRxDefq = 21,
  kOpRxMiss = 22,
  kOpFiltAdd = 23,
  kOpFiltDel = 24,
  kOpTxsSet = 25,
  kOpTxsPeriod = 26,
  kOpRxbPoolSize = 27,
  kOpRxbSet = 28,
  kOpRxbUse = 29,
  kOpRxbTotals = 30,
  kOpSavSet = 31
};

// Request kinds returned by ebt_dpi_next.
enum Kind { kRegRd = 1, kRegWr = 2, kMemWr = 3, kMemRd = 4, kDone = 5 };

const int kArgs = 160;
const int kResults = 20;
const int kQueues = 64;
const size_t kBuf = 4096;

struct Channel {
  pthread_mutex_t mu = PTHREAD_MUTEX_INITIALIZER;
  pthread_cond_t cv = PTHREAD_COND_INITIALIZER;
  bool pending = false;   // a request waits for the simulation
  bool answered = false;  // the simulation answered it
  bool done = false;      // the operation returned
  bool running = false;
  int kind = 0;
  uint64_t addr = 0;
  uint32_t data = 0;
  int resp = 0;
  size_t n = 0;
  uint8_t buf[kBuf];
  int op = 0;
  int ret = 0;
  pthread_t th;
};

Channel g_ch;
long long g_arg[kArgs];
long long g_res[kResults];
ebt_dev_t g_dev;
ebt_queue_t g_q[kQueues];

// Driver thread: post a request and wait for its answer.
void request(int kind, uint64_t addr, uint32_t data, const uint8_t* src, size_t n) {
  pthread_mutex_lock(&g_ch.mu);
  g_ch.kind = kind;
  g_ch.addr = addr;
  g_ch.data = data;
  g_ch.n = n;
  if (src != nullptr) memcpy(g_ch.buf, src, n);
  g_ch.answered = false;
  g_ch.pending = true;
  pthread_cond_broadcast(&g_ch.cv);
  while (!g_ch.answered) pthread_cond_wait(&g_ch.cv, &g_ch.mu);
  pthread_mutex_unlock(&g_ch.mu);
}

int io_reg_rd(void*, uint32_t addr, uint32_t* data) {
  request(kRegRd, addr, 0, nullptr, 0);
  *data = g_ch.data;
  return g_ch.resp;
}

int io_reg_wr(void*, uint32_t addr, uint32_t data) {
  request(kRegWr, addr, data, nullptr, 0);
  return g_ch.resp;
}

void io_mem_wr(void*, uint64_t addr, const uint8_t* src, size_t n) {
  // Split long writes into the channel's buffer size.
  for (size_t o = 0; o < n; o += kBuf)
    request(kMemWr, addr + o, 0, src + o, (n - o < kBuf) ? n - o : kBuf);
}

void io_mem_rd(void*, uint64_t addr, uint8_t* dst, size_t n) {
  for (size_t o = 0; o < n; o += kBuf) {
    size_t k = (n - o < kBuf) ? n - o : kBuf;
    request(kMemRd, addr + o, 0, nullptr, k);
    memcpy(dst + o, g_ch.buf, k);
  }
}

ebt_queue_t* queue_arg(int i) {
  long long h = g_arg[i];
  return (h >= 0 && h < kQueues) ? &g_q[h] : nullptr;
}

unsigned ua(int i) { return static_cast<unsigned>(g_arg[i]); }

int dispatch(int op) {
  ebt_queue_t* q;
  switch (op) {
    case kOpInit: {
      ebt_io_t io;
      io.ctx = nullptr;
      io.reg_rd = io_reg_rd;
      io.reg_wr = io_reg_wr;
      io.mem_wr = io_mem_wr;
      io.mem_rd = io_mem_rd;
      int r = ebt_init(&g_dev, &io);
      g_res[0] = g_dev.num_func;
      g_res[1] = g_dev.num_ports;
      g_res[2] = g_dev.num_queues;
      return r;
    }
    case kOpFnSetup:
      return ebt_fn_setup(&g_dev, ua(0), ua(1), ua(2), ua(3), ua(4), static_cast<uint16_t>(ua(5)),
                          ua(6));
    case kOpMsiSetup:
      return ebt_msi_setup(&g_dev, ua(0), ua(1), static_cast<uint64_t>(g_arg[2]), ua(3), ua(4));
    case kOpMsiMask: return ebt_msi_mask(&g_dev, ua(0), ua(1), ua(2));
    case kOpEventVec: return ebt_event_vec(&g_dev, ua(0), ua(1));
    case kOpQSetup:
      q = queue_arg(0);
      if (q == nullptr) return EBT_E_ARG;
      memset(q, 0, sizeof *q);
      q->func = ua(1);
      q->rel = ua(2);
      q->rx = ua(3);
      q->ring = static_cast<uint64_t>(g_arg[4]);
      q->ring_log2 = ua(5);
      q->cq = static_cast<uint64_t>(g_arg[6]);
      q->cq_log2 = ua(7);
      q->vector = ua(8);
      q->mod_count = ua(9);
      q->mod_timer = ua(10);
      q->port = ua(11);
      q->buf_log2 = ua(12);
      return ebt_q_setup(&g_dev, q);
    case kOpQDisable:
      q = queue_arg(0);
      return (q == nullptr) ? EBT_E_ARG : ebt_q_disable(q);
    case kOpQStatus: {
      uint32_t st = 0;
      int r;
      q = queue_arg(0);
      if (q == nullptr) return EBT_E_ARG;
      r = ebt_q_status(q, &st);
      g_res[0] = st;
      return r;
    }
    case kOpTxPost: {
      ebt_tx_buf_t b[16];
      ebt_tx_offload_t off;
      unsigned n = ua(1);
      q = queue_arg(0);
      if (q == nullptr || n == 0 || n > 16) return EBT_E_ARG;
      off.ip_csum = ua(2);
      off.l4_csum = ua(3);
      off.tso = ua(4);
      off.vlan_ins = ua(5);
      off.hdr_len = static_cast<uint8_t>(ua(6));
      off.mss = static_cast<uint16_t>(ua(7));
      off.vlan_tci = static_cast<uint16_t>(ua(8));
      for (unsigned i = 0; i < n; i++) {
        b[i].addr = static_cast<uint64_t>(g_arg[9 + 2 * i]);
        b[i].len = static_cast<uint16_t>(g_arg[10 + 2 * i]);
      }
      g_res[0] = q->prod;
      return ebt_tx_post(q, b, n, &off);
    }
    case kOpTxDoorbell:
      q = queue_arg(0);
      return (q == nullptr) ? EBT_E_ARG : ebt_tx_doorbell(q);
    case kOpRxPost: {
      uint64_t b[40];
      unsigned n = ua(1);
      q = queue_arg(0);
      if (q == nullptr || n > 40) return EBT_E_ARG;
      for (unsigned i = 0; i < n; i++) b[i] = static_cast<uint64_t>(g_arg[2 + i]);
      return ebt_rx_post(q, b, n);
    }
    case kOpRxDoorbell:
      q = queue_arg(0);
      return (q == nullptr) ? EBT_E_ARG : ebt_rx_doorbell(q);
    case kOpCqPoll: {
      uint8_t e[16];
      uint64_t lo = 0;
      uint64_t hi = 0;
      int r;
      q = queue_arg(0);
      if (q == nullptr) return EBT_E_ARG;
      g_res[2] = q->cq_cons;
      r = ebt_cq_poll(q, e);
      for (int i = 7; i >= 0; i--) lo = (lo << 8) | e[i];
      for (int i = 15; i >= 8; i--) hi = (hi << 8) | e[i];
      g_res[0] = static_cast<long long>(lo);
      g_res[1] = static_cast<long long>(hi);
      return r;
    }
    case kOpCqDoorbell:
      q = queue_arg(0);
      return (q == nullptr) ? EBT_E_ARG : ebt_cq_doorbell(q, ua(1));
    case kOpMboxSend: {
      uint32_t w[EBT_MBOX_WORDS];
      for (unsigned i = 0; i < EBT_MBOX_WORDS; i++) w[i] = ua(2 + static_cast<int>(i));
      return ebt_mbox_send(&g_dev, ua(0), ua(1), w);
    }
    case kOpMboxRecv: {
      uint32_t w[EBT_MBOX_WORDS];
      int r;
      memset(w, 0, sizeof w);
      r = ebt_mbox_recv(&g_dev, ua(0), ua(1), w);
      for (unsigned i = 0; i < EBT_MBOX_WORDS; i++) g_res[i] = w[i];
      return r;
    }
    case kOpFlr: return ebt_flr(&g_dev, ua(0), ua(1));
    case kOpStatsRd64: {
      uint64_t v = 0;
      int r = ebt_stats_rd64(&g_dev, ua(0), ua(1), &v);
      g_res[0] = static_cast<long long>(v);
      return r;
    }
    case kOpRssSet: {
      // f, enable, n, ten key words (byte 4i in [31:24]), then n table entries.
      uint8_t key[EBT_RSS_KEY_BYTES];
      uint16_t tab[EBT_RSS_TABLE_MAX];
      unsigned n = ua(2);
      if (n > EBT_RSS_TABLE_MAX || 13 + static_cast<int>(n) > kArgs) return EBT_E_ARG;
      for (unsigned i = 0; i < EBT_RSS_KEY_BYTES; i++)
        key[i] = static_cast<uint8_t>(ua(3 + static_cast<int>(i / 4)) >> (24 - 8 * (i % 4)));
      for (unsigned i = 0; i < n; i++) tab[i] = static_cast<uint16_t>(ua(13 + static_cast<int>(i)));
      return ebt_rss_set(&g_dev, ua(0), key, tab, n, ua(1));
    }
    case kOpRssEnable: return ebt_rss_enable(&g_dev, ua(0), ua(1));
    case kOpRxDefq: return ebt_rx_defq(&g_dev, ua(0), ua(1));
    case kOpRxMiss: return ebt_rx_miss(&g_dev, ua(0));
    case kOpFiltAdd:
    case kOpFiltDel: {
      unsigned slot = 0xFFFFu;
      uint64_t mac = static_cast<uint64_t>(g_arg[0]);
      int r = (op == kOpFiltAdd)
                  ? ebt_filt_add(&g_dev, mac, ua(1), ua(2), static_cast<uint64_t>(g_arg[3]), &slot)
                  : ebt_filt_del(&g_dev, mac, ua(1), ua(2), &slot);
      g_res[0] = slot;
      return r;
    }
    case kOpTxsSet: return ebt_txs_set(&g_dev, ua(0), ua(1), ua(2), ua(3), ua(4), ua(5));
    case kOpTxsPeriod: return ebt_txs_period(&g_dev, ua(0), ua(1));
    case kOpRxbPoolSize: return ebt_rxb_pool_size(&g_dev, ua(0));
    case kOpRxbSet: return ebt_rxb_set(&g_dev, ua(0), ua(1), ua(2));
    case kOpRxbUse:
    case kOpRxbTotals: {
      uint32_t a = 0;
      uint32_t b = 0;
      int r = (op == kOpRxbUse) ? ebt_rxb_use(&g_dev, ua(0), &a, &b)
                                : ebt_rxb_totals(&g_dev, &a, &b);
      g_res[0] = a;
      g_res[1] = b;
      return r;
    }
    case kOpSavSet: {
      // f, check, untagged_ok, n_mac, n_vlan, four MACs, four VLAN IDs.
      ebt_sav_t sv;
      memset(&sv, 0, sizeof sv);
      sv.check = ua(1);
      sv.untagged_ok = ua(2);
      sv.n_mac = ua(3);
      sv.n_vlan = ua(4);
      for (unsigned i = 0; i < EBT_SAV_MACS; i++)
        sv.mac[i] = static_cast<uint64_t>(g_arg[5 + static_cast<int>(i)]);
      for (unsigned i = 0; i < EBT_SAV_VLANS; i++)
        sv.vlan[i] = static_cast<uint16_t>(ua(9 + static_cast<int>(i)));
      return ebt_sav_set(&g_dev, ua(0), &sv);
    }
    default: return EBT_E_ARG;
  }
}

void* thread_main(void*) {
  int r = dispatch(g_ch.op);
  pthread_mutex_lock(&g_ch.mu);
  g_ch.ret = r;
  g_ch.done = true;
  pthread_cond_broadcast(&g_ch.cv);
  pthread_mutex_unlock(&g_ch.mu);
  return nullptr;
}

}  // namespace

extern "C" {

void ebt_dpi_arg(int i, long long v) {
  if (i >= 0 && i < kArgs) g_arg[i] = v;
}

long long ebt_dpi_result(int i) { return (i >= 0 && i < kResults) ? g_res[i] : 0; }

// Start an operation; returns 0, or -1 if one is still running.
int ebt_dpi_start(int op) {
  if (g_ch.running) return -1;
  memset(g_res, 0, sizeof g_res);
  g_ch.op = op;
  g_ch.done = false;
  g_ch.pending = false;
  g_ch.running = true;
  if (pthread_create(&g_ch.th, nullptr, thread_main, nullptr) != 0) {
    g_ch.running = false;
    return -1;
  }
  return 0;
}

// Wait for the driver's next request or the operation's end. Returns the kind; for kDone,
// data is the operation's return value.
int ebt_dpi_next(long long* addr, int* data, int* n) {
  int kind;
  pthread_mutex_lock(&g_ch.mu);
  while (!g_ch.pending && !g_ch.done) pthread_cond_wait(&g_ch.cv, &g_ch.mu);
  if (g_ch.pending) {
    kind = g_ch.kind;
    *addr = static_cast<long long>(g_ch.addr);
    *data = static_cast<int>(g_ch.data);
    *n = static_cast<int>(g_ch.n);
    pthread_mutex_unlock(&g_ch.mu);
    return kind;
  }
  *data = g_ch.ret;
  *addr = 0;
  *n = 0;
  pthread_mutex_unlock(&g_ch.mu);
  pthread_join(g_ch.th, nullptr);
  g_ch.running = false;
  return kDone;
}

int ebt_dpi_mem_get(int i) { return (i >= 0 && static_cast<size_t>(i) < kBuf) ? g_ch.buf[i] : 0; }

void ebt_dpi_mem_set(int i, int b) {
  if (i >= 0 && static_cast<size_t>(i) < kBuf) g_ch.buf[i] = static_cast<uint8_t>(b);
}

// Answer the pending request (read data and AXI response for register reads).
void ebt_dpi_answer(int rdata, int resp) {
  pthread_mutex_lock(&g_ch.mu);
  g_ch.data = static_cast<uint32_t>(rdata);
  g_ch.resp = resp;
  g_ch.pending = false;
  g_ch.answered = true;
  pthread_cond_broadcast(&g_ch.cv);
  pthread_mutex_unlock(&g_ch.mu);
}

}  // extern "C"
