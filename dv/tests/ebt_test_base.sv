// ebt_test_base: common steps of the top-level tests: function and queue setup, corpus
// loading, RX frame injection through the model, waiting for the scoreboard to drain, and
// the final checks. A test extends it and implements run().
class ebt_test_base;
  ebt_env          env;
  string           name;
  longint unsigned max_cycles = 400000;  // drain timeout of wait_done
  bit              cnt_check  = 1;  // compare every counter with the model in finish()

  function new(ebt_env e, string n);
    env  = e;
    name = n;
  endfunction

  virtual task run();
  endtask

  task wait_cycles(int n);
    repeat (n) @(negedge env.axil.vif.clk);
  endtask

  function bit [15:0] stream_of(int f);
    return 16'h0100 + 16'(f);
  endfunction

  // Wait until every predicted frame and completion has been seen.
  task wait_done(longint unsigned limit = 0);
    longint unsigned t0;
    if (limit == 0) limit = max_cycles;
    t0 = g_cycle;
    while (env.sb.pending_tx_frames() + env.sb.pending_tx_cmpl() + env.sb.pending_rx() > 0) begin
      wait_cycles(50);
      if (g_cycle - t0 > limit) begin
        $display("%s: timeout with %0d TX frames, %0d TX completions, %0d RX deliveries pending",
                 name, env.sb.pending_tx_frames(), env.sb.pending_tx_cmpl(), env.sb.pending_rx());
        env.sb.final_check();
        $fatal(1, "%s: timed out after %0d cycles", name, limit);
      end
    end
  endtask

  // Wait until nothing is pending or nothing has progressed for idle_limit cycles; returns
  // the number of predictions still pending (no failure here: the caller reports it).
  task wait_quiet(longint unsigned idle_limit, output int pending);
    int last;
    longint unsigned t_last;
    last   = -1;
    t_last = g_cycle;
    forever begin
      pending = env.sb.pending_tx_frames() + env.sb.pending_tx_cmpl() + env.sb.pending_rx();
      if (pending == 0) return;
      if (pending != last) begin
        last   = pending;
        t_last = g_cycle;
      end
      if (g_cycle - t_last > idle_limit) return;
      wait_cycles(50);
    end
  endtask

  function void random_key(ref byte unsigned key[40]);
    for (int i = 0; i < 40; i++) key[i] = 8'(env.rng.next32());
  endfunction

  // Split the shared RX buffer: half is the common pool, the rest is shared out as
  // guaranteed quotas among the listed functions; each may use the whole pool, or with
  // share_pool only its share of it.
  task rx_buffer_split(int funcs[$], bit share_pool = 0);
    int cells;
    cells = int'(ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(env.cfg.cfg_sel)).rxbuf_bytes /
                 ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(env.cfg.cfg_sel)).rx_cell_bytes);
    // share_pool: each function may use only its share of the common pool (isolation).
    env.host.pf_rx_buffer(cells / 2, cells / 2 / funcs.size(),
                          share_pool ? cells / 2 / funcs.size() : cells / 2, funcs);
  endtask

  // Function f: RSS over its first n RX queues with a random key and table.
  task rss_spread(int f, int n);
    byte unsigned key[40];
    int ind[128];
    random_key(key);
    for (int i = 0; i < 128; i++)
      ind[i] = (i < int'(env.cfg.rss_table)) ? int'(env.rng.range(0, n - 1)) : 0;
    for (int i = 0; i < n && i < int'(env.cfg.rss_table); i++) ind[i] = i;  // every queue used
    env.host.set_rss(f, key, ind, 1);
  endtask

  // Frames port p's RX FIFO dropped for want of room: STATS_PORT_DROPS[p] of the register map,
  // read on the PF page, low word first.
  task read_port_fifo_drops(int p, output longint unsigned v);
    bit [31:0] lo;
    bit [31:0] hi;
    env.host.reg_rd(0, int'(ebt_regmap_pkg::REG_STATS_PORT_DROPS_LO) + 8 * p, lo);
    env.host.reg_rd(0, int'(ebt_regmap_pkg::REG_STATS_PORT_DROPS_HI) + 8 * p, hi);
    v = {hi, lo};
  endtask

  // Read and print the RX FIFO drops of every port; returns their sum. The core side drains
  // the port FIFO faster than the line (integration page, "Ports"), so a test under traffic
  // at no more than the line rate expects zero.
  task port_fifo_drops(output longint unsigned total);
    longint unsigned v;
    total = 0;
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      read_port_fifo_drops(p, v);
      $display("%s: port %0d: %0d RX FIFO drops (STATS_PORT_DROPS)", name, p, v);
      total += v;
    end
  endtask

  // Predict a received frame's deliveries, then queue it on the MAC of port p.
  function void send_rx(ebt_frame fr, int p);
    ebt_rx_expect xs[$];
    fr.port = p;
    env.model.predict_rx(fr, xs);
    foreach (xs[i]) env.sb.add_rx(xs[i]);
    env.mac_rx[p].send(fr);
  endfunction

  // Corpus format: '#' comment lines; else "<name> <mac_error 0|1> <hex bytes>".
  function void load_corpus(string path, ref ebt_frame q[$]);
    int fd;
    string line;
    string nm;
    string hx;
    int er;
    int fl;
    int e3;
    int e4;
    int nf;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s: cannot open corpus %s (+corpus=...)", name, path);
    while (!$feof(
      fd
    )) begin
      ebt_frame f;
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 3 || line[0] == "#") continue;
      nf = $sscanf(line, "%s %d %s %h %d %d", nm, er, hx, fl, e3, e4);
      if (nf < 3) continue;
      f           = new();
      f.name      = nm;
      f.err       = er[0];
      f.has_exp   = (nf == 6);
      f.exp_flags = 16'(fl);
      f.exp_l3    = e3;
      f.exp_l4    = e4;
      for (int i = 0; i + 1 < hx.len(); i += 2) f.data.push_back(8'(hx.substr(i, i + 1).atohex()));
      q.push_back(f);
    end
    $fclose(fd);
    if (q.size() == 0) $fatal(1, "%s: corpus %s is empty", name, path);
  endfunction

  // The model's RX flags and types must agree with the corpus' independent computation.
  function void check_model_vs_corpus(ebt_frame f);
    ebt_pkt_info p;
    bit [15:0] fl;
    if (!f.has_exp) return;
    p  = ebt_pkt_info::parse(f.data);
    fl = ebt_nic_model::rx_flags(f.data, f.err, p, env.cfg.max_frame);
    if (fl != f.exp_flags || p.l3_type != f.exp_l3 || p.l4_type != f.exp_l4)
      $fatal(
        1,
        "%s: model and corpus disagree on '%s': flags %04h/%04h l3 %0d/%0d l4 %0d/%0d",
        name,
        f.name,
        fl,
        f.exp_flags,
        p.l3_type,
        f.exp_l3,
        p.l4_type,
        f.exp_l4
      );
  endfunction

  // Final checks common to every test, the statistics counters against the model included
  // (a test that cannot predict them clears cnt_check and says why).
  virtual task finish();
    ebt_cnt_check cc;
    env.sb.final_check();
    if (env.sb.n_errors != 0) $fatal(1, "%s: %0d scoreboard errors", name, env.sb.n_errors);
    if (cnt_check) begin
      cc = new(env, name);
      cc.run();
    end
    $display("%s: %0d AXI reads, %0d writes, %0d error responses injected; %0d completions %s",
             name, env.axi.n_rd, env.axi.n_wr, env.axi.n_err_resp, env.omon.n_cq_checked,
             "checked for ordering");
    $display("%s: %0d MSIs checked, %0d of them against the armings of their queues, %0d %s", name,
             env.omon.n_msi_checked, env.omon.n_arm_checked, env.omon.n_fire_checked,
             "against the firing rule");
  endtask
endclass
