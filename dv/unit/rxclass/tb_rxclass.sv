// tb_rxclass: unit test of ebt_rxclass with its hash unit and the exact-match unit beside it.
// Function: checks the Toeplitz hash against the verification key and vectors of the
//           receive-side scaling specification and against a software model; filter add,
//           update, delete, set full with CAM overflow and table full through FILT_CMD with
//           the expected slots; VLAN-specific and VLAN-agnostic entries; broadcast, multicast
//           and multi-function replication with disabled functions removed; a function in
//           function-level reset kept as a destination (unicast and multicast, alone and
//           beside others, its exact-match entries not acting, its RSS held off); miss
//           policies and FILT_MISSES; random traffic on every port in the same cycles with
//           back-pressure, RSS register reads during traffic; a sustained one-per-cycle phase
//           with latency and stall checks; filter commands and RSS rewrites under traffic,
//           each frame checked exactly against a staged model (each part of the state taken in
//           the cycle the specification gives), with frames on both sides of every kind of
//           change; RSS shadow writes and commits (two copies per function in the model,
//           refresh timing, writes held during the refresh, writes of a function in reset
//           ignored); the exact-match table through its registers (every status, quota, query,
//           counters, queue, drop, mark, queue and mark, function-level reset) with a table
//           model. rxclass, ebt_rxclass_hash and ebt_rxem are connected as in ebt_nic (p2
//           registers, copy writes, hash and indirection words; exact-match key and result,
//           forwarded register requests and answers, walk busy). Expected classifications
//           come from rxclass_model_pkg and that model.
// Latency:  test only. Plusargs: +seed=N (default 1), +hdrs=N random headers per port.
// Handshakes: drives the header channels and the register bus, consumes the outputs.
module tb_rxclass;

  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import rxclass_model_pkg::*;

  parameter int unsigned CfgSel = 0;
  localparam ebt_cfg_t Cfg = cfg_of(ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned Ways = Cfg.filt_ways;
  localparam int unsigned Sets = Cfg.filt_hashed / Ways;
  localparam int unsigned SetW = (Sets <= 2) ? 1 : $clog2(Sets);
  localparam int unsigned CamN = Cfg.filt_cam;
  localparam int unsigned RssN = Cfg.rss_table;
  localparam int unsigned QPerF = Cfg.num_rxq / Cfg.num_func;  // RX queues per function

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                        hdr_valid        [NumPorts];
  logic                        hdr_ready        [NumPorts];
  ebt_rx_hdr_t                 hdr              [NumPorts];
  logic                        cls_valid        [NumPorts];
  logic                        cls_ready        [NumPorts];
  ebt_rx_cls_t                 cls              [NumPorts];
  logic                        req_valid = 1'b0;
  logic                        req_ready;
  ebt_reg_req_t                req = '0;
  logic                        rsp_valid;
  ebt_reg_rsp_t                rsp;
  ebt_func_cfg_t               fcfg             [ NumFunc];
  logic          [  QID_W-1:0] defq_abs         [ NumFunc];

  // A function's RSS scrub is pending or running.
  logic          [NumFunc-1:0] scrub_busy;

  // Channels between rxclass and rxem, and between rxclass and its hash unit.
  typedef ebt_rxem_pkg::ebt_em_key_t em_key_t;
  typedef ebt_rxem_pkg::ebt_em_act_t em_act_t;
  typedef logic [ebt_rxclass_pkg::RSS_IN_W-1:0] rss_in_t;
  typedef ebt_rxclass_pkg::ebt_rss_key_wr_t key_wr_t;
  typedef ebt_rxclass_pkg::ebt_rss_ind_wr_t ind_wr_t;
  typedef ebt_rxclass_pkg::ebt_rss_ind_words_t ind_t;

  logic                       em_lk_valid  [NumPorts];
  em_key_t                    em_lk_key    [NumPorts];
  logic                       em_res_valid [NumPorts];
  logic                       em_res_hit   [NumPorts];
  em_act_t                    em_res_act   [NumPorts];
  logic                       em_req_valid;
  ebt_reg_req_t               em_req;
  logic                       em_rsp_valid;
  ebt_reg_rsp_t               em_rsp;
  logic         [NumFunc-1:0] em_walk_busy;
  logic                       hs_valid     [NumPorts];
  logic         [       63:0] hs_map       [NumPorts];
  rss_in_t                    hs_in        [NumPorts];
  logic         [NumFunc-1:0] hs_bank;
  key_wr_t                    hs_key_wr;
  ind_wr_t                    hs_ind_wr;
  logic         [       31:0] hs_hash      [NumPorts];
  ind_t                       hs_ind       [NumPorts];

  ebt_rxclass #(
    .Cfg(Cfg)
  ) dut (
    .core_clk                 (clk),
    .core_rst_n               (rst_n),
    .rxparse_rxclass_hdr_valid(hdr_valid),
    .rxparse_rxclass_hdr_ready(hdr_ready),
    .rxparse_rxclass_hdr      (hdr),
    .regs_rxclass_req_valid   (req_valid),
    .regs_rxclass_req_ready   (req_ready),
    .regs_rxclass_req         (req),
    .rxclass_regs_rsp_valid   (rsp_valid),
    .rxclass_regs_rsp         (rsp),
    .fm_all_func_cfg          (fcfg),
    .rxclass_rxbuf_cls_valid  (cls_valid),
    .rxclass_rxbuf_cls_ready  (cls_ready),
    .rxclass_rxbuf_cls        (cls),
    .rxclass_rxbuf_defq       (defq_abs),
    .rxclass_rxem_lk_valid    (em_lk_valid),
    .rxclass_rxem_lk_key      (em_lk_key),
    .rxem_rxclass_res_valid   (em_res_valid),
    .rxem_rxclass_res_hit     (em_res_hit),
    .rxem_rxclass_res_act     (em_res_act),
    .rxclass_rxem_req_valid   (em_req_valid),
    .rxclass_rxem_req         (em_req),
    .rxem_rxclass_rsp_valid   (em_rsp_valid),
    .rxem_rxclass_rsp         (em_rsp),
    .rxem_rxclass_walk_busy   (em_walk_busy),
    .rxclass_hash_valid       (hs_valid),
    .rxclass_hash_map         (hs_map),
    .rxclass_hash_in          (hs_in),
    .rxclass_hash_bank        (hs_bank),
    .rxclass_hash_key_wr      (hs_key_wr),
    .rxclass_hash_ind_wr      (hs_ind_wr),
    .hash_rxclass_hash        (hs_hash),
    .hash_rxclass_ind         (hs_ind),
    .rxclass_fm_scrub_busy    (scrub_busy)
  );

  ebt_rxclass_hash #(
    .Cfg(Cfg)
  ) dut_hash (
    .core_clk           (clk),
    .core_rst_n         (rst_n),
    .rxclass_hash_valid (hs_valid),
    .rxclass_hash_map   (hs_map),
    .rxclass_hash_in    (hs_in),
    .rxclass_hash_bank  (hs_bank),
    .rxclass_hash_key_wr(hs_key_wr),
    .rxclass_hash_ind_wr(hs_ind_wr),
    .fm_all_func_cfg    (fcfg),
    .hash_rxclass_hash  (hs_hash),
    .hash_rxclass_ind   (hs_ind)
  );

  ebt_rxem #(
    .Cfg(Cfg)
  ) dut_em (
    .core_clk              (clk),
    .core_rst_n            (rst_n),
    .rxclass_rxem_lk_valid (em_lk_valid),
    .rxclass_rxem_lk_key   (em_lk_key),
    .rxem_rxclass_res_valid(em_res_valid),
    .rxem_rxclass_res_hit  (em_res_hit),
    .rxem_rxclass_res_act  (em_res_act),
    .rxclass_rxem_req_valid(em_req_valid),
    .rxclass_rxem_req      (em_req),
    .rxem_rxclass_rsp_valid(em_rsp_valid),
    .rxem_rxclass_rsp      (em_rsp),
    .fm_all_func_cfg       (fcfg),
    .rxem_rxclass_walk_busy(em_walk_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------
  logic [63:0] m_filt[logic [60:0]];  // {mac, vlan_match, vlan_id or 0} -> function map
  bit m_way_used[Sets][Ways];
  bit m_cam_used[CamN];
  int m_slot[logic [60:0]];
  bit m_rss_en[NumFunc];
  int m_defq[NumFunc];
  // Two copies of the key and table per function; m_bank is the active one, the other is the
  // shadow (what RSS_KEY and RSS_IND read and write).
  byte unsigned m_key[NumFunc][2][40];
  int m_ind[NumFunc][2][RssN];
  bit m_bank[NumFunc];
  localparam int unsigned RefreshWords = (RssN / 2 > 10) ? RssN / 2 : 10;
  bit m_miss_to_pf = 1;
  int unsigned m_misses = 0;

  int errors = 0;
  longint cycle = 0;
  bit bp_mode = 0;
  bit gap_mode = 0;
  bit lat_check = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic logic [60:0] fkey(logic [47:0] mac, bit vm, int vid);
    return {mac, vm, vm ? 12'(vid) : 12'd0};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Staged prediction. The specification fixes the cycle in which a frame reads each part of
  // the classifier's state, counted from the cycle H in which its header record is accepted:
  // the filter (set, valid bits and CAM) in H+1, the function enables and the RSS key in H+3,
  // the indirection table in H+5, RSS_CTRL, RX_DEFQ, RX_MISS and the queue ranges in H+6. A
  // register write accepted in cycle A is read from cycle A+1; a filter command whose
  // FILT_CMD write is accepted in cycle A changes the filter for reads from cycle A+3. The
  // model block below applies every change in the cycle it becomes visible and takes each
  // part of a frame's state in its read cycle.
  // ---------------------------------------------------------------------------------------
  class frame_c;
    ebt_rx_hdr_t           h;
    longint                t_acc;
    bit                    hit;
    logic           [63:0] map;
    int                    f;
    int                    dec;  // 0 miss, 1 drop, 2 single, 3 replicate
    byte unsigned          key                                           [40];
    int                    bank;
    bit                    rss_en;
    int unsigned           hsh;
    ebt_hash_type_e        htype;
    int                    ind;
    bit                    f_rst;  // single destination in reset (H + 3)
    bit                    em_hit;  // exact-match entry found in H + 4
    int                    em_t;  // its action type, queue and mark
    int                    em_q;
    int unsigned           em_mark;
  endclass

  // ---------------------------------------------------------------------------------------
  // Exact-match table model (classifier page, "Exact-match five-tuple table"): entries by
  // key, updated when a command has finished (traffic is drained around each command).
  // ---------------------------------------------------------------------------------------
  typedef struct {
    int          t;
    int          q;
    int unsigned mark;
  } em_act_m_t;

  em_act_m_t m_em[logic [324:0]];

  // The key of a frame for function f: function, tunnel 0, VNI 0, L3 type, L4 type (TCP or
  // UDP only when not a fragment), addresses (IPv4 in [31:0]), ports (zero without L4).
  function automatic logic [324:0] em_key(ebt_rx_hdr_t h, int f);
    logic [  5:0] kf;
    logic [  1:0] l3;
    logic [  3:0] l4;
    logic [127:0] sa;
    logic [127:0] da;
    logic [ 15:0] sp;
    logic [ 15:0] dp;
    bit           l4ok;
    kf   = 6'(f);
    l3   = (h.l3_type == L3_IPV4) ? 2'd1 : 2'd2;
    l4ok = !h.fragment && ((h.l4_type == L4_TCP) || (h.l4_type == L4_UDP));
    l4   = l4ok ? 4'(h.l4_type) : 4'd0;
    sa   = (h.l3_type == L3_IPV4) ? {96'h0, h.src_ip[31:0]} : h.src_ip;
    da   = (h.l3_type == L3_IPV4) ? {96'h0, h.dst_ip[31:0]} : h.dst_ip;
    sp   = l4ok ? h.src_port : 16'h0;
    dp   = l4ok ? h.dst_port : 16'h0;
    return {kf, 1'b0, 24'h0, l3, l4, sa, da, sp, dp};
  endfunction

  // Entries of a function in reset still held by the table: every walk takes at least
  // 2 * Buckets cycles from its start, and a function whose reset starts during a walk waits
  // for the next one (section "Exact-match five-tuple table"), so while another function's
  // walk runs the entries of the later function stay in their buckets. em_held_until is the
  // last cycle the test knows them held (em_held_key); em_rst_held counts the lookups of
  // frames of a function in reset that would hit one of them up to then (the case in which
  // an entry could act but must not).
  localparam int unsigned EmBuckets = Cfg.em_hashed / Cfg.em_ways;
  longint em_held_until = -1;
  bit em_held_key[logic [324:0]];
  int unsigned em_rst_held = 0;

  // Read cycle H+4: the exact-match table, for a single destination with IPv4 or IPv6 that is
  // not in function-level reset (a function in reset stays a destination, but its entries do
  // not act on its frames: they go to rxbuf, which refuses them for the function).
  function automatic void stage_em(frame_c fr);
    logic [324:0] k;
    fr.em_hit = 0;
    if ((fr.dec == 2) && fr.f_rst && (cycle <= em_held_until) &&
        ((fr.h.l3_type == L3_IPV4) || (fr.h.l3_type == L3_IPV6))) begin
      if (em_held_key.exists(em_key(fr.h, fr.f))) em_rst_held++;
    end
    if ((fr.dec == 2) && !fr.f_rst &&
        ((fr.h.l3_type == L3_IPV4) || (fr.h.l3_type == L3_IPV6))) begin
      k = em_key(fr.h, fr.f);
      if (m_em.exists(k)) begin
        fr.em_hit  = 1;
        fr.em_t    = m_em[k].t;
        fr.em_q    = m_em[k].q;
        fr.em_mark = m_em[k].mark;
      end
    end
  endfunction

  // Indirection word last read by a frame of each function (to aim table rewrites at it).
  int last_ind_word[NumFunc];

  // Filter lookup; with ovr set, key ovr_k is taken as present (ovr_in) with map ovr_map.
  function automatic bit filt_has(logic [60:0] k, bit ovr, logic [60:0] ovr_k, bit ovr_in);
    if (ovr && (k == ovr_k)) return ovr_in;
    return m_filt.exists(k);
  endfunction

  function automatic void filt_lookup(ebt_rx_hdr_t h, bit ovr, logic [60:0] ovr_k, bit ovr_in,
                                      logic [63:0] ovr_map, output bit hit,
                                      output logic [63:0] map);
    logic [60:0] k_spec;
    logic [60:0] k_wild;
    hit    = 0;
    map    = '0;
    k_spec = fkey(h.dmac, 1, h.vlan_tci[11:0]);
    k_wild = fkey(h.dmac, 0, 0);
    if (h.vlan && filt_has(k_spec, ovr, ovr_k, ovr_in)) begin
      hit = 1;
      map = (ovr && (k_spec == ovr_k)) ? ovr_map : m_filt[k_spec];
    end else if (filt_has(k_wild, ovr, ovr_k, ovr_in)) begin
      hit = 1;
      map = (ovr && (k_wild == ovr_k)) ? ovr_map : m_filt[k_wild];
    end
  endfunction

  // Read cycle H+1: the filter.
  function automatic void stage_filter(frame_c fr);
    filt_lookup(fr.h, 0, '0, 0, '0, fr.hit, fr.map);
    if (!fr.hit) m_misses++;
  endfunction

  // Read cycle H+3: enabled functions, decision, the active copy and RSS enable of a single
  // destination and the key of that copy. A function is enabled by FN_CFG.enable alone: one in
  // function-level reset stays in the map and is the classification's destination (rxbuf
  // refuses its frames and counts them as its drops; interface specification,
  // "Function-level reset"); its RSS_CTRL.enable is held at zero meanwhile.
  function automatic void stage_decide(frame_c fr);
    logic [63:0] en;
    int          nset;
    en = '0;
    for (int i = 0; i < NumFunc; i++) en[i] = fcfg[i].enable;
    fr.map = fr.map & en;
    nset   = $countones(fr.map);
    fr.f   = 0;
    if (!fr.hit) fr.dec = 0;
    else if (nset == 0) fr.dec = 1;
    else if ((nset == 1) && !fr.h.dmac[40]) fr.dec = 2;
    else fr.dec = 3;
    fr.f_rst = 0;
    if (fr.dec == 2) begin
      for (int i = 0; i < NumFunc; i++) if (fr.map[i]) fr.f = i;
      fr.f_rst  = fcfg[fr.f].flr_active;
      fr.bank   = m_bank[fr.f];
      fr.rss_en = m_rss_en[fr.f] && !fr.f_rst;
      for (int i = 0; i < 40; i++) fr.key[i] = m_key[fr.f][fr.bank][i];
    end
  endfunction

  // Read cycle H+5: hash and indirection entry of the copy taken in H+3.
  function automatic void stage_ind(frame_c fr);
    if (fr.dec == 2) begin
      ebt_hash_type_e t;
      fr.hsh              = toeplitz(fr.key, hash_input(fr.h, t));
      fr.htype            = t;
      fr.ind              = m_ind[fr.f][fr.bank][fr.hsh%RssN];
      last_ind_word[fr.f] = (fr.hsh % RssN) / 2;
    end
  endfunction

  // Read cycle H+6: default queues, miss policy and queue ranges; the classification.
  function automatic ebt_rx_cls_t stage_final(frame_c fr);
    ebt_rx_cls_t c;
    int          f;
    int          rel;
    c = '0;
    f = fr.f;
    if (fr.dec == 0) begin
      c.drop = !m_miss_to_pf || (m_defq[0] >= fcfg[0].rxq_count);
      c.func = 0;
      c.qid  = fcfg[0].rxq_base + m_defq[0];
    end else if (fr.dec == 1) begin
      c.drop = 1;
    end else if (fr.dec == 2) begin
      rel = m_defq[f];
      if (fr.rss_en && (fr.htype != HASH_NONE)) begin
        c.rss_hash  = fr.hsh;
        c.hash_type = fr.htype;
        if (fr.ind < fcfg[f].rxq_count) rel = fr.ind;
      end
      // Exact match: its queue (out of range: RX_DEFQ), a drop, or the mark.
      if (fr.em_hit && ((fr.em_t == 0) || (fr.em_t == 3))) begin
        rel = (fr.em_q < fcfg[f].rxq_count) ? fr.em_q : m_defq[f];
      end
      if (fr.em_hit && ((fr.em_t == 2) || (fr.em_t == 3))) begin
        c.rss_hash  = fr.em_mark;
        c.hash_type = HASH_MARK;
      end
      c.func   = f;
      c.qid    = fcfg[f].rxq_base + rel;
      c.drop   = (rel >= fcfg[f].rxq_count) || (fr.em_hit && (fr.em_t == 1));
      c.em_hit = fr.em_hit && (fr.em_t != 1);
    end else begin
      c.replicate = 1;
      c.func_map  = fr.map;
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------------------
  // Effect of a filter command (pushed by filt before its FILT_CMD write).
  typedef struct {
    logic [60:0] k;
    bit          del;
    logic [63:0] map;
    int          status;
  } cmd_eff_t;

  cmd_eff_t cmd_eff_q[$];
  cmd_eff_t cmd_due_q[$];  // accepted commands, applied at their write edge
  longint cmd_due_t[$];
  int unsigned n_status[3] = '{0, 0, 0};
  int unsigned n_cam_slot = 0;
  int unsigned req_acc = 0;
  ebt_reg_rsp_t rsp_q[$];

  longint last_acc_t = 0;  // cycle in which the last register request was accepted

  always @(posedge clk) begin
    if (req_valid && req_ready) begin
      req_acc++;
      last_acc_t = cycle;
    end
    if (rsp_valid) rsp_q.push_back(rsp);
  end

  task automatic reg_rw(bit wr, bit pf, int func, int addr, int unsigned wdata,
                        output int unsigned rdata);
    int unsigned acc0;
    int          guard;
    acc0 = req_acc;
    @(negedge clk);
    req_valid = 1'b1;
    req.wr    = wr;
    req.pf    = pf;
    req.func  = FUNC_W'(func);
    req.addr  = REG_OFS_W'(addr);
    req.wdata = wdata;
    req.wstrb = 4'hF;
    guard     = 0;
    do begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "register request not accepted");
    end while (req_acc == acc0);
    req_valid = 1'b0;
    guard     = 0;
    while (rsp_q.size() == 0) begin
      @(negedge clk);
      guard++;
      if (guard > 1000) $fatal(1, "no register response");
    end
    rdata = rsp_q.pop_front().rdata;
  endtask

  task automatic wr(bit pf, int func, int addr, int unsigned data);
    int unsigned d;
    reg_rw(1, pf, func, addr, data, d);
  endtask

  task automatic rd(bit pf, int func, int addr, output int unsigned data);
    reg_rw(0, pf, func, addr, 0, data);
  endtask

  task automatic set_key(int f, byte unsigned key[40]);
    for (int w = 0; w < 10; w++) begin
      wr(0, f, 12'h200 + 4 * w, {key[4*w], key[4*w+1], key[4*w+2], key[4*w+3]});
    end
  endtask

  task automatic set_ind(int f, int e0, int e1, int w);
    wr(0, f, 12'h300 + 4 * w, (e1 << 16) | e0);
  endtask

  task automatic set_rss(int f, bit en);
    wr(0, f, 12'h230, en);
  endtask

  // RSS_COMMIT: the shadow becomes the active copy; returns the cycle it was accepted in.
  task automatic commit(int f, output longint t_acc);
    wr(0, f, 12'h234, 1);
    t_acc = last_acc_t;
  endtask

  task automatic commit_now(int f);
    longint t;
    commit(f, t);
  endtask

  task automatic set_defq(int f, int q);
    wr(1, f, 12'h900, q);
  endtask

  task automatic set_miss(bit to_pf);
    wr(1, 0, 12'h904, to_pf);
  endtask

  // Filter command; checks status and slot against the placement rule.
  task automatic filt(bit del, logic [47:0] mac, bit vm, int vid, logic [63:0] map, int exp_status,
                      int exp_slot);
    int unsigned        d;
    int                 guard;
    logic        [60:0] k;
    wr(1, 0, 12'h910, mac[31:0]);
    wr(1, 0, 12'h914, {3'b000, vm, 12'(vid), mac[47:32]});
    wr(1, 0, 12'h918, map[31:0]);
    wr(1, 0, 12'h91C, map[63:32]);
    k = fkey(mac, vm, vid);
    cmd_eff_q.push_back('{k, del, map, exp_status});
    wr(1, 0, 12'h920, del ? 2 : 1);
    guard = 0;
    do begin
      rd(1, 0, 12'h920, d);
      guard++;
      if (guard > 20) $fatal(1, "filter command stays busy");
    end while (d[31]);
    if (d[17:16] != 2'(exp_status)) begin
      fail(
        $sformatf(
        "filter %s %h: status %0d, expected %0d", del ? "delete" : "add", mac, d[17:16], exp_status
        ));
    end
    if ((exp_status == 0) && (d[11:0] != 12'(exp_slot))) begin
      fail($sformatf(
           "filter %s %h: slot %0d, expected %0d", del ? "delete" : "add", mac, d[11:0], exp_slot));
    end
    n_status[exp_status]++;
    if ((exp_status == 0) && !del && (exp_slot >= Cfg.filt_hashed)) n_cam_slot++;
  endtask

  // Expected slot of an add by the placement rule (first free way, then first free slot).
  function automatic int place(logic [47:0] mac, bit vm, int vid, output int status);
    int s;
    logic [60:0] k;
    k      = fkey(mac, vm, vid);
    status = 0;
    if (m_slot.exists(k)) return m_slot[k];
    s = set_of(mac, SetW);
    for (int w = 0; w < Ways; w++) begin
      if (!m_way_used[s][w]) begin
        m_way_used[s][w] = 1;
        m_slot[k]        = s * Ways + w;
        return s * Ways + w;
      end
    end
    for (int e = 0; e < CamN; e++) begin
      if (!m_cam_used[e]) begin
        m_cam_used[e] = 1;
        m_slot[k]     = Cfg.filt_hashed + e;
        return Cfg.filt_hashed + e;
      end
    end
    status = 1;
    return 0;
  endfunction

  function automatic int unplace(logic [47:0] mac, bit vm, int vid, output int status);
    logic [60:0] k;
    int          sl;
    k = fkey(mac, vm, vid);
    if (!m_slot.exists(k)) begin
      status = 2;
      return 0;
    end
    status = 0;
    sl     = m_slot[k];
    if (sl < Cfg.filt_hashed) m_way_used[sl/Ways][sl%Ways] = 0;
    else m_cam_used[sl-Cfg.filt_hashed] = 0;
    m_slot.delete(k);
    return sl;
  endfunction

  task automatic add(logic [47:0] mac, bit vm, int vid, logic [63:0] map);
    int st;
    int sl;
    sl = place(mac, vm, vid, st);
    filt(0, mac, vm, vid, map, st, sl);
  endtask

  task automatic del(logic [47:0] mac, bit vm, int vid);
    int st;
    int sl;
    sl = unplace(mac, vm, vid, st);
    filt(1, mac, vm, vid, 0, st, sl);
  endtask

  // ---------------------------------------------------------------------------------------
  // Header drivers and classification monitors, one per port
  // ---------------------------------------------------------------------------------------
  ebt_rx_hdr_t send_q [NumPorts] [$];
  ebt_rx_cls_t exp_q  [NumPorts] [$];
  longint      acc_cyc[NumPorts] [$];
  int          n_sent [NumPorts];
  int          n_recv [NumPorts];
  int          n_stall[NumPorts];
  int          kinds  [string];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    bit accepted;
    always @(posedge clk) begin
      accepted <= 1'b0;
      if (rst_n && hdr_valid[p] && hdr_ready[p]) begin
        frame_c fr;
        fr       = new();
        fr.h     = hdr[p];
        fr.t_acc = cycle;
        fr_q[p].push_back(fr);
        acc_cyc[p].push_back(cycle);
        n_sent[p]++;
        accepted <= 1'b1;
      end
      if (rst_n && hdr_valid[p] && !hdr_ready[p]) n_stall[p]++;
      if (rst_n && cls_valid[p] && cls_ready[p]) begin
        if (exp_q[p].size() == 0) begin
          fail($sformatf("port %0d: unexpected classification", p));
        end else begin
          ebt_rx_cls_t e;
          longint      t0;
          e  = exp_q[p].pop_front();
          t0 = acc_cyc[p].pop_front();
          if (cls[p] !== e) begin
            fail($sformatf("port %0d frame %0d:\n got %p\n exp %p", p, n_recv[p], cls[p], e));
          end
          if (lat_check && (cycle - t0 > 16)) begin
            fail($sformatf("port %0d: classification %0d cycles after its header", p, cycle - t0));
          end
        end
        n_recv[p]++;
      end
      cls_ready[p] <= bp_mode ? ($urandom_range(3) != 0) : 1'b1;
    end

    // Inputs change at the falling edge.
    always @(negedge clk) begin
      if (!rst_n) begin
        hdr_valid[p] = 1'b0;
      end else begin
        if (accepted) hdr_valid[p] = 1'b0;
        if (!hdr_valid[p] && (send_q[p].size() != 0) && !(gap_mode && $urandom_range(2) == 0)) begin
          hdr[p]       = send_q[p].pop_front();
          hdr_valid[p] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------
  // Model clock: in each cycle, first the reads of that cycle (stages of the frames in
  // flight), then the changes that become visible from the next cycle (filter commands at
  // their write edge, register writes at their acceptance). Boundary counters record frames
  // that read a part of the state in the last cycle before a change that alters their
  // result, or in the first cycle after it.
  // ---------------------------------------------------------------------------------------
  frame_c fr_q[NumPorts][$];
  int unsigned n_filt_old = 0;
  int unsigned n_filt_new = 0;
  int unsigned n_cmt_old = 0;  // frames that took the old copy in the commit's cycle
  int unsigned n_cmt_new = 0;  // frames that took the new copy in the cycle after
  int unsigned n_commits = 0;
  longint last_ev_t = -10;
  logic [60:0] last_ev_k;
  bit last_ev_in;  // presence and map of the key before the last command
  logic [63:0] last_ev_map;
  longint last_cmt_t[NumFunc];  // cycle of the function's last commit
  int refresh_f[$];  // commits whose refresh the model applies at the end of refresh_t
  longint refresh_t[$];

  // Shadow words, as RSS_KEY and RSS_IND read them.
  function automatic logic [31:0] key_word(int f, int w);
    int b;
    b = !m_bank[f];
    return {m_key[f][b][4*w], m_key[f][b][4*w+1], m_key[f][b][4*w+2], m_key[f][b][4*w+3]};
  endfunction

  function automatic logic [31:0] ind_word(int f, int w);
    int b;
    b = !m_bank[f];
    return (32'(m_ind[f][b][2*w+1]) << 16) | 32'(m_ind[f][b][2*w]);
  endfunction

  // Hash and table entry a frame would get from copy b.
  function automatic longint unsigned rss_result(frame_c fr, int b);
    ebt_hash_type_e t;
    byte unsigned   k [40];
    int unsigned    h;
    for (int i = 0; i < 40; i++) k[i] = m_key[fr.f][b][i];
    h = toeplitz(k, hash_input(fr.h, t));
    return {h, 32'(m_ind[fr.f][b][h%RssN])};
  endfunction

  initial begin
    for (int f = 0; f < NumFunc; f++) last_cmt_t[f] = -10;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      bit reg_wr;
      bit is_key_wr;
      bit is_ind_wr;
      bit is_commit_wr;
      bit fn_rst;
      int wf;
      int ww;
      reg_wr = req_valid && req_ready && req.wr;
      wf = int'(req.func);
      // A function's RSS_KEY, RSS_IND and RSS_COMMIT writes are ignored during its reset.
      fn_rst = (wf < NumFunc) && fcfg[wf].flr_active;
      is_commit_wr = reg_wr && !req.pf && (req.addr == 12'h234) && (wf < NumFunc) &&
          req.wdata[0] && !fn_rst;
      is_key_wr = reg_wr && !req.pf && (req.addr >= 12'h200) && (req.addr < 12'h228) &&
          (wf < NumFunc) && !fn_rst;
      is_ind_wr = reg_wr && !req.pf && (req.addr >= 12'h300) &&
          (req.addr < 12'h300 + 4 * (RssN / 2)) && (wf < NumFunc) && !fn_rst;
      ww = is_key_wr ? (int'(req.addr) - 'h200) / 4 : (int'(req.addr) - 'h300) / 4;
      // (a) Reads of this cycle.
      for (int p = 0; p < NumPorts; p++) begin
        foreach (fr_q[p][i]) begin
          frame_c fr;
          fr = fr_q[p][i];
          if (cycle == fr.t_acc + 1) begin
            bit          h1;
            logic [63:0] m1;
            stage_filter(fr);
            if (cmd_due_q.size() != 0 && cmd_due_t[0] == cycle && cmd_due_q[0].status == 0) begin
              filt_lookup(fr.h, 1, cmd_due_q[0].k, !cmd_due_q[0].del, cmd_due_q[0].map, h1, m1);
              if ((h1 != fr.hit) || (m1 != fr.map)) n_filt_old++;
            end
            if (last_ev_t == cycle - 1) begin
              filt_lookup(fr.h, 1, last_ev_k, last_ev_in, last_ev_map, h1, m1);
              if ((h1 != fr.hit) || (m1 != fr.map)) n_filt_new++;
            end
          end
          if (cycle == fr.t_acc + 3) begin
            stage_decide(fr);
            // A frame of a function with RSS on whose result differs between the copies,
            // taking its copy in the cycle of a commit (old) or in the cycle after (new).
            if ((fr.dec == 2) && fr.rss_en && (rss_result(fr, 0) != rss_result(fr, 1))) begin
              if (is_commit_wr && (wf == fr.f)) n_cmt_old++;
              if (last_cmt_t[fr.f] == cycle - 1) n_cmt_new++;
            end
          end
          if (cycle == fr.t_acc + 4) stage_em(fr);
          if (cycle == fr.t_acc + 5) stage_ind(fr);
          if (cycle == fr.t_acc + 6) exp_q[p].push_back(stage_final(fr));
        end
        while ((fr_q[p].size() != 0) && (cycle >= fr_q[p][0].t_acc + 6)) void'(fr_q[p].pop_front());
      end
      // (b) Filter commands whose table write is at the end of this cycle.
      while (cmd_due_q.size() != 0 && cmd_due_t[0] == cycle) begin
        cmd_eff_t c;
        c = cmd_due_q.pop_front();
        void'(cmd_due_t.pop_front());
        if (c.status == 0) begin
          last_ev_t   = cycle;
          last_ev_k   = c.k;
          last_ev_in  = m_filt.exists(c.k);
          last_ev_map = last_ev_in ? m_filt[c.k] : '0;
          if (c.del) m_filt.delete(c.k);
          else m_filt[c.k] = c.map;
        end
      end
      // (b2) Shadow refresh: the new shadow holds the committed copy from the end of the
      //      second cycle after the commit (the frames that took the old copy in the
      //      commit's cycle have read their table entry by then).
      while ((refresh_t.size() != 0) && (refresh_t[0] == cycle)) begin
        int f;
        f = refresh_f.pop_front();
        void'(refresh_t.pop_front());
        m_key[f][!m_bank[f]] = m_key[f][m_bank[f]];
        m_ind[f][!m_bank[f]] = m_ind[f][m_bank[f]];
      end
      // (c) Register writes accepted in this cycle: shadow words, commits, settings.
      if (is_key_wr) begin
        for (int b = 0; b < 4; b++) m_key[wf][!m_bank[wf]][4*ww+b] = req.wdata[31-8*b-:8];
      end
      if (is_ind_wr) begin
        m_ind[wf][!m_bank[wf]][2*ww]   = int'(req.wdata[9:0]);
        m_ind[wf][!m_bank[wf]][2*ww+1] = int'(req.wdata[25:16]);
      end
      if (is_commit_wr) begin
        m_bank[wf]     = !m_bank[wf];
        last_cmt_t[wf] = cycle;
        n_commits++;
        refresh_f.push_back(wf);
        refresh_t.push_back(cycle + 2);
      end
      if (reg_wr && !req.pf && (req.addr == 12'h230) && (wf < NumFunc)) m_rss_en[wf] = req.wdata[0];
      if (reg_wr && req.pf && (req.addr == 12'h900) && (wf < NumFunc)) m_defq[wf] = req.wdata[9:0];
      if (reg_wr && req.pf && (req.addr == 12'h904)) m_miss_to_pf = req.wdata[0];
      if (reg_wr && req.pf && (req.addr == 12'h920) && (req.wdata[1:0] != 0)) begin
        if (cmd_eff_q.size() == 0) $fatal(1, "filter command without a model entry");
        cmd_due_q.push_back(cmd_eff_q.pop_front());
        cmd_due_t.push_back(cycle + 2);
      end
    end
  end

  task automatic drain();
    int guard;
    bit busy;
    guard = 0;
    do begin
      @(negedge clk);
      busy = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if ((send_q[p].size() != 0) || hdr_valid[p] || (exp_q[p].size() != 0) ||
            (fr_q[p].size() != 0)) begin
          busy = 1;
        end
      end
      guard++;
      if (guard > 100000) $fatal(1, "drain timeout");
    end while (busy);
  endtask

  function automatic ebt_rx_hdr_t mk_hdr(logic [47:0] dmac, bit vlan, int vid, int l3, int l4,
                                         bit frag);
    ebt_rx_hdr_t h;
    h          = '0;
    h.dmac     = dmac;
    h.smac     = {$urandom, $urandom};
    h.vlan     = vlan;
    h.vlan_tci = vlan ? {4'(3'($urandom_range(7)) << 1), 12'(vid)} : 16'h0;
    h.l3_type  = ebt_l3_type_e'(l3);
    h.l4_type  = ebt_l4_type_e'(l4);
    h.fragment = frag;
    if (l3 == 1) begin
      h.src_ip = {96'h0, 32'($urandom)};
      h.dst_ip = {96'h0, 32'($urandom)};
    end else if (l3 == 2) begin
      h.src_ip = {$urandom, $urandom, $urandom, $urandom};
      h.dst_ip = {$urandom, $urandom, $urandom, $urandom};
    end
    if (l4 != 0) begin
      h.src_port = 16'($urandom);
      h.dst_port = 16'($urandom);
    end
    return h;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------
  int unsigned        seed;
  int                 n_hdrs;
  logic        [47:0] mac_a;
  logic        [47:0] mac_b;
  logic        [47:0] mac_v;
  logic        [47:0] mac_m;
  logic        [47:0] mac_set[$];
  logic        [47:0] pool   [$];
  int                 f_rss;
  int                 f_off;

  // Published verification vectors: {source, destination, ports, IPv4 hash, with TCP}.
  typedef struct {
    logic [31:0] src;
    logic [31:0] dst;
    int unsigned sport;
    int unsigned dport;
    int unsigned h_ip;
    int unsigned h_tcp;
  } vec4_t;
  typedef struct {
    logic [127:0] src;
    logic [127:0] dst;
    int unsigned  sport;
    int unsigned  dport;
    int unsigned  h_ip;
    int unsigned  h_tcp;
  } vec6_t;

  vec4_t v4[5] = '{
    '{
      {8'd66, 8'd9, 8'd149, 8'd187},
      {8'd161, 8'd142, 8'd100, 8'd80},
      2794,
      1766,
      32'h323e8fc2,
      32'h51ccc178
    },
    '{
      {8'd199, 8'd92, 8'd111, 8'd2},
      {8'd65, 8'd69, 8'd140, 8'd83},
      14230,
      4739,
      32'hd718262a,
      32'hc626b0ea
    },
    '{
      {8'd24, 8'd19, 8'd198, 8'd95},
      {8'd12, 8'd22, 8'd207, 8'd184},
      12898,
      38024,
      32'hd2d0a5de,
      32'h5c2b394a
    },
    '{
      {8'd38, 8'd27, 8'd205, 8'd30},
      {8'd209, 8'd142, 8'd163, 8'd6},
      48228,
      2217,
      32'h82989176,
      32'hafc7327f
    },
    '{
      {8'd153, 8'd39, 8'd163, 8'd191},
      {8'd202, 8'd188, 8'd127, 8'd2},
      44251,
      1303,
      32'h5d1809c5,
      32'h10e828a2
    }
  };

  vec6_t v6[3] = '{
    '{
      128'h3ffe_2501_0200_1fff_0000_0000_0000_0007,
      128'h3ffe_2501_0200_0003_0000_0000_0000_0001,
      2794,
      1766,
      32'h2cc18cd5,
      32'h40207d3d
    },
    '{
      128'h3ffe_0501_0008_0000_0260_97ff_fe40_efab,
      128'hff02_0000_0000_0000_0000_0000_0000_0001,
      14230,
      4739,
      32'h0f0c461c,
      32'hdde51bbf
    },
    '{
      128'h3ffe_1900_4545_0003_0200_f8ff_fe21_67cf,
      128'hfe80_0000_0000_0000_0200_f8ff_fe21_67cf,
      44251,
      38024,
      32'h4b61e985,
      32'h02d1feef
    }
  };

  function automatic logic [47:0] mac_in_set(int s, int n);
    logic [47:0] m;
    do m = {8'h02, 8'(n), $urandom} & ~48'h0100_0000_0000; while (set_of(m, SetW) != s);
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Exact-match commands through the registers (page function page, owner on the PF page)
  // ---------------------------------------------------------------------------------------
  localparam int EmOfs = 'h240;  // EM_KEY_SRC[0]; EM_CMD at +0x34, EM_COUNT at +0x38
  int unsigned n_em_status[5] = '{0, 0, 0, 0, 0};

  task automatic em_cmd(int page, int op, int owner, ebt_rx_hdr_t h, int t, int q,
                        int unsigned mark, int slot_in, int exp_status, output int slot);
    logic        [324:0] k;
    int unsigned         d;
    int                  guard;
    k = em_key(h, 0);
    if (op != 4) begin
      for (int i = 0; i < 4; i++) wr(0, page, EmOfs + 4 * i, k[160+32*i+:32]);
      for (int i = 0; i < 4; i++) wr(0, page, EmOfs + 16 + 4 * i, k[32+32*i+:32]);
      wr(0, page, EmOfs + 'h20, k[31:0]);
      wr(0, page, EmOfs + 'h24, (32'(k[291:288]) << 4) | 32'(k[293:292]));
      wr(0, page, EmOfs + 'h28, 0);
      wr(0, page, EmOfs + 'h2C, (q << 16) | t);
      wr(0, page, EmOfs + 'h30, mark);
    end
    wr(0, page, EmOfs + 'h34, (op << 28) | (owner << 20) | slot_in);
    guard = 0;
    do begin
      rd(0, page, EmOfs + 'h34, d);
      guard++;
      // A command waits in the table behind a function-level reset walk (Dual 1,024 cycles).
      if (guard > 2000) $fatal(1, "EM_CMD stays busy");
    end while (d[31]);
    slot = int'(d[11:0]);
    n_em_status[d[18:16]]++;
    if (int'(d[18:16]) != exp_status) begin
      fail($sformatf(
           "EM_CMD op %0d page %0d owner %0d: status %0d, expected %0d",
           op,
           page,
           owner,
           d[18:16],
           exp_status
           ));
    end
  endtask

  // Sends n frames of each header on every port, drains, and checks every classification.
  task automatic em_send(ebt_rx_hdr_t hs[$], int n);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < n; i++) foreach (hs[j]) send_q[p].push_back(hs[j]);
    end
    drain();
  endtask

  task automatic em_phase();
    ebt_rx_hdr_t h     [4];
    ebt_rx_hdr_t hs    [$];
    ebt_rx_hdr_t other;
    int          sl    [4];
    int          s;
    int          fe;
    int          fo;
    int unsigned d;
    int          n;
    fe             = f_rss;
    fo             = (f_rss + 1) % NumFunc;
    h[0]           = mk_hdr(mac_a, 0, 0, 1, 1, 0);  // IPv4 TCP: queue
    h[1]           = mk_hdr(mac_a, 0, 0, 2, 2, 0);  // IPv6 UDP: mark
    h[2]           = mk_hdr(mac_a, 1, 7, 1, 1, 1);  // IPv4 fragment (no ports): drop
    h[3]           = mk_hdr(mac_a, 0, 0, 2, 1, 0);  // IPv6 TCP: queue and mark
    other          = h[0];
    other.src_port = other.src_port + 16'd1;  // one key bit apart: a miss
    foreach (h[i]) hs.push_back(h[i]);
    hs.push_back(other);
    set_rss(fe, 1);
    // Before any entry: every frame as RSS says.
    em_send(hs, 2);
    // Quota of three: the fourth add is full until the quota grows.
    wr(1, fe, 'h928, 3);
    rd(1, fe, 'h928, d);
    if (d != 3) fail($sformatf("EM_QUOTA reads %0d", d));
    em_cmd(fe, 1, 0, h[0], 0, 1 % QPerF, 0, 0, 0, sl[0]);
    m_em[em_key(h[0], fe)] = '{0, 1 % QPerF, 0};
    em_cmd(0, 1, fe, h[1], 2, 0, 32'hCAFE_F00D, 0, 0, sl[1]);  // by the PF for fe
    m_em[em_key(h[1], fe)] = '{2, 0, 32'hCAFE_F00D};
    em_cmd(fe, 1, 0, h[2], 1, 0, 0, 0, 0, sl[2]);
    m_em[em_key(h[2], fe)] = '{1, 0, 0};
    em_cmd(fe, 1, 0, h[3], 3, 0, 32'h1234_5678, 0, 1, s);  // quota reached: full
    wr(1, fe, 'h928, 4);
    em_cmd(fe, 1, 0, h[3], 3, 0, 32'h1234_5678, 0, 0, sl[3]);
    m_em[em_key(h[3], fe)] = '{3, 0, 32'h1234_5678};
    em_cmd(fe, 1, 0, h[0], 1, 0, 0, 0, 2, s);  // duplicate: nothing changes
    if (s != sl[0]) fail($sformatf("duplicate add reports slot %0d, entry at %0d", s, sl[0]));
    rd(1, fe, 'h92C, d);
    if (d != 4) fail($sformatf("EM_USED %0d, expected 4", d));
    n = 3;
    em_send(hs, n);
    // Query by the owner and by the PF; another function's query of the same tuple is of its
    // own key (not found).
    em_cmd(fe, 3, 0, h[3], 0, 0, 0, 0, 0, s);
    if (s != sl[3]) fail("query slot");
    rd(0, fe, EmOfs + 'h2C, d);
    if (d != 32'h3) fail($sformatf("EM_ACT after the query %h", d));
    rd(0, fe, EmOfs + 'h30, d);
    if (d != 32'h1234_5678) fail($sformatf("EM_MARK after the query %h", d));
    em_cmd(0, 3, fe, h[1], 0, 0, 0, 0, 0, s);
    rd(0, 0, EmOfs + 'h30, d);
    if (d != 32'hCAFE_F00D) fail($sformatf("EM_MARK of the PF's query %h", d));
    em_cmd(fo, 3, 0, h[1], 0, 0, 0, 0, 3, s);
    // Hit counters: the owner and the PF read them; another function may not.
    for (int i = 0; i < 4; i++) begin
      em_cmd(fe, 4, 0, h[i], 0, 0, 0, sl[i], 0, s);
      rd(0, fe, EmOfs + 'h38, d);
      if (d != 32'(n * NumPorts)) begin
        fail($sformatf("EM_COUNT of entry %0d: %0d, expected %0d", i, d, n * NumPorts));
      end
    end
    em_cmd(0, 4, 0, h[0], 0, 0, 0, sl[0], 0, s);
    rd(0, 0, EmOfs + 'h38, d);
    if (d != 32'(n * NumPorts)) fail($sformatf("EM_COUNT read by the PF: %0d", d));
    em_cmd(fo, 4, 0, h[0], 0, 0, 0, sl[0], 4, s);
    em_cmd(fe, 4, 0, h[0], 0, 0, 0, 4095, 3, s);  // past the table
    // Delete, then the frames of that flow fall through to RSS; a second delete is not found.
    em_cmd(fe, 2, 0, h[0], 0, 0, 0, 0, 0, s);
    m_em.delete(em_key(h[0], fe));
    em_cmd(fe, 2, 0, h[0], 0, 0, 0, 0, 3, s);
    em_cmd(fe, 4, 0, h[0], 0, 0, 0, sl[0], 3, s);  // empty slot
    // Re-added with a queue out of range: RX_DEFQ; the new entry counts from zero.
    em_cmd(fe, 1, 0, h[0], 0, QPerF + 1, 0, 0, 0, s);
    m_em[em_key(h[0], fe)] = '{0, QPerF + 1, 0};
    em_send(hs, 1);
    em_cmd(fe, 4, 0, h[0], 0, 0, 0, s, 0, s);
    rd(0, fe, EmOfs + 'h38, d);
    if (d != 32'(NumPorts)) fail($sformatf("EM_COUNT of the re-added entry: %0d", d));
    // Function-level reset: the entries are deleted by the walk, the operands read zero, the
    // quota survives; commands of the function are ignored meanwhile.
    @(negedge clk);
    fcfg[fe].flr_active = 1'b1;
    m_rss_en[fe]        = 0;
    m_bank[fe]          = 0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 40; i++) m_key[fe][b][i] = 0;
      for (int i = 0; i < RssN; i++) m_ind[fe][b][i] = 0;
    end
    foreach (h[i]) if (m_em.exists(em_key(h[i], fe))) m_em.delete(em_key(h[i], fe));
    @(negedge clk);
    if (!scrub_busy[fe]) fail("scrub busy low at the start of the function's reset");
    rd(0, fe, EmOfs + 'h30, d);
    if (d != 0) fail("EM_MARK not zero during the function's reset");
    n = 0;
    while (scrub_busy[fe]) begin
      @(negedge clk);
      n++;
      if (n > 4 * Cfg.em_hashed + 100000) $fatal(1, "function-level reset scrub does not end");
    end
    rd(1, fe, 'h92C, d);
    if (d != 0) fail($sformatf("EM_USED %0d after the function-level reset", d));
    rd(1, fe, 'h928, d);
    if (d != 4) fail("EM_QUOTA did not survive the function-level reset");
    rd(0, fe, EmOfs + 'h34, d);
    if (d != 0) fail($sformatf("EM_CMD reads %h after the function-level reset", d));
    @(negedge clk);
    fcfg[fe].flr_active = 1'b0;
    for (int i = 0; i < 4; i++) em_cmd(0, 3, fe, h[i], 0, 0, 0, 0, 3, s);
    em_send(hs, 1);
    foreach (n_em_status[i]) if (n_em_status[i] == 0) fail($sformatf("no EM status %0d", i));
  endtask

  // An add that the placement rule says must succeed (the phase's frames need the entry).
  task automatic add_present(logic [47:0] mac, logic [63:0] map);
    add(mac, 0, 0, map);
    if (!m_slot.exists(fkey(mac, 0, 0))) fail($sformatf("test error: no room for %h", mac));
  endtask

  // A function in function-level reset as a destination (interface specification,
  // "Function-level reset", step 1; classifier page, "Decision" and "Exact-match five-tuple
  // table"): it stays in every filter map, so a unicast frame of it alone or beside a
  // disabled function is classified to it (its RX_DEFQ: RSS_CTRL.enable is held at zero)
  // and a unicast frame beside another enabled function, a multicast and a broadcast frame
  // are replicated with it in the map; rxbuf then refuses its part and counts it for it. Its
  // exact-match entries (queue, drop, mark) do not act on its frames: its reset starts while
  // another function's walk runs, so they are still held in their buckets while its frames
  // are looked up. Frames before, during and after the reset are checked against the model.
  task automatic flr_dest_phase();
    int                  fx;
    int                  fy;
    int                  s;
    int unsigned         d;
    int                  guard;
    logic         [47:0] m_ux;  // unicast, fx alone
    logic         [47:0] m_uxy;  // unicast, fx and fy
    logic         [47:0] m_uxo;  // unicast, fx and f_off (disabled)
    logic         [47:0] m_mx;  // multicast, fx alone
    logic         [47:0] m_mxy;  // multicast, fx and fy
    ebt_rx_hdr_t         h_q;  // flows of fx's entries: queue,
    ebt_rx_hdr_t         h_d;  // drop,
    ebt_rx_hdr_t         h_m;  // mark
    ebt_rx_hdr_t         h_n;  // no entry
    ebt_rx_hdr_t         hs                                         [ $];
    ebt_rx_hdr_t         h;
    byte unsigned        k                                          [40];
    fx    = 2 % NumFunc;
    fy    = f_rss;
    m_ux  = 48'h02_00_00_00_0C_01;
    m_uxy = 48'h02_00_00_00_0C_02;
    m_uxo = 48'h02_00_00_00_0C_03;
    m_mx  = 48'h01_00_5E_00_0C_04;
    m_mxy = 48'h01_00_5E_00_0C_05;
    // Room in the filter: the entries of the placement section go (the run-time section
    // deletes them first anyway).
    foreach (mac_set[i]) del(mac_set[i], 0, 0);
    add_present(m_ux, 64'd1 << fx);
    add_present(m_uxy, (64'd1 << fx) | (64'd1 << fy));
    add_present(m_uxo, (64'd1 << fx) | (64'd1 << f_off));
    add_present(m_mx, 64'd1 << fx);
    add_present(m_mxy, (64'd1 << fx) | (64'd1 << fy));
    // fx: RSS onto queue 1, RX_DEFQ 0, and three exact-match entries.
    foreach (k[i]) k[i] = 8'($urandom);
    set_key(fx, k);
    for (int w = 0; w < RssN / 2; w++) set_ind(fx, 1, 1, w);
    commit_now(fx);
    set_rss(fx, 1);
    set_defq(fx, 0);
    h_q          = mk_hdr(m_ux, 0, 0, 1, 1, 0);
    h_d          = mk_hdr(m_ux, 0, 0, 1, 2, 0);
    h_m          = mk_hdr(m_ux, 0, 0, 2, 1, 0);
    h_n          = mk_hdr(m_ux, 0, 0, 1, 1, 0);
    h_n.src_port = h_q.src_port + 16'd1;
    h_n.src_ip   = h_q.src_ip;
    h_n.dst_ip   = h_q.dst_ip;
    h_n.dst_port = h_q.dst_port;
    wr(1, fx, 'h928, 3);
    em_cmd(fx, 1, 0, h_q, 0, QPerF - 1, 0, 0, 0, s);
    m_em[em_key(h_q, fx)] = '{0, QPerF - 1, 0};
    em_cmd(fx, 1, 0, h_d, 1, 0, 0, 0, 0, s);
    m_em[em_key(h_d, fx)] = '{1, 0, 0};
    em_cmd(fx, 1, 0, h_m, 2, 0, 32'hBEEF_0C01, 0, 0, s);
    m_em[em_key(h_m, fx)] = '{2, 0, 32'hBEEF_0C01};
    // The frames, in this order on every port: the entries' flows to fx alone and beside the
    // disabled function first (looked up in the first cycles of the reset), then a flow
    // without an entry to each entry of the phase, broadcast (the disabled function removed,
    // fx kept), a disabled function alone (no destination), a miss, fy alone.
    hs                    = {};
    hs.push_back(h_q);
    hs.push_back(h_d);
    hs.push_back(h_m);
    h      = h_q;
    h.dmac = m_uxo;
    hs.push_back(h);
    h      = h_d;
    h.dmac = m_uxo;
    hs.push_back(h);
    h      = h_m;
    h.dmac = m_uxo;
    hs.push_back(h);
    begin
      logic [47:0] ms[9];
      ms = '{
        m_ux,
        m_uxy,
        m_uxo,
        m_mx,
        m_mxy,
        mac_b,
        48'h02_00_00_00_00_0F,
        48'h02_00_DE_AD_0C_00,
        mac_a
      };
      foreach (ms[i]) begin
        h      = h_n;
        h.dmac = ms[i];
        hs.push_back(h);
        hs.push_back(mk_hdr(ms[i], 0, 0, 2, 2, 0));
      end
    end
    // Before the reset: the entries act, RSS steers fx's other frames onto queue 1.
    em_send(hs, 1);
    // The disabled function's reset starts its walk (it holds no entry); two cycles later
    // fx's reset starts, and fx's frames are looked up while that walk still runs.
    @(negedge clk);
    fcfg[f_off].flr_active = 1'b1;
    m_rss_en[f_off]        = 0;
    m_bank[f_off]          = 0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 40; i++) m_key[f_off][b][i] = 0;
      for (int i = 0; i < RssN; i++) m_ind[f_off][b][i] = 0;
    end
    em_held_until = cycle + 2 * EmBuckets - 1;
    repeat (2) @(negedge clk);
    fcfg[fx].flr_active = 1'b1;
    m_rss_en[fx]        = 0;
    m_bank[fx]          = 0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 40; i++) m_key[fx][b][i] = 0;
      for (int i = 0; i < RssN; i++) m_ind[fx][b][i] = 0;
    end
    // The walk deletes the entries; the model drops them now, as they do not act meanwhile.
    em_held_key[em_key(h_q, fx)] = 1;
    em_held_key[em_key(h_d, fx)] = 1;
    em_held_key[em_key(h_m, fx)] = 1;
    foreach (em_held_key[hk]) m_em.delete(hk);
    em_send(hs, 1);
    if (em_rst_held == 0)
      fail("no frame of the function in reset looked up while its entries were held");
    guard = 0;
    while (scrub_busy[fx] || scrub_busy[f_off]) begin
      @(negedge clk);
      guard++;
      if (guard > 200000) $fatal(1, "function-level reset scrubs do not end");
    end
    rd(1, fx, 'h92C, d);
    if (d != 0) fail($sformatf("EM_USED of function %0d is %0d after its reset", fx, d));
    rd(0, fx, 12'h230, d);
    if (d != 0) fail("RSS_CTRL not cleared by the function-level reset");
    @(negedge clk);
    fcfg[fx].flr_active    = 1'b0;
    fcfg[f_off].flr_active = 1'b0;
    em_held_key.delete();
    // After the reset: no entry, RSS off, every frame of fx on RX_DEFQ.
    em_send(hs, 1);
    $display("function-level reset destinations: %0d lookups of the function in reset %s",
             em_rst_held, "while its exact-match entries were held");
    del(m_ux, 0, 0);
    del(m_uxy, 0, 0);
    del(m_uxo, 0, 0);
    del(m_mx, 0, 0);
    del(m_mxy, 0, 0);
  endtask

  initial begin
    int unsigned d;
    int          tgt;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("hdrs=%d", n_hdrs)) n_hdrs = 3000;
    void'($urandom(seed));
    for (int p = 0; p < NumPorts; p++) begin
      hdr_valid[p] = 1'b0;
      hdr[p]       = '0;
      cls_ready[p] = 1'b1;
      n_sent[p]    = 0;
      n_recv[p]    = 0;
      n_stall[p]   = 0;
    end
    f_rss = 1;
    f_off = 3;
    for (int f = 0; f < NumFunc; f++) begin
      fcfg[f]           = '0;
      fcfg[f].enable    = (f != f_off);
      fcfg[f].rxq_base  = QID_W'(f * QPerF);
      fcfg[f].rxq_count = (QID_W + 1)'(QPerF);
      m_defq[f]         = 0;
      m_rss_en[f]       = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // 0. Accesses during other functions' scrubs after reset (functions in index order): an
    // access of function 1, whose scrub is done, waits at most the one cycle of a paused scrub
    // (no refresh runs); one of the last function, whose scrub is pending, waits for that
    // scrub and lands after it. The scrubs still end with zero tables.
    if (NumFunc >= 3) begin
      int          fl;
      int          guard;
      longint      c0;
      int unsigned d0;
      fl    = NumFunc - 1;
      guard = 0;
      while (scrub_busy[1]) begin
        @(negedge clk);
        guard++;
        if (guard > 4 * NumFunc * RefreshWords) $fatal(1, "function 1's scrub does not end");
      end
      if (!scrub_busy[2] || !scrub_busy[fl]) fail("later functions' scrubs not pending");
      c0 = cycle;
      wr(0, 1, 12'h200 + 4 * 3, 32'hA5C3_0F01);
      if (last_acc_t - c0 > 2) begin
        fail(
          $sformatf(
          "RSS_KEY write of function 1 waited %0d cycles during function 2's scrub", last_acc_t - c0
          ));
      end
      c0 = cycle;
      wr(0, 1, 12'h300 + 4 * 1, (5 << 16) | 3);
      if (last_acc_t - c0 > 2) begin
        fail($sformatf(
             "RSS_IND write of function 1 waited %0d cycles during a scrub", last_acc_t - c0));
      end
      c0 = cycle;
      rd(0, 1, 12'h200 + 4 * 3, d0);
      if (last_acc_t - c0 > 2) begin
        fail($sformatf(
             "RSS_KEY read of function 1 waited %0d cycles during a scrub", last_acc_t - c0));
      end
      if (d0 != 32'hA5C3_0F01) fail($sformatf("RSS_KEY[3] of function 1 reads %h", d0));
      rd(0, 1, 12'h300 + 4 * 1, d0);
      if (d0 != ((5 << 16) | 3)) fail($sformatf("RSS_IND[1] of function 1 reads %h", d0));
      if (!scrub_busy[fl]) fail("the accesses did not meet another function's scrub");
      // The last function's write waits for its own scrub.
      wr(0, fl, 12'h200 + 4 * 5, 32'h1234_5678);
      if (scrub_busy[fl]) fail("RSS_KEY write accepted before the function's scrub ended");
      rd(0, fl, 12'h200 + 4 * 5, d0);
      if (d0 != 32'h1234_5678) fail($sformatf("RSS_KEY[5] of function %0d reads %h", fl, d0));
      rd(0, fl, 12'h300 + 4 * 1, d0);
      if (d0 != 0) fail($sformatf("RSS_IND[1] of function %0d not scrubbed: %h", fl, d0));
      rd(0, 1, 12'h200 + 4 * 3, d0);
      if (d0 != 32'hA5C3_0F01) fail("function 1's RSS_KEY[3] changed by other scrubs");
      for (int f = 2; f < fl; f++) begin
        rd(0, f, 12'h300 + 4 * 1, d0);
        if (d0 != 0) fail($sformatf("RSS_IND[1] of function %0d not scrubbed: %h", f, d0));
        rd(0, f, 12'h200 + 4 * 3, d0);
        if (d0 != 0) fail($sformatf("RSS_KEY[3] of function %0d not scrubbed: %h", f, d0));
      end
      // Shadow words back to zero (the active copies were never written).
      wr(0, 1, 12'h200 + 4 * 3, 0);
      wr(0, 1, 12'h300 + 4 * 1, 0);
      wr(0, fl, 12'h200 + 4 * 5, 0);
    end

    // Reset values.
    rd(1, 0, 12'h904, d);
    if (d != 1) fail("RX_MISS does not reset to 1");
    rd(1, 0, 12'h924, d);
    if (d != 0) fail("FILT_MISSES does not reset to 0");
    // RSS tables are scrubbed after reset (the read waits for the scrub).
    rd(0, 2 % NumFunc, 12'h200 + 4 * 3, d);
    if (d != 0) fail("RSS_KEY not zero after reset");
    rd(0, 1, 12'h300 + 4 * (RssN / 2 - 1), d);
    if (d != 0) fail("RSS_IND not zero after reset");
    for (int f = 0; f < NumFunc; f++) begin
      m_bank[f] = 0;
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < 40; i++) m_key[f][b][i] = 0;
        for (int i = 0; i < RssN; i++) m_ind[f][b][i] = 0;
      end
    end
    rd(0, 2 % NumFunc, 12'h234, d);
    if (d != 0) fail($sformatf("RSS_COMMIT reads %h after reset, expected 0", d));

    // 1. Toeplitz model against the specification's vectors.
    foreach (v4[i]) begin
      ebt_rx_hdr_t    h;
      ebt_hash_type_e t;
      h          = mk_hdr(48'h0, 0, 0, 1, 1, 0);
      h.src_ip   = {96'h0, v4[i].src};
      h.dst_ip   = {96'h0, v4[i].dst};
      h.src_port = 16'(v4[i].sport);
      h.dst_port = 16'(v4[i].dport);
      if (toeplitz(RSS_VERIFY_KEY, hash_input(h, t)) != v4[i].h_tcp) fail("model: IPv4 TCP");
      h.l4_type = L4_NONE;
      if (toeplitz(RSS_VERIFY_KEY, hash_input(h, t)) != v4[i].h_ip) fail("model: IPv4");
    end
    foreach (v6[i]) begin
      ebt_rx_hdr_t    h;
      ebt_hash_type_e t;
      h          = mk_hdr(48'h0, 0, 0, 2, 1, 0);
      h.src_ip   = v6[i].src;
      h.dst_ip   = v6[i].dst;
      h.src_port = 16'(v6[i].sport);
      h.dst_port = 16'(v6[i].dport);
      if (toeplitz(RSS_VERIFY_KEY, hash_input(h, t)) != v6[i].h_tcp) fail("model: IPv6 TCP");
      h.l4_type = L4_NONE;
      if (toeplitz(RSS_VERIFY_KEY, hash_input(h, t)) != v6[i].h_ip) fail("model: IPv6");
    end

    // 2. RSS on function f_rss with the verification key; the unit against the vectors.
    mac_a = 48'h02_00_00_00_00_0A;
    set_key(f_rss, RSS_VERIFY_KEY);
    for (int w = 0; w < RssN / 2; w++) set_ind(f_rss, (2 * w) % QPerF, (2 * w + 1) % QPerF, w);
    commit_now(f_rss);
    set_rss(f_rss, 1);
    set_defq(f_rss, 1);
    add(mac_a, 0, 0, 64'd1 << f_rss);
    for (int p = 0; p < NumPorts; p++) begin
      foreach (v4[i]) begin
        ebt_rx_hdr_t h;
        h          = mk_hdr(mac_a, 0, 0, 1, 1 + (i % 2), 0);
        h.src_ip   = {96'h0, v4[i].src};
        h.dst_ip   = {96'h0, v4[i].dst};
        h.src_port = 16'(v4[i].sport);
        h.dst_port = 16'(v4[i].dport);
        send_q[p].push_back(h);
        h.l4_type = L4_NONE;
        send_q[p].push_back(h);
        h.l4_type  = L4_TCP;
        h.fragment = 1;  // fragments hash over the addresses only
        send_q[p].push_back(h);
      end
      foreach (v6[i]) begin
        ebt_rx_hdr_t h;
        h          = mk_hdr(mac_a, 1, 5, 2, 1, 0);
        h.src_ip   = v6[i].src;
        h.dst_ip   = v6[i].dst;
        h.src_port = 16'(v6[i].sport);
        h.dst_port = 16'(v6[i].dport);
        send_q[p].push_back(h);
        h.l4_type = L4_NONE;
        send_q[p].push_back(h);
      end
    end
    lat_check = 1;
    drain();
    // Published hashes seen directly on the output (the model matched them above).
    // Out-of-range indirection entry falls back to the default queue.
    set_ind(f_rss, QPerF + 3, 0, 0);
    commit_now(f_rss);
    for (int i = 0; i < 20; i++) send_q[0].push_back(mk_hdr(mac_a, 0, 0, 1, 1, 0));
    drain();
    // RSS disabled: default queue.
    set_rss(f_rss, 0);
    for (int i = 0; i < 10; i++) send_q[0].push_back(mk_hdr(mac_a, 0, 0, 2, 2, 0));
    drain();
    set_rss(f_rss, 1);
    kinds["rss vectors"] = 1;

    // 3. Filter placement: fill one set, overflow into the CAM, table full, delete, re-add,
    //    update in place.
    tgt                  = 1 % Sets;
    for (int i = 0; i < Ways + CamN + 1; i++) mac_set.push_back(mac_in_set(tgt, i));
    for (int i = 0; i < Ways + CamN + 1; i++) begin
      if (i < Ways + CamN) add(mac_set[i], 0, 0, 64'd1 << ((i % 2) ? 2 : 0));
      else begin
        int st;
        int sl;
        sl = place(mac_set[i], 0, 0, st);
        if (st != 1) fail("model: expected a full table");
        filt(0, mac_set[i], 0, 0, 64'd4, 1, 0);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      foreach (mac_set[i]) send_q[p].push_back(mk_hdr(mac_set[i], 0, 0, 1, 1, 0));
    end
    drain();
    del(mac_set[1], 0, 0);  // a way
    del(mac_set[1], 0, 0);  // not found
    del(mac_set[Ways+1], 0, 0);  // a CAM slot
    add(mac_set[Ways+CamN], 0, 0, 64'd1);  // takes the freed way
    add(mac_set[1], 0, 0, 64'd1 << 2);  // takes the freed CAM slot
    add(mac_set[0], 0, 0, 64'h5);  // update in place: now two functions
    add(mac_set[Ways], 0, 0, 64'h4);  // update in place of a CAM entry
    for (int p = 0; p < NumPorts; p++) begin
      foreach (mac_set[i]) send_q[p].push_back(mk_hdr(mac_set[i], 0, 0, 1, 2, 0));
    end
    drain();
    kinds["filter placement"] = 1;

    // 4. VLAN-specific and VLAN-agnostic entries; replication; disabled functions.
    mac_v                     = 48'h02_00_00_00_00_77;
    mac_b                     = 48'hFF_FF_FF_FF_FF_FF;
    mac_m                     = 48'h01_00_5E_00_00_FB;
    add(mac_v, 1, 100, 64'd1 << 2);
    add(mac_v, 0, 0, 64'd1 << f_rss);
    add(mac_b, 0, 0, (64'd1 << f_off) | 64'h7);
    add(mac_m, 1, 7, 64'd1 << 2);
    add(48'h02_00_00_00_00_0F, 0, 0, 64'd1 << f_off);  // only a disabled function
    for (int p = 0; p < NumPorts; p++) begin
      send_q[p].push_back(mk_hdr(mac_v, 1, 100, 1, 1, 0));
      send_q[p].push_back(mk_hdr(mac_v, 1, 200, 1, 1, 0));
      send_q[p].push_back(mk_hdr(mac_v, 0, 0, 2, 2, 0));
      send_q[p].push_back(mk_hdr(mac_b, 0, 0, 1, 2, 0));
      send_q[p].push_back(mk_hdr(mac_m, 1, 7, 1, 2, 0));
      send_q[p].push_back(mk_hdr(mac_m, 1, 8, 1, 2, 0));
      send_q[p].push_back(mk_hdr(48'h02_00_00_00_00_0F, 0, 0, 1, 1, 0));
    end
    drain();
    kinds["vlan and replication"] = 1;

    // 5. Miss policies and the miss counter.
    set_defq(0, 1 % QPerF);
    for (int i = 0; i < 8; i++) send_q[i%NumPorts].push_back(mk_hdr(48'h02_DE_AD, 0, 0, 1, 1, 0));
    drain();
    set_miss(0);
    for (int i = 0; i < 8; i++) send_q[i%NumPorts].push_back(mk_hdr(48'h02_BE_EF, 0, 0, 0, 0, 0));
    drain();
    set_miss(1);
    rd(1, 0, 12'h924, d);
    if (d != m_misses) fail($sformatf("FILT_MISSES %0d, expected %0d", d, m_misses));
    kinds["miss policies"] = 1;

    // 5b. Shadow and commit (section "RSS key and table: shadow and active copies"): shadow
    //     writes change no frame until the commit; reads return the shadow; the commit
    //     toggles the active copy; the refresh holds RSS writes for its words + 1 cycles and
    //     leaves the shadow equal to the committed copy, so a partial rewrite and a commit
    //     give the old copy with those words changed. Frames are checked by the model.
    begin
      longint       t_cmt;
      longint       t_next;
      int unsigned  bank0;
      byte unsigned k5     [40];
      foreach (k5[i]) k5[i] = 8'($urandom);
      rd(0, f_rss, 12'h234, d);
      bank0 = d[8];
      if (d[31] != 0) fail("RSS_COMMIT busy with no commit");
      set_key(f_rss, k5);
      for (int w = 0; w < RssN / 2; w++) set_ind(f_rss, (w + 1) % QPerF, (w + 2) % QPerF, w);
      for (int w = 0; w < 10; w++) begin
        rd(0, f_rss, 12'h200 + 4 * w, d);
        if (d != key_word(f_rss, w)) fail($sformatf("shadow RSS_KEY[%0d] reads %h", w, d));
      end
      // Frames still use the active copy (the model takes it).
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < 20; i++) send_q[p].push_back(mk_hdr(mac_a, 0, 0, 1 + (i % 2), 1, 0));
      end
      drain();
      commit(f_rss, t_cmt);
      rd(0, f_rss, 12'h234, d);
      if (d[8] == bank0[0]) fail("RSS_COMMIT: active copy did not toggle");
      if ((last_acc_t <= t_cmt + RefreshWords + 1) && (d[31] != 1)) begin
        fail("RSS_COMMIT not busy during the refresh");
      end
      // A shadow write right after the commit waits for the refresh.
      wr(0, f_rss, 12'h204, 32'hC0FF_EE00);
      t_next = last_acc_t;
      if ((t_next < t_cmt + RefreshWords + 2) || (t_next > t_cmt + RefreshWords + 3)) begin
        fail($sformatf(
             "shadow write accepted %0d cycles after the commit, expected %0d",
             t_next - t_cmt,
             RefreshWords + 2
             ));
      end
      rd(0, f_rss, 12'h234, d);
      if (d[31] != 0) fail("RSS_COMMIT still busy after the refresh");
      for (int w = 0; w < 10; w++) begin
        rd(0, f_rss, 12'h200 + 4 * w, d);
        if (d != key_word(f_rss, w)) fail($sformatf("refreshed RSS_KEY[%0d] reads %h", w, d));
      end
      for (int w = 0; w < RssN / 2; w++) begin
        rd(0, f_rss, 12'h300 + 4 * w, d);
        if (d != ind_word(f_rss, w)) fail($sformatf("refreshed RSS_IND[%0d] reads %h", w, d));
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < 20; i++) send_q[p].push_back(mk_hdr(mac_a, 0, 0, 1 + (i % 2), 1, 0));
      end
      drain();
      // Partial rewrite: one table word, then commit; the rest of the copy is kept.
      set_ind(f_rss, QPerF - 1, 0, 0);
      commit_now(f_rss);
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < 40; i++) send_q[p].push_back(mk_hdr(mac_a, 0, 0, 1 + (i % 2), 1, 0));
      end
      drain();
      // A commit write with [0] clear does nothing.
      rd(0, f_rss, 12'h234, d);
      bank0 = d[8];
      wr(0, f_rss, 12'h234, 32'h0000_0100);
      rd(0, f_rss, 12'h234, d);
      if (d[8] != bank0[0]) fail("RSS_COMMIT write without [0] switched the copy");
    end
    kinds["shadow and commit"] = 1;

    // 6. Random traffic on every port with back-pressure; RSS reads during traffic.
    for (int f = 0; f < NumFunc && f < 8; f++) begin
      byte unsigned k[40];
      foreach (k[i]) k[i] = 8'($urandom);
      set_key(f, k);
      for (int w = 0; w < RssN / 2; w++) begin
        set_ind(f, $urandom_range(QPerF), $urandom_range(QPerF - 1), w);
      end
      commit_now(f);
      set_rss(f, $urandom_range(3) != 0);
      set_defq(f, $urandom_range(QPerF - 1));
    end
    pool = '{mac_a, mac_v, mac_b, mac_m, 48'h02_00_00_00_00_0F, 48'h02_12_34_56_78_9A};
    foreach (mac_set[i]) pool.push_back(mac_set[i]);
    for (int f = 0; f < NumFunc && f < 8; f++) begin
      logic [47:0] m;
      m = {8'h02, 8'hF0, 8'(f), 24'($urandom)};
      add(m, 0, 0, 64'd1 << f);
      pool.push_back(m);
    end
    bp_mode   = 1;
    gap_mode  = 1;
    lat_check = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < n_hdrs; i++) begin
        int l3;
        l3 = $urandom_range(2);
        send_q[p].push_back(mk_hdr(
                            pool[$urandom_range(
                              pool.size()-1
                            )],
                            $urandom_range(
                              1
                            ),
                            ($urandom_range(
                              1
                            ) ? 100 : 7),
                            l3,
                            (l3 == 0) ? 0 : $urandom_range(
                              2
                            ),
                            $urandom_range(
                              7) == 0
                            ));
      end
    end
    for (int i = 0; i < 40; i++) begin
      int f;
      int w;
      f = $urandom_range((NumFunc < 8 ? NumFunc : 8) - 1);
      w = $urandom_range(9);
      rd(0, f, 12'h200 + 4 * w, d);
      if (d != key_word(f, w)) begin
        fail($sformatf("RSS_KEY[%0d] of function %0d reads %h", w, f, d));
      end
      w = $urandom_range(RssN / 2 - 1);
      rd(0, f, 12'h300 + 4 * w, d);
      if (d != ind_word(f, w)) begin
        fail($sformatf("RSS_IND[%0d] of function %0d reads %h", w, f, d));
      end
    end
    drain();
    bp_mode                 = 0;
    gap_mode                = 0;
    kinds["random traffic"] = 1;

    // 7. Sustained: every port a header per cycle, outputs ready.
    for (int p = 0; p < NumPorts; p++) n_stall[p] = 0;
    lat_check = 1;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 500; i++) begin
        send_q[p].push_back(mk_hdr(pool[$urandom_range(pool.size()-1)], 0, 0, 1, 1, 0));
      end
    end
    drain();
    for (int p = 0; p < NumPorts; p++) begin
      if (n_stall[p] != 0) fail($sformatf("port %0d stalled %0d cycles", p, n_stall[p]));
    end
    rd(1, 0, 12'h924, d);
    if (d != m_misses) fail($sformatf("FILT_MISSES %0d, expected %0d", d, m_misses));
    kinds["sustained"] = 1;

    // 8. Function-level reset of f_rss: it stays the destination of its frames (classified to
    //    it on RX_DEFQ, RSS held off; rxbuf refuses them), RSS state cleared and scrubbed.
    //    The function's own RSS_CTRL is cleared; RX_DEFQ is the PF's assignment and survives
    //    (interface specification, "Function-level reset"), so it is set to the function's
    //    last queue first: the frames during and after the reset (RSS off) must go there.
    set_defq(f_rss, QPerF - 1);
    @(negedge clk);
    fcfg[f_rss].flr_active = 1'b1;
    m_rss_en[f_rss]        = 0;
    m_bank[f_rss]          = 0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 40; i++) m_key[f_rss][b][i] = 0;
      for (int i = 0; i < RssN; i++) m_ind[f_rss][b][i] = 0;
    end
    repeat (2) @(negedge clk);
    // The function's own RSS writes during its reset are ignored (the model ignores them
    // too), whether they land before or after the scrub.
    wr(0, f_rss, 12'h200, 32'hDEAD_BEEF);
    wr(0, f_rss, 12'h300, 32'h0001_0001);
    commit_now(f_rss);
    wr(0, f_rss, 12'h204, 32'h1234_5678);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 8; i++) send_q[p].push_back(mk_hdr(mac_a, 0, 0, 1, 1, 0));
    end
    drain();
    rd(0, f_rss, 12'h230, d);
    if (d != 0) fail("RSS_CTRL not cleared by the function-level reset");
    rd(1, f_rss, 12'h900, d);
    if (d != 32'(QPerF - 1)) begin
      fail($sformatf("RX_DEFQ %0d after the function-level reset, expected %0d", d, QPerF - 1));
    end
    // A PF write during the reset takes effect (the PF's assignment is not held).
    set_defq(f_rss, 0);
    rd(1, f_rss, 12'h900, d);
    if (d != 0) fail($sformatf("RX_DEFQ %0d after a PF write during the reset, expected 0", d));
    set_defq(f_rss, QPerF - 1);
    for (int w = 0; w < 10; w++) begin
      rd(0, f_rss, 12'h200 + 4 * w, d);
      if (d != 0) fail($sformatf("RSS_KEY[%0d] not scrubbed", w));
    end
    for (int w = 0; w < RssN / 2; w += 3) begin
      rd(0, f_rss, 12'h300 + 4 * w, d);
      if (d != 0) fail($sformatf("RSS_IND[%0d] not scrubbed", w));
    end
    rd(0, f_rss, 12'h234, d);
    if (d[8] != 0) fail("RSS_COMMIT: copy 0 not active after the function-level reset");
    @(negedge clk);
    fcfg[f_rss].flr_active = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 8; i++) send_q[p].push_back(mk_hdr(mac_a, 0, 0, 2, 1, 0));
    end
    drain();
    rd(1, f_rss, 12'h900, d);
    if (d != 32'(QPerF - 1)) fail($sformatf("RX_DEFQ %0d after the reset ended", d));
    // Both copies were scrubbed: RSS on with copy 0, then with copy 1 (no shadow write in
    // between), frames hash with a zero key onto table entry 0 (queue 0).
    set_rss(f_rss, 1);
    for (int c = 0; c < 2; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < 8; i++) send_q[p].push_back(mk_hdr(mac_a, 0, 0, 1, 1, 0));
      end
      drain();
      commit_now(f_rss);
    end
    set_rss(f_rss, 0);
    kinds["function-level reset"] = 1;

    // 8b. Exact-match table through its registers and in the pipeline.
    em_phase();
    kinds["exact match"] = 1;

    // 8c. A function in function-level reset stays a destination.
    flr_dest_phase();
    kinds["function in reset as a destination"] = 1;

    // 9. Run-time changes under traffic: filter adds and deletes (set spill into the CAM,
    //    full table, not found, updates in place), RSS key and indirection rewrites, RSS
    //    enable and default queue changes, all while every port takes headers, with gaps and
    //    back-pressure. The model takes each part of a frame's state in the cycle the
    //    specification gives, so each frame must match exactly; the test also requires frames
    //    on both sides of the boundary of a change that alters their result.
    begin
      logic   [47:0] cmd_mac      [$];
      logic   [47:0] pool9        [$];
      int            st0          [3];
      int            cam0;
      int            s2;
      int            f9;
      logic   [47:0] mac_f9;
      longint        last_cmt_any;
      bit            busy;
      for (int i = 0; i < 3; i++) st0[i] = n_status[i];
      cam0         = n_cam_slot;
      s2           = (tgt + 1) % Sets;
      f9           = 2 % NumFunc;
      last_cmt_any = -100;
      // Free the first set and the CAM (section 3 filled them) so that adds can spill again,
      // and place the RSS function's MAC in the freed set.
      foreach (mac_set[i]) del(mac_set[i], 0, 0);
      mac_f9 = mac_in_set(tgt, 99);
      for (int i = 0; i < Ways + 2; i++) cmd_mac.push_back(mac_in_set(s2, 32 + i));
      add(mac_f9, 0, 0, 64'd1 << f9);
      set_rss(f9, 1);
      set_defq(f9, 0);
      pool9 = pool;
      foreach (cmd_mac[i]) pool9.push_back(cmd_mac[i]);
      // Twice the headers of the random phase: the refresh after each commit holds RSS
      // accesses, and the phase must still reach every filter status and boundary.
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < n_hdrs * 2; i++) begin
          logic [47:0] m;
          int          k;
          int          l3;
          k = $urandom_range(9);
          m = (k < 3) ? mac_f9 : (k < 6) ? cmd_mac[$urandom_range(1)] : (k < 7) ?
            cmd_mac[$urandom_range(cmd_mac.size()-1)] : pool9[$urandom_range(pool9.size()-1)];
          l3 = 1 + $urandom_range(1);
          if (k < 3) begin
            // Two fixed flows, so that table rewrites can be aimed at the entry they use.
            ebt_rx_hdr_t h;
            h          = mk_hdr(m, 0, 0, 1, 1, 0);
            h.src_ip   = {96'h0, 32'h0A00_0001 + 32'(k % 2)};
            h.dst_ip   = {96'h0, 32'h0A00_0100};
            h.src_port = 16'd1000;
            h.dst_port = 16'd80;
            send_q[p].push_back(h);
          end else begin
            send_q[p].push_back(mk_hdr(
                                m,
                                $urandom_range(
                                  1
                                ),
                                ($urandom_range(
                                  1
                                ) ? 100 : 7),
                                l3,
                                $urandom_range(
                                  2
                                ),
                                $urandom_range(
                                  9) == 0
                                ));
          end
        end
      end
      bp_mode   = 1;
      gap_mode  = 1;
      lat_check = 0;
      do begin
        int k;
        int f;
        int w;
        k = $urandom_range(99);
        f = ($urandom_range(1) == 0) ? f9 : $urandom_range((NumFunc < 8 ? NumFunc : 8) - 1);
        // While a refresh runs, RSS table accesses wait; mostly issue a filter command
        // instead (which does not wait), so that the phase keeps its command rate.
        if ((k >= 38) && (k < 85) && (cycle < last_cmt_any + RefreshWords + 2) && ($urandom_range(
            3
          ) != 0)) begin
          k = $urandom_range(37);
        end
        if (k < 38) begin
          logic [47:0] m;
          bit          vm;
          logic [63:0] map;
          m = ($urandom_range(4) == 0) ?
            mac_set[$urandom_range(mac_set.size()-1)] : ($urandom_range(4) < 3) ?
            cmd_mac[$urandom_range(1)] : cmd_mac[$urandom_range(cmd_mac.size()-1)];
          vm = ($urandom_range(3) == 0);
          map = 64'd1 << $urandom_range((NumFunc < 8 ? NumFunc : 8) - 1);
          if ($urandom_range(3) == 0) map |= 64'd1 << $urandom_range(NumFunc - 1);
          if ($urandom_range(2) == 0) del(m, vm, 100);
          else add(m, vm, 100, map);
        end else if (k < 52) begin
          // Shadow key word.
          w = $urandom_range(9);
          wr(0, f, 12'h200 + 4 * w, $urandom());
        end else if (k < 68) begin
          // Shadow table word, mostly the one the function's frames used last.
          if ($urandom_range(3) != 0) f = f9;
          w = ($urandom_range(3) != 0) ? last_ind_word[f] : $urandom_range(RssN / 2 - 1);
          wr(0, f, 12'h300 + 4 * w, (32'($urandom_range(QPerF)) << 16) | 32'($urandom_range(QPerF
             )));
        end else if (k < 85) begin
          // Commit; the next RSS table access waits for its refresh, filter commands do not.
          if ($urandom_range(3) != 0) f = f9;
          commit(f, last_cmt_any);
        end else if (k < 93) begin
          set_rss(f, $urandom_range(3) != 0);
        end else begin
          set_defq(f, $urandom_range(QPerF - 1));
        end
        busy = 0;
        for (int p = 0; p < NumPorts; p++) if (send_q[p].size() != 0) busy = 1;
      end while (busy);
      drain();
      bp_mode  = 0;
      gap_mode = 0;
      rd(1, 0, 12'h924, d);
      if (d != m_misses) fail($sformatf("FILT_MISSES %0d, expected %0d", d, m_misses));
      $display("run-time changes: commands done %0d, full %0d, not found %0d, CAM slots %0d",
               n_status[0] - st0[0], n_status[1] - st0[1], n_status[2] - st0[2], n_cam_slot - cam0);
      $display("  boundary frames: filter old %0d new %0d, commit old %0d new %0d (%0d commits)",
               n_filt_old, n_filt_new, n_cmt_old, n_cmt_new, n_commits);
      if ((n_status[0] == st0[0]) || (n_status[1] == st0[1]) || (n_status[2] == st0[2]) ||
          (n_cam_slot == cam0)) begin
        fail("run-time commands did not reach every status");
      end
      if ((n_filt_old == 0) || (n_filt_new == 0) || (n_cmt_old == 0) || (n_cmt_new == 0)) begin
        fail("run-time changes: no frame on one side of a boundary");
      end
    end
    kinds["run-time changes under traffic"] = 1;

    for (int p = 0; p < NumPorts; p++) begin
      $display("port %0d: %0d classifications checked", p, n_recv[p]);
    end
    foreach (kinds[k]) $display("  %s", k);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog");
  end

endmodule
