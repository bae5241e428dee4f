// tb_rxclass_em: unit test of ebt_rxem_table, the exact-match five-tuple table of rxem.
// Function: a model written from the classifier page (section "Exact-match five-tuple
//           table"): the bucket hash computed bit by bit from its LFSR definition, placement
//           (first free way, then first free CAM slot), statuses, quotas, hit counters and the
//           function-level reset walk. Directed commands (every status, a bucket filled into
//           the CAM, quota), lookups on every port in 7 of 8 cycles with exact results and
//           counters, random commands under lookup traffic (a lookup of a key changed by the
//           command in flight must give the result before or after it, and never the old one
//           after the new), and a function-level reset under traffic.
// Latency:  test only. Plusargs: +seed=N (default 1), +ops=N random commands.
// Handshakes: drives the lookup and command interfaces, checks the results.
module tb_rxclass_em;

  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxem_pkg::*;

  parameter int unsigned CfgSel = 0;
  localparam ebt_cfg_t Cfg = cfg_of(ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned Ways = Cfg.em_ways;
  localparam int unsigned Buckets = Cfg.em_hashed / Ways;
  localparam int unsigned CamN = Cfg.em_cam;
  localparam int unsigned Slots = Cfg.em_hashed + CamN;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic        [NumPorts-1:0]                lk_valid;
  ebt_em_key_t [NumPorts-1:0]                lk_key;
  logic        [NumPorts-1:0]                res_valid;
  logic        [NumPorts-1:0]                res_hit;
  logic        [NumPorts-1:0][EM_SLOT_W-1:0] res_slot;
  ebt_em_act_t [NumPorts-1:0]                res_act;
  logic                                      cmd_valid;
  logic                                      cmd_ready;
  ebt_em_cmd_t                               cmd;
  logic                                      cmd_done;
  ebt_em_rsp_t                               cmd_rsp;
  logic        [ NumFunc-1:0][EM_USED_W-1:0] quota;
  logic        [ NumFunc-1:0][EM_USED_W-1:0] used;
  logic        [ NumFunc-1:0]                flr_active;
  logic        [ NumFunc-1:0]                walk_busy;

  ebt_rxem_table #(
    .Cfg(Cfg)
  ) dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .lk_valid  (lk_valid),
    .lk_key    (lk_key),
    .res_valid (res_valid),
    .res_hit   (res_hit),
    .res_slot  (res_slot),
    .res_act   (res_act),
    .cmd_valid (cmd_valid),
    .cmd_ready (cmd_ready),
    .cmd       (cmd),
    .cmd_done  (cmd_done),
    .cmd_rsp   (cmd_rsp),
    .quota     (quota),
    .used      (used),
    .flr_active(flr_active),
    .walk_busy (walk_busy)
  );

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------
  bit            m_wv   [Buckets] [Ways];
  ebt_em_entry_t m_we   [Buckets] [Ways];
  bit            m_cv   [   CamN];
  ebt_em_entry_t m_ce   [   CamN];
  int unsigned   m_cnt  [  Slots];
  int            m_used [NumFunc];
  int            m_quota[NumFunc];

  // Bucket: H3 hash; key bit i (bit 0 the least significant of the packed key) XORs the state
  // of the 32-bit LFSR after i + 1 steps from seed 1F35A7C9 (Galois, x^32+x^22+x^2+x+1).
  function automatic int unsigned bucket_of(ebt_em_key_t k);
    logic [31:0] s;
    logic [31:0] h;
    s = 32'h1F35_A7C9;
    h = '0;
    for (int i = 0; i < EM_KEY_W; i++) begin
      s = s[0] ? ((s >> 1) ^ 32'h8020_0003) : (s >> 1);
      if (k[i]) h ^= s;
    end
    return h % Buckets;
  endfunction

  // Slot of a present key, or -1.
  function automatic int find(ebt_em_key_t k);
    int b;
    b = bucket_of(k);
    for (int w = 0; w < Ways; w++) if (m_wv[b][w] && (m_we[b][w].key == k)) return b * Ways + w;
    for (int e = 0; e < CamN; e++) if (m_cv[e] && (m_ce[e].key == k)) return Cfg.em_hashed + e;
    return -1;
  endfunction

  function automatic ebt_em_entry_t entry_at(int s);
    if (s < Cfg.em_hashed) return m_we[s/Ways][s%Ways];
    return m_ce[s-Cfg.em_hashed];
  endfunction

  function automatic bit valid_at(int s);
    if (s < 0 || s >= Slots) return 0;
    if (s < Cfg.em_hashed) return m_wv[s/Ways][s%Ways];
    return m_cv[s-Cfg.em_hashed];
  endfunction

  // Applies a command to the model; returns the expected response.
  function automatic ebt_em_rsp_t model_cmd(ebt_em_cmd_t c);
    ebt_em_rsp_t r;
    ebt_em_key_t k;
    int          s;
    int          b;
    int          f;
    r      = '0;
    k      = c.key;
    k.func = c.func;
    f      = int'(c.func);
    s      = find(k);
    if (flr_active[f]) begin
      r.status = EM_ST_NOT_OWNED;
      return r;
    end
    case (c.op)
      EM_OP_ADD: begin
        if (s >= 0) begin
          r.status = EM_ST_DUPLICATE;
          r.slot   = EM_SLOT_W'(s);
          return r;
        end
        if (m_used[f] >= m_quota[f]) begin
          r.status = EM_ST_FULL;
          return r;
        end
        b = bucket_of(k);
        for (int w = 0; w < Ways; w++) begin
          if (!m_wv[b][w]) begin
            s          = b * Ways + w;
            m_wv[b][w] = 1;
            m_we[b][w] = '{key: k, act: c.act};
            break;
          end
        end
        if (s < 0) begin
          for (int e = 0; e < CamN; e++) begin
            if (!m_cv[e]) begin
              s       = Cfg.em_hashed + e;
              m_cv[e] = 1;
              m_ce[e] = '{key: k, act: c.act};
              break;
            end
          end
        end
        if (s < 0) begin
          r.status = EM_ST_FULL;
          return r;
        end
        m_cnt[s] = 0;
        m_used[f]++;
        r.status = EM_ST_DONE;
        r.slot   = EM_SLOT_W'(s);
      end
      EM_OP_DEL, EM_OP_QUERY: begin
        if (s < 0) begin
          r.status = EM_ST_NOT_FOUND;
          return r;
        end
        r.status = EM_ST_DONE;
        r.slot   = EM_SLOT_W'(s);
        r.act    = entry_at(s).act;
        if (c.op == EM_OP_DEL) begin
          if (s < Cfg.em_hashed) m_wv[s/Ways][s%Ways] = 0;
          else m_cv[s-Cfg.em_hashed] = 0;
          m_used[f]--;
        end
      end
      EM_OP_COUNT: begin
        s      = int'(c.slot);
        r.slot = c.slot;
        if (!valid_at(s)) r.status = EM_ST_NOT_FOUND;
        else if (!c.pf && (entry_at(s).key.func != c.func)) r.status = EM_ST_NOT_OWNED;
        else begin
          r.status = EM_ST_DONE;
          r.count  = m_cnt[s];
        end
      end
      default: r.status = EM_ST_NOT_FOUND;
    endcase
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------------------
  ebt_em_key_t cmd_key_q;  // key of the command in flight (for lookups racing it)
  bit          cmd_busy = 0;
  bit          cmd_changes = 0;  // the command in flight changes its key's lookup result
  ebt_em_rsp_t last_rsp;
  int unsigned n_status                                                                  [5];
  bit          lk_pause = 0;  // no lookups are issued while set

  task automatic do_cmd(ebt_em_op_e op, int f, bit pf, ebt_em_key_t k, ebt_em_act_t a, int slot,
                        bit check_count = 1);
    ebt_em_cmd_t c;
    ebt_em_rsp_t e;
    bit          pre_hit;
    int          guard;
    int unsigned cnt_lo;
    c      = '{op: op, func: EM_FUNC_W'(f), pf: pf, key: k, act: a, slot: EM_SLOT_W'(slot)};
    k.func = EM_FUNC_W'(f);
    @(negedge clk);
    while (!cmd_ready) @(negedge clk);
    pre_hit     = (find(k) >= 0);
    cnt_lo      = (op == EM_OP_COUNT && valid_at(slot)) ? m_cnt[slot] : 0;
    // The model takes the command before any lookup can be issued while it is in flight, so
    // every racing lookup is predicted from the state after the command.
    e           = model_cmd(c);
    cmd_changes = (pre_hit != (find(k) >= 0));
    cmd_valid   = 1'b1;
    cmd         = c;
    cmd_key_q   = k;
    cmd_busy    = 1;
    @(negedge clk);
    cmd_valid = 1'b0;
    guard     = 0;
    while (!cmd_done) begin
      @(negedge clk);
      if (++guard > 100) $fatal(1, "command does not finish");
    end
    last_rsp = cmd_rsp;
    cmd_busy = 0;
    // A response carries a count only for a counter read that is done.
    if (!((op == EM_OP_COUNT) && (cmd_rsp.status == EM_ST_DONE)) && (cmd_rsp.count !== '0)) begin
      fail($sformatf(
           "op %0d status %0d: response count %0d, expected 0", op, cmd_rsp.status, cmd_rsp.count));
    end
    if (cmd_rsp.status !== e.status) begin
      fail($sformatf("op %0d func %0d: status %0d, expected %0d", op, f, cmd_rsp.status, e.status));
    end else begin
      n_status[e.status]++;
      if ((e.status == EM_ST_DONE || e.status == EM_ST_DUPLICATE) && (op != EM_OP_COUNT) &&
          (cmd_rsp.slot !== e.slot)) begin
        fail($sformatf("op %0d: slot %0d, expected %0d", op, cmd_rsp.slot, e.slot));
      end
      if ((op == EM_OP_QUERY) && (e.status == EM_ST_DONE) && (cmd_rsp.act !== e.act)) begin
        fail($sformatf("query: action %p, expected %p", cmd_rsp.act, e.act));
      end
      if ((op == EM_OP_COUNT) && (e.status == EM_ST_DONE)) begin
        // Exact when no lookup was in flight; else between the counts before and after.
        if (check_count && (cmd_rsp.count !== e.count)) begin
          fail($sformatf("count of slot %0d: %0d, expected %0d", slot, cmd_rsp.count, e.count));
        end
        if (!check_count && ((cmd_rsp.count < cnt_lo) || (cmd_rsp.count > m_cnt[slot]))) begin
          fail($sformatf(
               "count of slot %0d: %0d, outside %0d..%0d", slot, cmd_rsp.count, cnt_lo, m_cnt[slot]
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Lookups: a random key each round on every port while enabled; results two cycles later
  // ---------------------------------------------------------------------------------------
  ebt_em_key_t pool       [$];
  bit          lk_on = 0;
  int unsigned n_lk = 0;
  int unsigned n_hit = 0;
  int unsigned n_race = 0;
  typedef struct {
    ebt_em_key_t k;
    bit          hit;
    int          slot;
    ebt_em_act_t act;
    bit          racing;   // the command in flight changes this key's result
    bit          alt_hit;
  } lk_exp_t;
  lk_exp_t exp_q                                                                     [NumPorts][$];
  bit      seen_new = 0;  // a lookup of the racing key has seen the command's result

  function automatic lk_exp_t predict(ebt_em_key_t k);
    lk_exp_t x;
    int      s;
    s         = find(k);
    x.k       = k;
    x.hit     = (s >= 0);
    x.slot    = s;
    x.act     = (s >= 0) ? entry_at(s).act : '0;
    x.racing  = 0;
    x.alt_hit = 0;
    return x;
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    always @(negedge clk) begin
      lk_valid[p] = 1'b0;
      if (rst_n && lk_on && !lk_pause && (pool.size() != 0)) begin
        // A lookup in 7 of 8 cycles on every port.
        if ($urandom_range(7) != 0) begin
          ebt_em_key_t k;
          k = pool[$urandom_range(pool.size()-1)];
          if ($urandom_range(4) == 0) k.src_port = 16'($urandom);
          lk_valid[p] = 1'b1;
          lk_key[p]   = k;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && lk_valid[p]) begin
        begin
          lk_exp_t x;
          x = predict(lk_key[p]);
          // With the model updated at command acceptance, a lookup of the key the command
          // changes may still see the state before it while the command runs.
          if (cmd_busy && cmd_changes && (lk_key[p] == cmd_key_q)) begin
            x.racing  = 1;
            x.alt_hit = !x.hit;
          end
          exp_q[p].push_back(x);
        end
      end
      if (rst_n && res_valid[p]) begin
        lk_exp_t x;
        x = exp_q[p].pop_front();
        n_lk++;
        if (x.racing && (res_hit[p] == x.alt_hit)) begin
          // Before the command: allowed only until a lookup has seen the result after it.
          if (seen_new) fail($sformatf("port %0d: old result after the new one", p));
          n_race++;
        end else if (res_hit[p] !== x.hit) begin
          fail($sformatf("port %0d: hit %0d, expected %0d", p, res_hit[p], x.hit));
        end else if (x.hit) begin
          if (x.racing) seen_new = 1;
          if ((res_slot[p] !== EM_SLOT_W'(x.slot)) || (res_act[p] !== x.act)) begin
            fail($sformatf(
                 "port %0d: slot %0d act %p, expected %0d %p",
                 p,
                 res_slot[p],
                 res_act[p],
                 x.slot,
                 x.act
                 ));
          end
        end else if (x.racing) begin
          seen_new = 1;
        end
        if (res_hit[p]) begin
          n_hit++;
          m_cnt[res_slot[p]]++;
        end
      end
    end
  end

  always @(negedge clk) if (!cmd_busy) seen_new = 0;

  // ---------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------
  function automatic ebt_em_key_t rand_key(int f);
    ebt_em_key_t k;
    k = '0;
    k.func = EM_FUNC_W'(f);
    k.l3_type = 2'($urandom_range(1, 2));
    k.l4_type = 4'($urandom_range(2));
    k.src_ip = (k.l3_type == 1) ? {96'h0, 32'($urandom)} : {$urandom, $urandom, $urandom, $urandom};
    k.dst_ip = (k.l3_type == 1) ? {96'h0, 32'($urandom)} : {$urandom, $urandom, $urandom, $urandom};
    if (k.l4_type != 0) begin
      k.src_port = 16'($urandom);
      k.dst_port = 16'($urandom);
    end
    return k;
  endfunction

  function automatic ebt_em_act_t rand_act();
    ebt_em_act_t a;
    a.act_type  = ebt_em_act_type_e'($urandom_range(3));
    a.rel_queue = QID_W'($urandom_range(15));
    a.mark      = $urandom;
    return a;
  endfunction

  // Stops the lookups and waits until their results and counter writes are in.
  task automatic quiet(int n);
    lk_pause = 1;
    repeat (n + 6) @(negedge clk);
  endtask

  int unsigned seed;
  int          n_ops;

  initial begin
    ebt_em_key_t k;
    ebt_em_key_t kb [$];
    ebt_em_act_t a;
    int          fa;
    int          fb;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", n_ops)) n_ops = 1500;
    void'($urandom(seed));
    cmd_valid  = 1'b0;
    cmd        = '0;
    flr_active = '0;
    for (int p = 0; p < NumPorts; p++) begin
      lk_valid[p] = 1'b0;
      lk_key[p]   = '0;
    end
    for (int f = 0; f < NumFunc; f++) begin
      m_quota[f] = (f == 0) ? Slots : 4 + $urandom_range(Slots / 2);
      quota[f]   = EM_USED_W'(m_quota[f]);
      m_used[f]  = 0;
    end
    foreach (m_cnt[i]) m_cnt[i] = 0;
    fa          = 1 % NumFunc;
    fb          = 2 % NumFunc;
    m_quota[fb] = 2;
    quota[fb]   = 2;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // 1. Directed: every status.
    k = rand_key(fa);
    a = rand_act();
    do_cmd(EM_OP_QUERY, fa, 0, k, a, 0);  // not found
    do_cmd(EM_OP_ADD, fa, 0, k, a, 0);  // done
    pool.push_back(k);
    do_cmd(EM_OP_ADD, fa, 0, k, rand_act(), 0);  // duplicate
    do_cmd(EM_OP_QUERY, fa, 0, k, '0, 0);  // done, action
    do_cmd(EM_OP_COUNT, fa, 0, '0, '0, int'(last_rsp.slot));  // done, zero
    do_cmd(EM_OP_COUNT, fb, 0, '0, '0, int'(last_rsp.slot));  // not owned
    do_cmd(EM_OP_COUNT, 0, 1, '0, '0, int'(last_rsp.slot));  // the PF: done
    do_cmd(EM_OP_COUNT, fa, 0, '0, '0, Slots + 1);  // out of range: not found
    do_cmd(EM_OP_DEL, fa, 0, k, '0, 0);  // done
    do_cmd(EM_OP_DEL, fa, 0, k, '0, 0);  // not found
    do_cmd(EM_OP_COUNT, fa, 0, '0, '0, int'(last_rsp.slot));  // empty slot: not found
    // The same five-tuple for another function is another key.
    do_cmd(EM_OP_ADD, fa, 0, k, a, 0);
    k.func = EM_FUNC_W'(fb);
    do_cmd(EM_OP_ADD, fb, 0, k, a, 0);
    pool.push_back(k);
    k.func = EM_FUNC_W'(fa);
    pool.push_back(k);
    // Quota: fb may hold 2.
    do_cmd(EM_OP_ADD, fb, 0, rand_key(fb), a, 0);
    do_cmd(EM_OP_ADD, fb, 0, rand_key(fb), a, 0);  // full (quota)
    // One bucket filled: its ways, then the CAM, then full.
    k = rand_key(0);
    while (kb.size() < Ways + CamN + 1) begin
      ebt_em_key_t k2;
      k2 = rand_key(0);
      if (bucket_of(k2) == bucket_of(k)) kb.push_back(k2);
    end
    foreach (kb[i]) begin
      do_cmd(EM_OP_ADD, 0, 1, kb[i], rand_act(), 0);
      if (i < Ways + CamN) pool.push_back(kb[i]);
    end
    if (last_rsp.status != EM_ST_FULL) fail("bucket and CAM filled: last add not full");
    // A CAM entry deleted and re-added; a way deleted and taken by the next add.
    do_cmd(EM_OP_DEL, 0, 1, kb[Ways+1], '0, 0);
    do_cmd(EM_OP_DEL, 0, 1, kb[1], '0, 0);
    do_cmd(EM_OP_ADD, 0, 1, kb[Ways+CamN], rand_act(), 0);
    pool.push_back(kb[Ways+CamN]);
    do_cmd(EM_OP_ADD, 0, 1, kb[1], rand_act(), 0);
    for (int f = 0; f < NumFunc; f++) begin
      if (used[f] != EM_USED_W'(m_used[f])) begin
        fail($sformatf("EM_USED of function %0d: %0d, expected %0d", f, used[f], m_used[f]));
      end
    end

    // 2. Lookups on every port in every round, then exact counters.
    for (int i = 0; i < 40; i++) pool.push_back(rand_key($urandom_range(NumFunc - 1)));
    lk_on = 1;
    repeat (600) @(negedge clk);
    quiet(2);
    for (int s = 0; s < Slots; s++) begin
      if (valid_at(s)) do_cmd(EM_OP_COUNT, 0, 1, '0, '0, s);
    end
    lk_pause = 0;

    // 3. Random commands under lookups.
    for (int i = 0; i < n_ops; i++) begin
      int          f;
      int          r;
      ebt_em_key_t k3;
      f  = $urandom_range(NumFunc - 1);
      r  = $urandom_range(99);
      k3 = pool[$urandom_range(pool.size()-1)];
      if ($urandom_range(2) == 0) k3 = rand_key(f);
      if (r < 45) begin
        do_cmd(EM_OP_ADD, int'(k3.func), (k3.func == 0), k3, rand_act(), 0);
        if (last_rsp.status == EM_ST_DONE) pool.push_back(k3);
      end else if (r < 75) begin
        do_cmd(EM_OP_DEL, int'(k3.func), 0, k3, '0, 0);
      end else if (r < 88) begin
        do_cmd(EM_OP_QUERY, int'(k3.func), 0, k3, '0, 0);
      end else begin
        do_cmd(EM_OP_COUNT, f, (f == 0), '0, '0, $urandom_range(Slots - 1), 0);
      end
    end
    $display("random commands: done %0d, full %0d, duplicate %0d, not found %0d, not owned %0d",
             n_status[0], n_status[1], n_status[2], n_status[3], n_status[4]);
    $display("lookups %0d, hits %0d, racing a command and seen before it %0d", n_lk, n_hit, n_race);
    if ((n_status[1] == 0) || (n_status[2] == 0) || (n_status[3] == 0) || (n_status[4] == 0)) begin
      fail("not every status was reached");
    end

    // 3b. One key deleted and added again with another action, 40 times, while every port
    //     looks it up in 7 of 8 cycles: a lookup in the cycle of the add's write must see
    //     the bucket row and its valid bits from the same edge (never the deleted entry's
    //     action with the new valid bit).
    begin
      ebt_em_key_t kr;
      ebt_em_key_t pool_save[$];
      pool_save = pool;
      // A new key whose bucket has a free way, so the re-adds take the same way of the row.
      for (int g = 0; g < 100000; g++) begin
        bit free;
        kr   = rand_key(1 % NumFunc);
        free = 0;
        for (int w = 0; w < Ways; w++) if (!m_wv[bucket_of(kr)][w]) free = 1;
        if (free && (find(kr) < 0)) break;
      end
      m_quota[1%NumFunc] = Slots;
      quota[1%NumFunc]   = EM_USED_W'(Slots);
      pool               = {kr};
      do_cmd(EM_OP_ADD, 1 % NumFunc, 0, kr, rand_act(), 0);
      repeat (4) @(negedge clk);
      seen_new = 0;
      for (int i = 0; i < 40; i++) begin
        ebt_em_act_t a;
        // Each command's racing lookups are in before the next command starts.
        do_cmd(EM_OP_DEL, 1 % NumFunc, 0, kr, '0, 0);
        repeat (4) @(negedge clk);
        seen_new = 0;
        a        = rand_act();
        a.mark   = a.mark ^ 32'(i + 1);
        do_cmd(EM_OP_ADD, 1 % NumFunc, 0, kr, a, 0);
        repeat (4) @(negedge clk);
        seen_new = 0;
      end
      pool = pool_save;
      pool.push_back(kr);
    end

    // 4. Function-level reset of fa under traffic: its entries go (in the buckets and in the
    //    CAM), the others stay. First a CAM entry of fa: a key of fa in a full bucket.
    begin
      int b0;
      b0 = bucket_of(kb[0]);
      // The bucket's ways full (PF entries), one CAM slot free.
      for (int i = 0; i < 100000; i++) begin
        bit full;
        ebt_em_key_t kp;
        full = 1;
        for (int w = 0; w < Ways; w++) if (!m_wv[b0][w]) full = 0;
        if (full) break;
        kp = rand_key(0);
        if (bucket_of(kp) == b0) do_cmd(EM_OP_ADD, 0, 1, kp, rand_act(), 0);
      end
      for (int e = 0; e < CamN; e++) begin
        if (m_cv[e] && (e == 0)) begin
          do_cmd(EM_OP_DEL, int'(m_ce[e].key.func), 1, m_ce[e].key, '0, 0);
        end
      end
    end
    m_quota[fa] = Slots;
    quota[fa]   = EM_USED_W'(Slots);
    begin
      ebt_em_key_t kf;
      int          n_cam;
      n_cam = 0;
      for (int i = 0; i < 100000 && n_cam < 2; i++) begin
        kf = rand_key(fa);
        if (bucket_of(kf) == bucket_of(kb[0])) begin
          do_cmd(EM_OP_ADD, fa, 0, kf, rand_act(), 0);
          if ((last_rsp.status == EM_ST_DONE) && (last_rsp.slot >= Cfg.em_hashed)) n_cam++;
          pool.push_back(kf);
        end
      end
      if (n_cam == 0) fail("no CAM entry of the function before its reset");
    end
    @(negedge clk);
    kb = {};
    for (int b = 0; b < Buckets; b++) begin
      for (int w = 0; w < Ways; w++)
      if (m_wv[b][w] && (m_we[b][w].key.func == fa)) kb.push_back(m_we[b][w].key);
    end
    for (int e = 0; e < CamN; e++)
    if (m_cv[e] && (m_ce[e].key.func == fa)) kb.push_back(m_ce[e].key);
    flr_active[fa] = 1'b1;
    for (int b = 0; b < Buckets; b++) begin
      for (int w = 0; w < Ways; w++) if (m_wv[b][w] && (m_we[b][w].key.func == fa)) m_wv[b][w] = 0;
    end
    for (int e = 0; e < CamN; e++) if (m_cv[e] && (m_ce[e].key.func == fa)) m_cv[e] = 0;
    m_used[fa] = 0;
    // Lookups are stopped while the walk runs (the model changes the function at once).
    @(negedge clk);
    if (!walk_busy[fa]) fail("walk_busy low right after the function's reset began");
    quiet(2 * Buckets + 20);
    if (walk_busy != '0) fail("walk_busy still high after the walk's bound");
    do_cmd(EM_OP_ADD, fa, 0, rand_key(fa), rand_act(), 0);  // not owned while in reset
    if (used[fa] != 0) fail("EM_USED of the reset function not zero");
    @(negedge clk);
    flr_active[fa] = 1'b0;
    // Every entry the function held is gone (the PF queries each).
    foreach (kb[i]) do_cmd(EM_OP_QUERY, fa, 1, kb[i], '0, 0);
    lk_pause = 0;
    repeat (400) @(negedge clk);
    lk_on = 0;
    repeat (8) @(negedge clk);
    for (int s = 0; s < Slots; s++) begin
      if (valid_at(s)) do_cmd(EM_OP_COUNT, 0, 1, '0, '0, s);
    end
    for (int f = 0; f < NumFunc; f++) begin
      if (used[f] != EM_USED_W'(m_used[f])) begin
        fail($sformatf("EM_USED of function %0d: %0d, expected %0d", f, used[f], m_used[f]));
      end
    end

    $display("lookups checked %0d, hits %0d", n_lk, n_hit);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog");
  end

endmodule
