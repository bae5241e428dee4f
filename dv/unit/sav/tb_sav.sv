// tb_sav: unit test of ebt_txoff_sav (source address check table and its register target).
// Function: random register writes and reads of 0x8C0-0x8FF (every table register, the
//           unmapped words of the range, random strobes) against a model typed from the
//           register map; random lookups on every port, checked against the model with the
//           exact latency SAV_LAT and the hold of the answer between lookups; phases with a
//           lookup on every port in every cycle during back-to-back register traffic on the
//           looked-up functions, so that the cycle in which a write takes effect is checked
//           both ways; reset state (every register and every lookup zero) after the first reset
//           and after a reset in the middle of traffic. The model applies a write in the cycle
//           of its answer: a lookup made up to that cycle expects the old entry, a lookup from
//           the next cycle the new one (interface specification, source address check).
// Latency:  test only. Plusargs: +seed=N (default 1), +ops=N register accesses per phase.
// Handshakes: drives the register bus (valid held until ready) and the lookup requests.
module tb_sav;

  import ebt_pkg::*;
  import ebt_cfg_pkg::*;

  parameter int unsigned CfgSel = 0;
  localparam ebt_cfg_t Cfg = cfg_of(ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned Lat = 2;  // SAV_LAT of the interface specification

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                        req_valid;
  logic                        req_ready;
  ebt_reg_req_t                req;
  logic                        rsp_valid;
  ebt_reg_rsp_t                rsp;
  logic                        lk_valid  [NumPorts];
  logic           [FUNC_W-1:0] lk_func   [NumPorts];
  ebt_sav_entry_t              lk_rsp    [NumPorts];

  ebt_txoff_sav #(
    .Cfg(Cfg)
  ) dut (
    .core_clk           (clk),
    .core_rst_n         (rst_n),
    .regs_sav_req_valid (req_valid),
    .regs_sav_req_ready (req_ready),
    .regs_sav_req       (req),
    .sav_regs_rsp_valid (rsp_valid),
    .sav_regs_rsp       (rsp),
    .txoff_sav_req_valid(lk_valid),
    .txoff_sav_req_func (lk_func),
    .sav_txoff_rsp      (lk_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Model, typed from the register map: per function the 13 register words, each kept with
  // the bits its fields define (RW, reset zero).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NumWords = 13;  // CTRL, 4 x (MAC_LO, MAC_HI), 4 x VLAN

  logic [31:0] m_word[NumFunc][NumWords];

  // Word index of a table register offset, or -1 for an offset of the range without one.
  function automatic int word_of(int unsigned ofs);
    if (ofs == 'h8C0) return 0;
    for (int i = 0; i < 4; i++) begin
      if (ofs == 'h8C4 + 8 * i) return 1 + 2 * i;
      if (ofs == 'h8C8 + 8 * i) return 2 + 2 * i;
      if (ofs == 'h8E4 + 4 * i) return 9 + i;
    end
    return -1;
  endfunction

  // Bits defined by the fields of each register.
  function automatic logic [31:0] mask_of(int w);
    if (w == 0) return 32'h0000_0003;  // SAV_CTRL: [0] check, [1] untagged allowed
    if (w >= 9) return 32'h8000_0FFF;  // SAV_VLAN: [31] valid, [11:0] VLAN ID
    if (w % 2 == 1) return 32'hFFFF_FFFF;  // SAV_MAC_LO: MAC [31:0]
    return 32'h8000_FFFF;  // SAV_MAC_HI: [31] valid, [15:0] MAC [47:32]
  endfunction

  function automatic ebt_sav_entry_t entry_of(int f);
    ebt_sav_entry_t e;
    e             = '0;
    e.enable      = m_word[f][0][0];
    e.untagged_ok = m_word[f][0][1];
    for (int i = 0; i < 4; i++) begin
      e.mac[i]        = {m_word[f][2+2*i][15:0], m_word[f][1+2*i]};
      e.mac_valid[i]  = m_word[f][2+2*i][31];
      e.vlan_valid[i] = m_word[f][9+i][31];
      e.vlan_id[i]    = m_word[f][9+i][11:0];
    end
    return e;
  endfunction

  function automatic void model_clear();
    for (int f = 0; f < NumFunc; f++) begin
      for (int w = 0; w < NumWords; w++) m_word[f][w] = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------------------
  int     errors = 0;
  longint cyc = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Register requests taken and not yet answered (one at a time by the unit's contract, but
  // the queue lets the test report a violation instead of losing it).
  bit             req_took = 0;  // the request was taken at the last rising edge
  ebt_reg_req_t   open_req                                                       [       $];
  longint         open_cyc                                                       [       $];
  int unsigned    n_wr_map = 0;
  int unsigned    n_wr_unmap = 0;
  int unsigned    n_rd_map = 0;
  int unsigned    n_rd_nz = 0;
  int unsigned    n_rd_unmap = 0;
  int unsigned    n_lookups = 0;
  int unsigned    n_lk_nz = 0;
  int unsigned    n_edge_old = 0;
  int unsigned    n_edge_new = 0;

  // Last write answered per function, for the boundary counters: cycle and entry before it.
  longint         last_wr_cyc                                                    [ NumFunc];
  ebt_sav_entry_t last_wr_old                                                    [ NumFunc];

  // Lookups in flight per port: due cycle, expected entry; the answer held by the port.
  longint         lk_due                                                         [NumPorts] [$];
  ebt_sav_entry_t lk_exp                                                         [NumPorts] [$];
  ebt_sav_entry_t lk_cur                                                         [NumPorts];
  bit             lk_cur_set                                                     [NumPorts];

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;
      // 1. Lookups sampled at this edge see the table before this cycle's answer.
      for (int p = 0; p < NumPorts; p++) begin
        if (lk_valid[p]) begin
          int             f;
          ebt_sav_entry_t e;
          f = int'(lk_func[p]);
          e = entry_of(f);
          lk_due[p].push_back(cyc + Lat);
          lk_exp[p].push_back(e);
          n_lookups++;
          if (e != '0) n_lk_nz++;
          if (last_wr_cyc[f] == cyc - 1 && e != last_wr_old[f]) n_edge_new++;
        end
      end
      // 2. Answers: the head request; a write changes the model from the next cycle.
      if (rsp_valid) begin
        if (open_req.size() == 0) begin
          fail("answer without an open request");
        end else begin
          ebt_reg_req_t r;
          longint       t0;
          int           w;
          int           f;
          r  = open_req.pop_front();
          t0 = open_cyc.pop_front();
          f  = int'(r.func);
          w  = word_of(int'(r.addr));
          if (cyc - t0 != 2) fail($sformatf("answer %0d cycles after acceptance", cyc - t0));
          if (rsp.err) fail("answer with err");
          if (r.wr) begin
            if (rsp.rdata != 0) fail("write answered with nonzero data");
            if (w >= 0) begin
              last_wr_old[f] = entry_of(f);
              last_wr_cyc[f] = cyc;
              m_word[f][w]   = r.wdata & mask_of(w);
              // A lookup of f in this cycle expected the old entry (step 1).
              for (int p = 0; p < NumPorts; p++) begin
                if (lk_valid[p] && int'(lk_func[p]) == f && entry_of(f) != last_wr_old[f]) begin
                  n_edge_old++;
                end
              end
            end
          end else begin
            logic [31:0] e;
            e = (w >= 0) ? m_word[f][w] : 32'h0;
            if (rsp.rdata != e) begin
              fail($sformatf("read f%0d %h: %h, expected %h", f, r.addr, rsp.rdata, e));
            end
            if (e != 0) n_rd_nz++;
          end
        end
      end
      // 3. Requests taken at this edge.
      if (req_valid && req_ready) begin
        int w;
        req_took = 1;
        if (open_req.size() != 0) fail("request taken while another is open");
        open_req.push_back(req);
        open_cyc.push_back(cyc);
        w = word_of(int'(req.addr));
        if (req.wr && w >= 0) n_wr_map++;
        if (req.wr && w < 0) n_wr_unmap++;
        if (!req.wr && w >= 0) n_rd_map++;
        if (!req.wr && w < 0) n_rd_unmap++;
      end
      // 4. Lookup answers due at this edge, and the hold between them.
      for (int p = 0; p < NumPorts; p++) begin
        if (lk_due[p].size() != 0 && lk_due[p][0] == cyc) begin
          void'(lk_due[p].pop_front());
          lk_cur[p]     = lk_exp[p].pop_front();
          lk_cur_set[p] = 1;
        end
        if (lk_cur_set[p] && lk_rsp[p] !== lk_cur[p]) begin
          fail($sformatf("port %0d lookup:\n got %p\n exp %p", p, lk_rsp[p], lk_cur[p]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus: register requests and lookups change at the falling edge
  // ---------------------------------------------------------------------------------------
  int unsigned reg_pct;  // chance of a new register request in an idle cycle
  int unsigned lk_pct;  // chance of a lookup per port and cycle
  int unsigned hot_pct;  // chance that a function is taken from the hot set
  int hot[3];
  ebt_reg_req_t dir_q[$];  // directed requests, before random ones
  bit rnd_on;

  function automatic int pick_func();
    if ($urandom_range(99) < hot_pct) return hot[$urandom_range(2)];
    return $urandom_range(NumFunc - 1);
  endfunction

  function automatic int unsigned pick_ofs();
    int unsigned k;
    k = $urandom_range(15);
    if (k < 13) begin
      if (k == 0) return 'h8C0;
      if (k <= 8) return (k % 2 == 1) ? 'h8C4 + 8 * ((k - 1) / 2) : 'h8C8 + 8 * ((k - 2) / 2);
      return 'h8E4 + 4 * (k - 9);
    end
    return 'h8F4 + 4 * (k - 13);
  endfunction

  function automatic ebt_reg_req_t rand_req();
    ebt_reg_req_t r;
    r       = '0;
    r.wr    = ($urandom_range(1) == 0);
    r.pf    = 1'b1;
    r.func  = FUNC_W'(pick_func());
    r.addr  = REG_OFS_W'(pick_ofs());
    // Mostly full words; sometimes only the valid bit or only low bits, so that valid
    // entries with zero fields and fields without valid bits both occur.
    r.wdata = $urandom();
    if ($urandom_range(7) == 0) r.wdata &= 32'h8000_0000;
    if ($urandom_range(7) == 0) r.wdata &= 32'h0000_0FFF;
    r.wstrb = r.wr ? 4'($urandom()) : 4'h0;
    if (!r.wr) r.wdata = '0;
    return r;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid = 1'b0;
      req_took  = 0;
      for (int p = 0; p < NumPorts; p++) lk_valid[p] = 1'b0;
    end else begin
      // A request stays until the edge that takes it.
      if (req_took) begin
        req_valid = 1'b0;
        req_took  = 0;
      end
      if (!req_valid) begin
        if (dir_q.size() != 0) begin
          req       = dir_q.pop_front();
          req_valid = 1'b1;
        end else if (rnd_on && $urandom_range(99) < reg_pct) begin
          req       = rand_req();
          req_valid = 1'b1;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        lk_valid[p] = ($urandom_range(99) < lk_pct);
        lk_func[p]  = FUNC_W'(pick_func());
        if ($urandom_range(3) == 0) lk_func[p] = FUNC_W'(int'(req.func));
      end
    end
  end

  task automatic wait_reg_idle();
    int guard;
    guard = 0;
    while (dir_q.size() != 0 || req_valid || open_req.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) $fatal(1, "register traffic does not drain");
    end
  endtask

  // Reads of every register of function f, directed.
  task automatic read_all(int f);
    ebt_reg_req_t r;
    for (int a = 'h8C0; a <= 'h8FC; a += 4) begin
      r      = '0;
      r.pf   = 1'b1;
      r.func = FUNC_W'(f);
      r.addr = REG_OFS_W'(a);
      dir_q.push_back(r);
    end
  endtask

  task automatic run_random(int ops, int unsigned r_pct, int unsigned l_pct, int unsigned h_pct);
    int unsigned acc0;
    reg_pct = r_pct;
    lk_pct  = l_pct;
    hot_pct = h_pct;
    acc0    = n_wr_map + n_wr_unmap + n_rd_map + n_rd_unmap;
    rnd_on  = 1;
    while (n_wr_map + n_wr_unmap + n_rd_map + n_rd_unmap - acc0 < ops) @(posedge clk);
    rnd_on = 0;
    wait_reg_idle();
  endtask

  // Reset state: every register of every function (Compact) or of a sample (Dual) reads
  // zero, and lookups of every function answer zero.
  task automatic check_reset_state();
    int unsigned nz0;
    nz0     = n_rd_nz;
    lk_pct  = 100;
    hot_pct = 0;
    for (int f = 0; f < NumFunc; f++) begin
      if (NumFunc <= 8 || f < 2 || f >= NumFunc - 2 || $urandom_range(7) == 0) read_all(f);
    end
    wait_reg_idle();
    repeat (4) @(posedge clk);
    if (n_rd_nz != nz0) fail("a register reads nonzero after reset");
  endtask

  // ---------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int          ops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    void'($urandom(seed));
    req_valid = 1'b0;
    req       = '0;
    rnd_on    = 0;
    reg_pct   = 0;
    lk_pct    = 0;
    hot_pct   = 0;
    for (int p = 0; p < NumPorts; p++) begin
      lk_valid[p]   = 1'b0;
      lk_func[p]    = '0;
      lk_cur_set[p] = 0;
    end
    for (int f = 0; f < NumFunc; f++) last_wr_cyc[f] = -10;
    for (int i = 0; i < 3; i++) hot[i] = $urandom_range(NumFunc - 1);
    model_clear();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // 1. Reset state, lookups on every port in every cycle meanwhile.
    check_reset_state();

    // 2. Random register traffic with gaps, lookups on half the cycles.
    run_random(ops, 50, 50, 30);

    // 3. Back-to-back register traffic on three functions while every port looks one of
    //    them up in every cycle.
    run_random(ops, 100, 100, 90);

    // 4. Reset in the middle of traffic: afterwards every entry is zero again.
    reg_pct = 100;
    lk_pct  = 100;
    hot_pct = 50;
    rnd_on  = 1;
    repeat (200 + $urandom_range(200)) @(posedge clk);
    rnd_on = 0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    open_req.delete();
    open_cyc.delete();
    dir_q.delete();
    for (int p = 0; p < NumPorts; p++) begin
      lk_due[p].delete();
      lk_exp[p].delete();
      lk_cur_set[p] = 0;
    end
    for (int f = 0; f < NumFunc; f++) last_wr_cyc[f] = -10;
    model_clear();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check_reset_state();

    // 5. Random traffic again, mixed densities.
    run_random(ops, 70, 80, 60);
    lk_pct = 0;
    repeat (Lat + 2) @(posedge clk);

    $display("register writes %0d (+%0d unmapped), reads %0d (%0d nonzero, %0d unmapped)",
             n_wr_map, n_wr_unmap, n_rd_map, n_rd_nz, n_rd_unmap);
    $display("lookups %0d (%0d nonzero); old entry in the answer cycle %0d, new after %0d",
             n_lookups, n_lk_nz, n_edge_old, n_edge_new);
    if (n_wr_map == 0 || n_wr_unmap == 0 || n_rd_nz == 0 || n_rd_unmap == 0 || n_lk_nz == 0 ||
        n_edge_old == 0 || n_edge_new == 0) begin
      fail("stimulus did not reach every case");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog");
  end

endmodule
