// ebt_test_select: returns the test named by +test=NAME.
function automatic ebt_test_base ebt_test_select(string name, ebt_env env);
  ebt_test_tx_basic      t_tx_basic;
  ebt_test_rx_basic      t_rx_basic;
  ebt_test_csum_example  t_csum_example;
  ebt_test_perf_tx       t_perf_tx;
  ebt_test_perf_rx       t_perf_rx;
  ebt_test_perf_rx64     t_perf_rx64;
  ebt_test_perf_tx64     t_perf_tx64;
  ebt_test_rx_latency    t_rx_latency;
  ebt_test_tx_error      t_tx_error;
  ebt_test_tx_tso        t_tx_tso;
  ebt_test_regs_access   t_regs_access;
  ebt_test_flr           t_flr;
  ebt_test_rx_isolation  t_rx_isolation;
  ebt_test_tx_drops      t_tx_drops;
  ebt_test_reset_traffic t_reset_traffic;
  ebt_test_tx_tso_rand   t_tx_tso_rand;
  ebt_test_perf_tso      t_perf_tso;
  ebt_test_tx_tso_wait   t_tx_tso_wait;
  ebt_test_tx_rate       t_tx_rate;
  ebt_test_drv           t_drv;
  ebt_test_cmpl_race     t_cmpl_race;
  ebt_test_desc_err      t_desc_err;
  ebt_test_rx_dma_err    t_rx_dma_err;
  ebt_test_msi           t_msi;
  ebt_test_mbox          t_mbox;
  ebt_test_port_reset    t_port_reset;
  ebt_test_flr_timeout   t_flr_timeout;
  ebt_test_flr_rx        t_flr_rx;
  ebt_test_flr_stall     t_flr_stall;
  ebt_test_flr_random    t_flr_random;
  ebt_test_rx_quota      t_rx_quota;
  ebt_test_rx_quota_edge t_rx_quota_edge;
  ebt_test_rx_filter     t_rx_filter;
  ebt_test_db_foreign    t_db_foreign;
  ebt_test_drv_steer     t_drv_steer;
  ebt_test_spread        t_spread;
  case (name)
    "tx_basic": begin
      t_tx_basic = new(env);
      return t_tx_basic;
    end
    "rx_basic": begin
      t_rx_basic = new(env);
      return t_rx_basic;
    end
    "csum_example": begin
      t_csum_example = new(env);
      return t_csum_example;
    end
    "perf_tx": begin
      t_perf_tx = new(env);
      return t_perf_tx;
    end
    "perf_rx": begin
      t_perf_rx = new(env);
      return t_perf_rx;
    end
    "perf_rx64": begin
      t_perf_rx64 = new(env);
      return t_perf_rx64;
    end
    "perf_tx64": begin
      t_perf_tx64 = new(env);
      return t_perf_tx64;
    end
    "rx_latency": begin
      t_rx_latency = new(env);
      return t_rx_latency;
    end
    "tx_error": begin
      t_tx_error = new(env);
      return t_tx_error;
    end
    "tx_tso": begin
      t_tx_tso = new(env);
      return t_tx_tso;
    end
    "regs_access": begin
      t_regs_access = new(env);
      return t_regs_access;
    end
    "flr": begin
      t_flr = new(env);
      return t_flr;
    end
    "rx_isolation": begin
      t_rx_isolation = new(env);
      return t_rx_isolation;
    end
    "tx_drops": begin
      t_tx_drops = new(env);
      return t_tx_drops;
    end
    "reset_traffic": begin
      t_reset_traffic = new(env);
      return t_reset_traffic;
    end
    "tx_tso_rand": begin
      t_tx_tso_rand = new(env);
      return t_tx_tso_rand;
    end
    "tx_tso_wait": begin
      t_tx_tso_wait = new(env);
      return t_tx_tso_wait;
    end
    "perf_tso": begin
      t_perf_tso = new(env);
      return t_perf_tso;
    end
    "tx_rate": begin
      t_tx_rate = new(env);
      return t_tx_rate;
    end
    "drv_steer": begin
      t_drv_steer = new(env);
      return t_drv_steer;
    end
    "drv": begin
      t_drv = new(env);
      return t_drv;
    end
    "cmpl_race": begin
      t_cmpl_race = new(env);
      return t_cmpl_race;
    end
    "desc_err": begin
      t_desc_err = new(env);
      return t_desc_err;
    end
    "rx_dma_err": begin
      t_rx_dma_err = new(env);
      return t_rx_dma_err;
    end
    "msi": begin
      t_msi = new(env);
      return t_msi;
    end
    "mbox": begin
      t_mbox = new(env);
      return t_mbox;
    end
    "port_reset": begin
      t_port_reset = new(env);
      return t_port_reset;
    end
    "flr_timeout": begin
      t_flr_timeout = new(env);
      return t_flr_timeout;
    end
    "flr_rx": begin
      t_flr_rx = new(env);
      return t_flr_rx;
    end
    "flr_stall": begin
      t_flr_stall = new(env);
      return t_flr_stall;
    end
    "flr_random": begin
      t_flr_random = new(env);
      return t_flr_random;
    end
    "flr_hold": begin
      ebt_test_flr_hold t;
      t = new(env);
      return t;
    end
    "flr_pair": begin
      ebt_test_flr_pair t;
      t = new(env);
      return t;
    end
    "flr_ring": begin
      ebt_test_flr_ring t;
      t = new(env);
      return t;
    end
    "flr_pf": begin
      ebt_test_flr_pf t;
      t = new(env);
      return t;
    end
    "em_regs": begin
      ebt_test_em_regs t;
      t = new(env);
      return t;
    end
    "em_steer": begin
      ebt_test_em_steer t;
      t = new(env);
      return t;
    end
    "flr_txbuf": begin
      ebt_test_flr_txbuf t;
      t = new(env);
      return t;
    end
    "flr_txorder": begin
      ebt_test_flr_txorder t;
      t = new(env);
      return t;
    end
    "flr_rxq": begin
      ebt_test_flr_rxq t;
      t = new(env);
      return t;
    end
    "rx_quota": begin
      t_rx_quota = new(env);
      return t_rx_quota;
    end
    "rx_quota_edge": begin
      t_rx_quota_edge = new(env);
      return t_rx_quota_edge;
    end
    "rx_limit_change": begin
      ebt_test_rx_limit_change t;
      t = new(env);
      return t;
    end
    "msi_err_count": begin
      ebt_test_msi_err_count t;
      t = new(env);
      return t;
    end
    "rx_filter": begin
      t_rx_filter = new(env);
      return t_rx_filter;
    end
    "db_foreign": begin
      t_db_foreign = new(env);
      return t_db_foreign;
    end
    "spread": begin
      t_spread = new(env);
      return t_spread;
    end
    "core_reset": begin
      ebt_test_core_reset t;
      t = new(env);
      return t;
    end
    "core_reset_tso": begin
      ebt_test_core_reset_tso t;
      t = new(env);
      return t;
    end
    "core_reset_twice": begin
      ebt_test_core_reset_twice t;
      t = new(env);
      return t;
    end
    "tx_tso_mix": begin
      ebt_test_tx_tso_mix t;
      t = new(env);
      return t;
    end
    "rss_commit": begin
      ebt_test_rss_commit t;
      t = new(env);
      return t;
    end
    "q_status": begin
      ebt_test_q_status t;
      t = new(env);
      return t;
    end
    "rx_nobuf": begin
      ebt_test_rx_nobuf t;
      t = new(env);
      return t;
    end
    "tun_tx_csum": begin
      ebt_test_tun_tx_csum t;
      t = new(env);
      return t;
    end
    "tun_malformed": begin
      ebt_test_tun_malformed t;
      t = new(env);
      return t;
    end
    "tun_tso": begin
      ebt_test_tun_tso t;
      t = new(env);
      return t;
    end
    "tso_fail_reads": begin
      ebt_test_tso_fail_reads t;
      t = new(env);
      return t;
    end
    "tso_err_disable": begin
      ebt_test_tso_err_disable t;
      t = new(env);
      return t;
    end
    "tso_stop_mid": begin
      ebt_test_tso_stop_mid t;
      t = new(env);
      return t;
    end
    "tso_stop_race": begin
      ebt_test_tso_stop_race t;
      t = new(env);
      return t;
    end
    "tx_disable_caught": begin
      ebt_test_tx_disable_caught t;
      t = new(env);
      return t;
    end
    "rx_udp6_zero": begin
      ebt_test_rx_udp6_zero t;
      t = new(env);
      return t;
    end
    "tx_ipv6_rthdr": begin
      ebt_test_tx_ipv6_rthdr t;
      t = new(env);
      return t;
    end
    "port_reset_async": begin
      ebt_test_port_reset_async t;
      t = new(env);
      return t;
    end
    "msi_vec_reset": begin
      ebt_test_msi_vec_reset t;
      t = new(env);
      return t;
    end
    "mbox_reset": begin
      ebt_test_mbox_reset t;
      t = new(env);
      return t;
    end
    "mod_drain": begin
      ebt_test_mod_drain t;
      t = new(env);
      return t;
    end
    "drain_busy": begin
      ebt_test_drain_busy t;
      t = new(env);
      return t;
    end
    "drain_order": begin
      ebt_test_drain_order t;
      t = new(env);
      return t;
    end
    "flr_cmpl_late": begin
      ebt_test_flr_cmpl_late t;
      t = new(env);
      return t;
    end
    "tso_desc_err": begin
      ebt_test_tso_desc_err t;
      t = new(env);
      return t;
    end
    "rx_flr_dest": begin
      ebt_test_rx_flr_dest t;
      t = new(env);
      return t;
    end
    "rx_miss_pf": begin
      ebt_test_rx_miss_pf t;
      t = new(env);
      return t;
    end
    "flr_rss_refresh": begin
      ebt_test_flr_rss_refresh t;
      t = new(env);
      return t;
    end
    "drain_stale": begin
      ebt_test_drain_stale t;
      t = new(env);
      return t;
    end
    "rx_qrange": begin
      ebt_test_rx_qrange t;
      t = new(env);
      return t;
    end
    "desc_err_enable": begin
      ebt_test_desc_err_enable t;
      t = new(env);
      return t;
    end
    "rx_desc_err_enable": begin
      ebt_test_rx_desc_err_enable t;
      t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
