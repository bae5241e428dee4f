// ebt_tb_pkg: the class-based top-level verification environment of ebt_nic: agents,
// reference model, scoreboard, coverage, ordering monitor and tests, one class per file.
`timescale 1ns / 1ps
package ebt_tb_pkg;
  // Core cycles since reset release, advanced by the testbench top on each rising edge.
  longint unsigned g_cycle = 0;
  // Cycles in which rxbuf took a classification from every port for one function (set by
  // the testbench top from the classification channels, to detect the case, never to
  // predict it), and the function of the last such cycle.
  longint unsigned g_cls_same_fn = 0;
  int g_cls_same_fn_func = -1;
  // Classification-time taps (classifier page, "Run-time changes"), recorded while
  // g_cls_tap_on is set: per port the core cycle H of every header record rxclass accepts,
  // and the cycle A and function of every RSS_COMMIT write with [0] set that rxclass accepts
  // on its register bus.
  // Also the first cycle of every rise of a function's flr_active on fm's function table
  // (what rxclass sees), with the function.
  bit g_cls_tap_on = 0;
  longint unsigned g_hdr_cyc[2][$];
  longint unsigned g_commit_cyc[$];
  int g_commit_fn[$];
  longint unsigned g_flr_rise_cyc[$];
  int g_flr_rise_fn[$];
  // Function-event tap: set by the testbench top where it sees fm's function events to cmpl
  // (not in the gate-level build); g_fn_ev counts the events taken per {function, vector}.
  bit g_fn_ev_tap = 0;
  int g_fn_ev[int];
  // Completion-ring doorbell tap: set by the testbench top where it sees qm's CQDBs to cmpl
  // (not in the gate-level build); g_cqdb holds every CQDB with the arm bit that cmpl took
  // (past qm's ownership check), with the g_cycle of its accepting edge, until the ordering
  // monitor takes it (firing rule).
  typedef struct {
    longint unsigned cyc;
    bit              rx;
    int              qid;   // absolute queue
    int              cons;  // consumer index
  } cqdb_tap_t;
  bit g_cqdb_tap = 0;
  cqdb_tap_t g_cqdb[$];
  // Queue-stop tap: while g_stop_tap_q names an absolute TX queue (-1: off), the testbench
  // top logs that queue's job grants (txsched -> txdma), charges (txdma -> txsched), job
  // metas taken by txoff, descriptor requests taken by dfetch (txdma -> dfetch), queue
  // operations pushed by qm and error reports taken by qm, each
  // with the core cycle of its accepting edge, so that a test can tell where a stop fell
  // among a large send's segments (observed only, never to predict). Flags and value per
  // kind: TAP_GRANT [0] probe, [1] continuation; TAP_CHARGE [0] hold, [1] seg_more,
  // [2] ctx_rel, value the bytes; TAP_META [0] seg, [1] seg_first, [2] seg_last, [3] seg_end,
  // [4] flush, [5] tso_bad, value the first descriptor's index; TAP_QOP value the operation
  // (ebt_qop_e); TAP_QERR flags the source (TAP_SRC_*), value {cause, index}. Not in the
  // gate-level build.
  localparam int TAP_GRANT = 0;
  localparam int TAP_CHARGE = 1;
  localparam int TAP_META = 2;
  localparam int TAP_QOP = 3;
  localparam int TAP_QERR = 4;
  localparam int TAP_DREQ = 5;
  localparam int TAP_SRC_DFETCH = 0;
  localparam int TAP_SRC_TXDMA = 1;
  localparam int TAP_SRC_CMPL = 2;
  typedef struct packed {
    longint unsigned cyc;
    bit [3:0]        kind;
    bit [7:0]        flags;
    bit [31:0]       val;
  } ebt_stop_tap_t;
  int g_stop_tap_q = -1;
  ebt_stop_tap_t g_stop_tap[$];
  // Stale-selection tap, counted by the testbench top (not in the gate-level build): rxdma's
  // selections dropped before issue as stale while a queue disable's drain still counts
  // frames and granted after that disable (observed only, to count the case). A test that
  // reads it sets g_skip_tap_on.
  bit g_skip_tap_on = 0;
  longint unsigned g_skip_late = 0;

  function automatic void stop_tap_add(int kind, bit [7:0] flags, bit [31:0] val);
    ebt_stop_tap_t t;
    t.cyc   = g_cycle;
    t.kind  = 4'(kind);
    t.flags = flags;
    t.val   = val;
    g_stop_tap.push_back(t);
  endfunction

  // Register offsets of the register map (function region, then PF-reserved region).
  localparam int R_TXDB = 'h000;
  localparam int R_RXDB = 'h004;
  localparam int R_CQDB = 'h008;
  localparam int R_DB_DROPPED = 'h00C;
  localparam int R_QSEL = 'h010;
  localparam int R_Q_RING_LO = 'h014;
  localparam int R_Q_RING_HI = 'h018;
  localparam int R_Q_RING_SIZE = 'h01C;
  localparam int R_Q_CQ_LO = 'h020;
  localparam int R_Q_CQ_HI = 'h024;
  localparam int R_Q_CQ_SIZE = 'h028;
  localparam int R_Q_IRQ = 'h02C;
  localparam int R_Q_OPT = 'h030;
  localparam int R_Q_CTRL = 'h034;
  localparam int R_Q_STATUS = 'h038;
  localparam int R_Q_PROD = 'h03C;
  localparam int R_FN_STATUS = 'h040;
  localparam int R_FN_CTRL = 'h044;
  localparam int R_FN_EVENT_VEC = 'h048;
  localparam int R_MSI_ADDR_LO = 'h100;
  localparam int R_MSI_ADDR_HI = 'h104;
  localparam int R_MSI_DATA = 'h108;
  localparam int R_MSI_CTRL = 'h10C;
  localparam int R_RSS_KEY = 'h200;
  localparam int R_RSS_CTRL = 'h230;
  localparam int R_RSS_COMMIT = 'h234;
  localparam int R_RSS_IND = 'h300;
  localparam int R_STATS_QSEL = 'h400;
  localparam int R_STATS_Q_TX_PKTS_LO = 'h410;
  localparam int R_STATS_Q_TX_BYTES_LO = 'h418;
  localparam int R_STATS_Q_TX_ERRORS_LO = 'h420;
  localparam int R_FSEL = 'h800;
  localparam int R_NUM_FUNC = 'h804;
  localparam int R_FN_TXQ = 'h840;
  localparam int R_FN_RXQ = 'h844;
  localparam int R_FN_STREAM = 'h848;
  localparam int R_FN_CFG = 'h84C;
  localparam int R_FN_FLR = 'h850;
  localparam int R_TXS_RATE = 'h880;  // port p at + 0x20 p
  localparam int R_TXS_BURST = 'h884;
  localparam int R_TXS_WEIGHT = 'h888;
  localparam int R_TXS_PERIOD = 'h890;
  localparam int R_SAV_CTRL = 'h8C0;
  localparam int R_SAV_MAC_LO = 'h8C4;
  localparam int R_SAV_MAC_HI = 'h8C8;
  localparam int R_SAV_VLAN = 'h8E4;
  localparam int R_RX_DEFQ = 'h900;
  localparam int R_RX_MISS = 'h904;
  localparam int R_FILT_MAC_LO = 'h910;
  localparam int R_FILT_MAC_HI = 'h914;
  localparam int R_FILT_MAP_LO = 'h918;
  localparam int R_FILT_MAP_HI = 'h91C;
  localparam int R_FILT_CMD = 'h920;
  localparam int R_RXB_QUOTA = 'h940;
  localparam int R_RXB_POOL = 'h944;
  localparam int R_RXB_POOL_SIZE = 'h948;
  localparam int R_RXB_FREE = 'h94C;

  typedef class ebt_cov;
  typedef class ebt_nic_model;
  typedef class ebt_tx_seg;
  typedef class ebt_tx_expect;
  typedef class ebt_scoreboard;
  typedef class ebt_order_mon;
  typedef class ebt_host_drv;
  typedef class ebt_csum_tap;
  typedef class ebt_env;
  ebt_env g_env;  // the running environment, for the watchdog's report

  `include "ebt_rng.sv"
  `include "ebt_tb_cfg.sv"
  `include "ebt_mem.sv"
  `include "ebt_axi_txn.sv"
  `include "ebt_axi_listener.sv"
  `include "ebt_axi_err_rule.sv"
  `include "ebt_axi_mem_agent.sv"
  `include "ebt_axil_drv.sv"
  `include "ebt_frame.sv"
  `include "ebt_frame_sink.sv"
  `include "ebt_mac_tx_mon.sv"
  `include "ebt_mac_rx_drv.sv"
  `include "ebt_csum.sv"
  `include "ebt_pkt_info.sv"
  `include "ebt_toeplitz.sv"
  `include "ebt_sav_set.sv"
  `include "ebt_fn_state.sv"
  `include "ebt_q_state.sv"
  `include "ebt_filt_entry.sv"
  `include "ebt_em_entry.sv"
  `include "ebt_tun_hdr.sv"
  `include "ebt_tx_expect.sv"
  `include "ebt_tx_count.sv"
  `include "ebt_txs_model.sv"
  `include "ebt_cnt_model.sv"
  `include "ebt_rx_expect.sv"
  `include "ebt_cov.sv"
  `include "ebt_cov_tun.sv"
  `include "ebt_nic_model.sv"
  `include "ebt_tx_seg.sv"
  `include "ebt_pkt_build.sv"
  `include "ebt_scoreboard.sv"
  `include "ebt_irq_chain.sv"
  `include "ebt_order_mon.sv"
  `include "ebt_chunk_list.sv"
  `include "ebt_msi_rec.sv"
  `include "ebt_host_drv.sv"
  `include "ebt_drv_port.sv"
  `include "ebt_env.sv"
  `include "ebt_cnt_check.sv"
  `include "ebt_test_base.sv"
  `include "ebt_test_tx_basic.sv"
  `include "ebt_test_rx_basic.sv"
  `include "ebt_test_csum_example.sv"
  `include "ebt_csum_tap.sv"
  `include "ebt_test_perf_tx.sv"
  `include "ebt_test_perf_tx64.sv"
  `include "ebt_wr_meter.sv"
  `include "ebt_test_perf_rx.sv"
  `include "ebt_test_perf_rx64.sv"
  `include "ebt_test_rx_latency.sv"
  `include "ebt_test_tx_error.sv"
  `include "ebt_test_tx_tso.sv"
  `include "ebt_tso_pkt.sv"
  `include "ebt_test_tx_tso_rand.sv"
  `include "ebt_test_perf_tso.sv"
  `include "ebt_rate_meter.sv"
  `include "ebt_test_tx_rate.sv"
  `include "ebt_frame_clock.sv"
  `include "ebt_test_tx_tso_wait.sv"
  `include "ebt_test_regs_access.sv"
  `include "ebt_req_watch.sv"
  `include "ebt_test_rx_isolation.sv"
  `include "ebt_test_tx_drops.sv"
  `include "ebt_test_reset_traffic.sv"
  `include "ebt_test_drv.sv"
  `include "ebt_test_cmpl_race.sv"
  `include "ebt_test_desc_err.sv"
  `include "ebt_test_rx_dma_err.sv"
  `include "ebt_test_msi.sv"
  `include "ebt_test_mbox.sv"
  `include "ebt_test_port_reset.sv"
  `include "ebt_rxb_model.sv"
  `include "ebt_rxb_lim.sv"
  `include "ebt_rxb_frm.sv"
  `include "ebt_rxb_win.sv"
  `include "ebt_flr_drops.sv"
  `include "ebt_rxb_use.sv"
  `include "ebt_cov_adm.sv"
  `include "ebt_flr_meter.sv"
  `include "ebt_flr_tx_watch.sv"
  `include "ebt_test_isol.sv"
  `include "ebt_fn_traffic.sv"
  `include "ebt_test_flr.sv"
  `include "ebt_test_flr_timeout.sv"
  `include "ebt_test_flr_rx.sv"
  `include "ebt_test_flr_stall.sv"
  `include "ebt_test_flr_random.sv"
  `include "ebt_test_flr_hold.sv"
  `include "ebt_test_flr_pair.sv"
  `include "ebt_test_flr_ring.sv"
  `include "ebt_test_flr_pf.sv"
  `include "ebt_test_flr_txbuf.sv"
  `include "ebt_test_flr_txorder.sv"
  `include "ebt_test_flr_rxq.sv"
  `include "ebt_test_em_regs.sv"
  `include "ebt_test_em_steer.sv"
  `include "ebt_test_rx_quota.sv"
  `include "ebt_test_rx_quota_edge.sv"
  `include "ebt_test_rx_filter.sv"
  `include "ebt_test_db_foreign.sv"
  `include "ebt_test_drv_steer.sv"
  `include "ebt_test_spread.sv"
  `include "ebt_test_rx_limit_change.sv"
  `include "ebt_msi_err_mon.sv"
  `include "ebt_test_msi_err_count.sv"
  `include "ebt_test_core_reset.sv"
  `include "ebt_test_core_reset_base.sv"
  `include "ebt_send_watch.sv"
  `include "ebt_test_core_reset_tso.sv"
  `include "ebt_test_core_reset_twice.sv"
  `include "ebt_burst_meter.sv"
  `include "ebt_test_tx_tso_mix.sv"
  `include "ebt_test_rss_commit.sv"
  `include "ebt_test_q_status.sv"
  `include "ebt_test_rx_nobuf.sv"
  `include "ebt_tun_case.sv"
  `include "ebt_tun_test.sv"
  `include "ebt_test_tun_tx_csum.sv"
  `include "ebt_test_tun_malformed.sv"
  `include "ebt_test_tun_tso.sv"
  `include "ebt_axi_watch.sv"
  `include "ebt_test_tso_fail_reads.sv"
  `include "ebt_old_range_watch.sv"
  `include "ebt_test_tx_disable_caught.sv"
  `include "ebt_test_tso_err_disable.sv"
  `include "ebt_test_rx_udp6_zero.sv"
  `include "ebt_test_tx_ipv6_rthdr.sv"
  `include "ebt_edge_log.sv"
  `include "ebt_test_port_reset_async.sv"
  `include "ebt_test_msi_vec_reset.sv"
  `include "ebt_test_mbox_reset.sv"
  `include "ebt_test_mod_drain.sv"
  `include "ebt_test_drain_busy.sv"
  `include "ebt_test_drain_order.sv"
  `include "ebt_flr_late_watch.sv"
  `include "ebt_test_flr_cmpl_late.sv"
  `include "ebt_test_tso_desc_err.sv"
  `include "ebt_test_rx_flr_dest.sv"
  `include "ebt_test_rx_miss_pf.sv"
  `include "ebt_test_flr_rss_refresh.sv"
  `include "ebt_drain_wr_log.sv"
  `include "ebt_test_drain_stale.sv"
  `include "ebt_tx_stop.sv"
  `include "ebt_stop_log.sv"
  `include "ebt_test_tso_stop_mid.sv"
  `include "ebt_test_tso_stop_race.sv"
  `include "ebt_test_rx_qrange.sv"
  `include "ebt_err_show.sv"
  `include "ebt_test_desc_err_enable.sv"
  `include "ebt_test_rx_desc_err_enable.sv"
  `include "ebt_test_select.sv"
endpackage
