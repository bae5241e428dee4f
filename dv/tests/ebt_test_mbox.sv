// ebt_test_mbox: constrained-random mailbox sequences in both directions under traffic.
// Functions 1..n (n = 7 on Dual, 3 on Compact) and the PF exchange 16-word messages at random:
// a sender writes its words and sends; while its previous message is unread (busy) its word
// writes are dropped and the send is ignored, so no message is ever overwritten unread; a
// receiver checks the valid and busy bits (MBOX_CTRL, MBOX_PF_CTRL, FN_STATUS[3],
// MBOX_PF_PEND_LO/HI) against a model of the unit page's protocol, reads the words, compares
// them with the message as sent and acknowledges. Every accepted send must be followed by an
// event MSI of the receiver (PF: its event vector; function: its own) issued after the send.
// Meanwhile function 1 sends TX packets and receives RX frames, checked as usual, and its TX
// packet counter is read at random (low word, then high) between the consumed and the posted
// packet counts, never decreasing.
class ebt_test_mbox extends ebt_test_base;
  localparam int MBOX_CTRL = 'h05C;
  localparam int MBOX_OUT = 'h080;
  localparam int MBOX_IN = 'h0C0;
  localparam int MBOX_PF_CTRL = 'h854;
  localparam int MBOX_PF_PEND_LO = 'h858;
  localparam int MBOX_PF_PEND_HI = 'h85C;
  localparam int MBOX_PF_OUT = 'h980;
  localparam int MBOX_PF_IN = 'h9C0;
  localparam int PF_VEC = 2;
  localparam int FN_VEC = 3;

  bit up_valid[int];  // function -> message to the PF waiting
  bit [31:0] up_words[int][16];
  bit dn_valid[int];  // PF -> function message waiting
  bit [31:0] dn_words[int][16];
  int nf;
  int n_sent = 0;
  int n_dropped = 0;
  int n_recv = 0;
  bit traffic_on = 1;
  int n_posted = 0;  // TX packets of function 1 posted
  longint unsigned last_cnt = 0;
  int n_cnt_reads = 0;

  function new(ebt_env e);
    super.new(e, "mbox");
  endfunction

  // An event MSI of function f's event vector v issued at or after cycle c.
  task wait_event(int f, int v, longint c, string what);
    int t;
    t = 0;
    forever begin
      for (int i = env.host.msis.size() - 1; i >= 0; i--) begin
        ebt_msi_rec r;
        r = env.host.msis[i];
        if (r.func == f && r.vector == v && longint'(r.cycle) >= c) return;
      end
      wait_cycles(10);
      if (++t > 100)
        $fatal(1, "%s: no event MSI of function %0d after %s at %0d", name, f, what, c);
    end
  endtask

  task send(int f, bit from_pf);
    bit [31:0] w[16];
    bit busy;
    int page;
    longint c;
    page = from_pf ? 0 : f;
    busy = from_pf ? dn_valid[f] : up_valid[f];
    foreach (w[i]) w[i] = env.rng.next32();
    if (from_pf) env.host.reg_wr(0, R_FSEL, 32'(f));
    // A busy sender sometimes writes only a few words: all must be dropped.
    for (int i = 0; i < 16; i++)
      if (!busy || env.rng.chance(30))
        env.host.reg_wr(page, (from_pf ? MBOX_PF_OUT : MBOX_OUT) + 4 * i, w[i]);
    env.host.reg_wr(page, from_pf ? MBOX_PF_CTRL : MBOX_CTRL, 32'h1);
    c = longint'(env.axil.last_wr_cycle);
    if (busy) begin
      n_dropped++;
      return;
    end
    n_sent++;
    if (from_pf) begin
      dn_valid[f] = 1;
      dn_words[f] = w;
      wait_event(f, FN_VEC, c, "a PF send");
    end else begin
      up_valid[f] = 1;
      up_words[f] = w;
      wait_event(0, PF_VEC, c, "a function send");
    end
  endtask

  task recv(int f, bit at_pf);
    bit [31:0] ctl;
    bit [31:0] st;
    bit [31:0] v;
    bit valid;
    bit busy;
    int page;
    page  = at_pf ? 0 : f;
    valid = at_pf ? up_valid[f] : dn_valid[f];
    busy  = at_pf ? dn_valid[f] : up_valid[f];
    if (at_pf) env.host.reg_wr(0, R_FSEL, 32'(f));
    env.host.reg_rd(page, at_pf ? MBOX_PF_CTRL : MBOX_CTRL, ctl);
    if (ctl[8] != valid || ctl[1] != busy)
      $fatal(
        1,
        "%s: %s control of function %0d reads %08h, expected valid %0d busy %0d",
        name,
        at_pf ? "MBOX_PF_CTRL" : "MBOX_CTRL",
        f,
        ctl,
        valid,
        busy
      );
    if (!at_pf) begin
      env.host.reg_rd(f, R_FN_STATUS, st);
      if (st[3] != valid)
        $fatal(1, "%s: FN_STATUS %08h of function %0d, mailbox valid %0d", name, st, f, valid);
    end
    if (!valid) return;
    for (int i = 0; i < 16; i++) begin
      bit [31:0] exp;
      exp = at_pf ? up_words[f][i] : dn_words[f][i];
      env.host.reg_rd(page, (at_pf ? MBOX_PF_IN : MBOX_IN) + 4 * i, v);
      if (v != exp)
        $fatal(
          1,
          "%s: word %0d of the message %s function %0d: %08h, sent %08h",
          name,
          i,
          at_pf ? "from" : "to",
          f,
          v,
          exp
        );
    end
    env.host.reg_wr(page, at_pf ? MBOX_PF_CTRL : MBOX_CTRL, 32'h200);
    if (at_pf) up_valid[f] = 0;
    else dn_valid[f] = 0;
    n_recv++;
  endtask

  task check_pend();
    bit [31:0] lo;
    bit [31:0] hi;
    bit [63:0] exp;
    exp = 0;
    for (int f = 1; f <= nf; f++) exp[f] = up_valid[f];
    env.host.reg_rd(0, MBOX_PF_PEND_LO, lo);
    env.host.reg_rd(0, MBOX_PF_PEND_HI, hi);
    if ({hi, lo} != exp) $fatal(1, "%s: MBOX_PF_PEND %08h_%08h, expected %016h", name, hi, lo, exp);
  endtask

  // Function 1's TX packet counter read under traffic, low word then high: never below the
  // packets whose completions were consumed, never above those posted, never decreasing.
  task read_tx_counter();
    bit [31:0] lo;
    bit [31:0] hi;
    longint unsigned v;
    longint unsigned done_n;
    env.host.reg_rd(1, 'h450, lo);
    env.host.reg_rd(1, 'h454, hi);
    v      = {hi, lo};
    done_n = env.sb.cnt.fn_get(1, ebt_cnt_model::C_TX_PKTS);
    if (v < done_n || v > longint'(n_posted) || v < last_cnt)
      $fatal(
        1,
        "%s: function 1 TX packets read %0d under traffic (%0d consumed, %0d posted, %0d %s)",
        name,
        v,
        done_n,
        n_posted,
        last_cnt,
        "read before"
      );
    last_cnt = v;
    n_cnt_reads++;
  endtask

  // Background traffic of function 1.
  task traffic(ebt_q_state tq);
    int k;
    k = 0;
    while (traffic_on) begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      ebt_frame fr = new();
      d0     = '0;
      b.udp  = 1;
      b.src4 = 32'h0A0A_0000 | 32'(k);
      for (int i = 0; i < int'(env.rng.range(20, 800)); i++) pay.push_back(8'(env.rng.next32()));
      b.build(pkt, pay, env.rng);
      env.host.tx_post(tq, pkt, d0, 1, $sformatf("mbox_tx%0d", k));
      n_posted++;
      env.host.tx_doorbell(tq);
      fr.data = pkt;
      fr.name = $sformatf("mbox_rx%0d", k);
      send_rx(fr, k % int'(env.cfg.num_ports));
      k++;
      wait_cycles(int'(env.rng.range(100, 600)));
    end
  endtask

  virtual task run();
    ebt_q_state tq;
    ebt_q_state rq;
    int steps;
    if (!$value$plusargs("steps=%d", steps)) steps = 200;
    nf = (env.cfg.num_func > 8) ? 7 : int'(env.cfg.num_func) - 1;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    for (int f = 1; f <= nf; f++) begin
      env.host.pf_assign(f, f, 1, f, 1, stream_of(f));
      env.host.msi_setup(f, FN_VEC);
      env.host.reg_wr(f, R_FN_EVENT_VEC, 32'(FN_VEC));
      up_valid[f] = 0;
      dn_valid[f] = 0;
    end
    env.host.msi_setup(0, PF_VEC);
    env.host.reg_wr(0, R_FN_EVENT_VEC, 32'(PF_VEC));
    env.host.msi_setup(1, 0);
    rx_buffer_split('{1});
    env.host.pf_set_defq(1, 0);
    env.host.pf_filter_add(48'h02_00_00_00_00_01, 0, 0, 64'h2);
    env.host.q_setup(1, 0, 0, 6, 6, 0, 0, 1, 2, tq);
    env.host.q_setup(1, 0, 1, 6, 6, 11, 0, 1, 2, rq);
    env.host.rx_post(rq, 64);
    env.host.rx_doorbell(rq);
    fork
      env.host.poll_loop();
      traffic(tq);
    join_none
    // Receive side first: no message anywhere, pending bitmap empty.
    check_pend();
    for (int s = 0; s < steps; s++) begin
      int f;
      f = int'(env.rng.range(1, nf));
      case (env.rng.range(
        0, 5
      ))
        0: send(f, 0);
        1: send(f, 1);
        2: recv(f, 1);
        3: recv(f, 0);
        4: read_tx_counter();
        default: check_pend();
      endcase
    end
    for (int f = 1; f <= nf; f++) begin
      recv(f, 1);
      recv(f, 0);
    end
    check_pend();
    traffic_on = 0;
    $display("%s: %0d messages sent and received, %0d sends while busy ignored, %0d %s", name,
             n_sent, n_dropped, n_cnt_reads, "counter reads under traffic");
    if (n_sent < 10 || n_dropped == 0 || n_recv != n_sent)
      $fatal(
        1,
        "%s: too few cases (%0d sent, %0d received, %0d ignored)",
        name,
        n_sent,
        n_recv,
        n_dropped
      );
    wait_cycles(1000);
    wait_done();
    finish();
  endtask
endclass
