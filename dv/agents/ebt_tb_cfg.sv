// ebt_tb_cfg: run-time view of the configuration under test, derived from ebt_cfg_pkg, plus
// the line rate and clock figures the agents need.
class ebt_tb_cfg;
  int unsigned cfg_sel;
  int unsigned num_ports;
  int unsigned beat_bytes;
  int unsigned num_func;
  int unsigned num_txq;
  int unsigned num_rxq;
  int unsigned rss_table;
  int unsigned max_frame;
  int unsigned rx_trunc;  // an oversize RX frame is delivered cut to this many bytes
  int unsigned line_gbps;  // 100 on Dual, 25 on Compact
  real         port_period_ns;  // 3.2 ns (312.5 MHz)
  real         core_period_ns;  // 2.0 ns (500 MHz)

  function new(int unsigned sel);
    ebt_cfg_pkg::ebt_cfg_t c;
    cfg_sel        = sel;
    c              = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(sel));
    num_ports      = c.num_ports;
    beat_bytes     = c.data_w / 8;
    num_func       = c.num_func;
    num_txq        = c.num_txq;
    num_rxq        = c.num_rxq;
    rss_table      = c.rss_table;
    max_frame      = c.max_frame_bytes;
    rx_trunc       = 1536;  // host interface, RX completion: the reservation of a maximum frame
    line_gbps      = (sel == 1) ? 25 : 100;
    port_period_ns = 3.2;
    core_period_ns = 2.0;
  endfunction

  // Line-rate bytes per port clock (40 at 100 Gb/s, 10 at 25 Gb/s).
  function int unsigned line_bytes_per_port_clk();
    return int'(real'(line_gbps) * port_period_ns / 8.0);
  endfunction
endclass
