// tb_axi: unit test of ebt_axi (AXI4 manager port, client arbitration, outstanding counts).
// Function: two read clients and two write clients issue random bursts (random function,
//           address, length inside a 4 KB page, unique tags) with random valid gaps; a
//           memory model on the manager port answers with random ready and latency, returns
//           read beats of different IDs interleaved and out of order, writes responses out of
//           order, and answers SLVERR or DECERR for two address regions. Checked: every field
//           of AR/AW (ID = {client, tag}, AxUSER = the function's stream ID, size, burst,
//           cache, prot), W beats belong to the oldest open AW with the right data, strobes
//           and WLAST, every R beat and B reaches the issuing client with its data and
//           response, per-function outstanding counts equal an independent count taken on the
//           manager port at the unit's latencies, and return to zero. One reset in the middle
//           of the traffic drops what is in flight; the traffic then continues.
// Latency:  not measured. Handshakes: client channels and AXI4.
module tb_axi;
  import ebt_pkg::*;

  parameter int unsigned CfgSel = 0;
  parameter int unsigned NumBursts = 1500;  // per client

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(
    CfgSel == 0 ? ebt_cfg_pkg::CFG_SEL_DUAL : ebt_cfg_pkg::CFG_SEL_COMPACT
  );
  localparam int unsigned NumFunc = Cfg.num_func;
  localparam int unsigned DataW = Cfg.data_w;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned OutstW = AXI_ID_W + 1;
  localparam int unsigned MaxOutst = 24;  // per client, below the 128 tags
  // Write clients keep to their configured limits as well (rxdma, cmpl), which the unit's
  // checker asserts on the manager port.
  localparam int unsigned WrLimit[2] = '{
    (Cfg.rx_wr_outst < MaxOutst) ? Cfg.rx_wr_outst : MaxOutst,
    (Cfg.cmpl_wr_outst < MaxOutst) ? Cfg.cmpl_wr_outst : MaxOutst
  };

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  always #1 core_clk = !core_clk;
  longint cyc;
  always_ff @(posedge core_clk) cyc <= core_rst_n ? cyc + 1 : 0;

  // ---------------------------------------------------------------------------------------
  // Patterns (shared by clients and memory; both sides are the testbench)
  // ---------------------------------------------------------------------------------------
  function automatic logic [31:0] mix(logic [63:0] a, int unsigned salt);
    logic [63:0] x;
    x = a ^ (64'(salt) << 40) ^ 64'h9E3779B97F4A7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  function automatic logic [DataW-1:0] rd_pattern(logic [63:0] beat_addr);
    logic [DataW-1:0] d;
    for (int i = 0; i < DataW / 32; i++) d[i*32+:32] = mix(beat_addr, i);
    return d;
  endfunction

  function automatic logic [DataW-1:0] wr_pattern(logic [63:0] beat_addr, logic [7:0] id);
    logic [DataW-1:0] d;
    for (int i = 0; i < DataW / 32; i++) d[i*32+:32] = mix(beat_addr, 1000 + i + 64 * id);
    return d;
  endfunction

  function automatic logic [StrbW-1:0] strb_pattern(logic [63:0] beat_addr);
    logic [StrbW-1:0] s;
    for (int i = 0; i < StrbW / 16; i++) s[i*16+:16] = mix(beat_addr, 7777 + i) [15:0];
    return s;
  endfunction

  // Error regions: by address bits [14:12].
  function automatic logic [1:0] resp_of(logic [63:0] addr);
    if (addr[14:12] == 3'b111) return AXI_RESP_SLVERR;
    if (addr[14:12] == 3'b110) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  function automatic logic [63:0] beat_addr(logic [63:0] addr, int unsigned beat);
    return (addr & ~64'(StrbW - 1)) + 64'(beat * StrbW);
  endfunction

  // ---------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------
  logic                             rc_ar_valid    [      2];
  logic                             rc_ar_ready    [      2];
  ebt_axi_req_t                     rc_ar          [      2];
  logic                             rc_r_valid     [      2];
  logic           [      DataW-1:0] rc_r_data      [      2];
  ebt_axi_rinfo_t                   rc_r           [      2];
  logic                             wc_aw_valid    [      2];
  logic                             wc_aw_ready    [      2];
  ebt_axi_req_t                     wc_aw          [      2];
  logic                             wc_w_valid     [      2];
  logic                             wc_w_ready     [      2];
  logic           [      DataW-1:0] wc_w_data      [      2];
  logic           [      StrbW-1:0] wc_w_strb      [      2];
  logic                             wc_w_last      [      2];
  logic                             wc_b_valid     [      2];
  ebt_axi_binfo_t                   wc_b           [      2];
  ebt_func_cfg_t                    fm_all_func_cfg[NumFunc];
  logic           [     OutstW-1:0] axi_fm_rd_outst[NumFunc];
  logic           [     OutstW-1:0] axi_fm_wr_outst[NumFunc];

  logic                             m_axi_awvalid;
  logic                             m_axi_awready;
  logic           [   AXI_ID_W-1:0] m_axi_awid;
  logic           [     ADDR_W-1:0] m_axi_awaddr;
  logic           [  AXI_LEN_W-1:0] m_axi_awlen;
  logic           [            2:0] m_axi_awsize;
  logic           [            1:0] m_axi_awburst;
  logic           [            3:0] m_axi_awcache;
  logic           [            2:0] m_axi_awprot;
  logic           [STREAM_ID_W-1:0] m_axi_awuser;
  logic                             m_axi_wvalid;
  logic                             m_axi_wready;
  logic           [      DataW-1:0] m_axi_wdata;
  logic           [      StrbW-1:0] m_axi_wstrb;
  logic                             m_axi_wlast;
  logic                             m_axi_bvalid;
  logic                             m_axi_bready;
  logic           [   AXI_ID_W-1:0] m_axi_bid;
  logic           [            1:0] m_axi_bresp;
  logic                             m_axi_arvalid;
  logic                             m_axi_arready;
  logic           [   AXI_ID_W-1:0] m_axi_arid;
  logic           [     ADDR_W-1:0] m_axi_araddr;
  logic           [  AXI_LEN_W-1:0] m_axi_arlen;
  logic           [            2:0] m_axi_arsize;
  logic           [            1:0] m_axi_arburst;
  logic           [            3:0] m_axi_arcache;
  logic           [            2:0] m_axi_arprot;
  logic           [STREAM_ID_W-1:0] m_axi_aruser;
  logic                             m_axi_rvalid;
  logic                             m_axi_rready;
  logic           [   AXI_ID_W-1:0] m_axi_rid;
  logic           [      DataW-1:0] m_axi_rdata;
  logic           [            1:0] m_axi_rresp;
  logic                             m_axi_rlast;

  ebt_axi #(
    .Cfg(Cfg)
  ) u_dut (
    .core_clk           (core_clk),
    .core_rst_n         (core_rst_n),
    .dfetch_axi_ar_valid(rc_ar_valid[0]),
    .dfetch_axi_ar_ready(rc_ar_ready[0]),
    .dfetch_axi_ar      (rc_ar[0]),
    .axi_dfetch_r_valid (rc_r_valid[0]),
    .axi_dfetch_r_data  (rc_r_data[0]),
    .axi_dfetch_r       (rc_r[0]),
    .txdma_axi_ar_valid (rc_ar_valid[1]),
    .txdma_axi_ar_ready (rc_ar_ready[1]),
    .txdma_axi_ar       (rc_ar[1]),
    .axi_txdma_r_valid  (rc_r_valid[1]),
    .axi_txdma_r_data   (rc_r_data[1]),
    .axi_txdma_r        (rc_r[1]),
    .rxdma_axi_aw_valid (wc_aw_valid[0]),
    .rxdma_axi_aw_ready (wc_aw_ready[0]),
    .rxdma_axi_aw       (wc_aw[0]),
    .rxdma_axi_w_valid  (wc_w_valid[0]),
    .rxdma_axi_w_ready  (wc_w_ready[0]),
    .rxdma_axi_w_data   (wc_w_data[0]),
    .rxdma_axi_w_strb   (wc_w_strb[0]),
    .rxdma_axi_w_last   (wc_w_last[0]),
    .axi_rxdma_b_valid  (wc_b_valid[0]),
    .axi_rxdma_b        (wc_b[0]),
    .cmpl_axi_aw_valid  (wc_aw_valid[1]),
    .cmpl_axi_aw_ready  (wc_aw_ready[1]),
    .cmpl_axi_aw        (wc_aw[1]),
    .cmpl_axi_w_valid   (wc_w_valid[1]),
    .cmpl_axi_w_ready   (wc_w_ready[1]),
    .cmpl_axi_w_data    (wc_w_data[1]),
    .cmpl_axi_w_strb    (wc_w_strb[1]),
    .cmpl_axi_w_last    (wc_w_last[1]),
    .axi_cmpl_b_valid   (wc_b_valid[1]),
    .axi_cmpl_b         (wc_b[1]),
    .fm_all_func_cfg    (fm_all_func_cfg),
    .axi_fm_rd_outst    (axi_fm_rd_outst),
    .axi_fm_wr_outst    (axi_fm_wr_outst),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_awuser       (m_axi_awuser),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_aruser       (m_axi_aruser),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast)
  );

  // ---------------------------------------------------------------------------------------
  // Stimulus knobs and bookkeeping
  // ---------------------------------------------------------------------------------------
  int unsigned              gap_pct;  // client idle probability
  int unsigned              mem_rdy;  // manager-port ready probability
  bit                       traffic_on;
  // Per AXI ID: expected function (AxUSER and counts), address, length.
  logic        [FUNC_W-1:0] id_func                                            [256];
  logic        [      63:0] id_addr                                            [256];
  int unsigned              id_len                                             [256];
  logic        [FUNC_W-1:0] wid_func                                           [256];
  logic        [      63:0] wid_addr                                           [256];
  int unsigned              wid_len                                            [256];
  int unsigned              rd_done                                            [  2];
  int unsigned              wr_done                                            [  2];
  int unsigned              rd_errs;
  int unsigned              lost;  // bursts dropped by the reset under traffic
  int unsigned              wr_errs;

  // A random request of client c: tag from the free set, never crossing 4 KB.
  function automatic ebt_axi_req_t rand_req(logic [AXI_TAG_W-1:0] tag);
    ebt_axi_req_t r;
    int unsigned max_beats;
    int unsigned beats;
    logic [63:0] a;
    a        = {$urandom(), $urandom()};
    a[63:40] = '0;
    if ($urandom_range(3) != 0) a[5:0] = '0;  // mostly aligned, sometimes unaligned start
    max_beats = (4096 - (int'(a[11:0]) & ~(StrbW - 1))) / StrbW;
    beats     = 1 + $urandom_range(($urandom_range(3) == 0) ? 63 : 7);
    if (beats > max_beats) beats = max_beats;
    r.tag  = tag;
    r.addr = a;
    r.len  = 8'(beats - 1);
    r.func = FUNC_W'($urandom_range(NumFunc - 1));
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Read clients: c = 0 dfetch, c = 1 txdma
  // ---------------------------------------------------------------------------------------
  for (genvar c = 0; c < 2; c++) begin : g_rd
    bit          busy   [128];
    int unsigned beats  [128];
    int unsigned issued;
    int unsigned open;

    always @(posedge core_clk) begin
      if (!core_rst_n) begin
        rc_ar_valid[c] <= 1'b0;
        lost += open;
        open = 0;
        foreach (busy[i]) busy[i] = 1'b0;
      end else begin
        if (rc_ar_valid[c] && rc_ar_ready[c]) rc_ar_valid[c] <= 1'b0;
        if ((!rc_ar_valid[c] || rc_ar_ready[c]) && traffic_on && issued < NumBursts
            && open < MaxOutst && $urandom_range(
            99
          ) >= gap_pct) begin
          logic         [AXI_TAG_W-1:0] t;
          ebt_axi_req_t                 r;
          do t = AXI_TAG_W'($urandom()); while (busy[t]);
          r                   = rand_req(t);
          busy[t]             = 1'b1;
          beats[t]            = 0;
          id_func[{1'(c), t}] = r.func;
          id_addr[{1'(c), t}] = r.addr;
          id_len[{1'(c), t}]  = int'(r.len);
          rc_ar_valid[c] <= 1'b1;
          rc_ar[c]       <= r;
          issued++;
          open++;
        end
        // Read data of this client.
        if (rc_r_valid[c]) begin
          logic [ 7:0] id;
          logic [63:0] ba;
          id = {1'(c), rc_r[c].tag};
          if (!busy[rc_r[c].tag]) $fatal(1, "client %0d: R for idle tag %0d", c, rc_r[c].tag);
          ba = beat_addr(id_addr[id], beats[rc_r[c].tag]);
          if (rc_r_data[c] !== rd_pattern(ba))
            $fatal(1, "client %0d tag %0d: bad R data", c, rc_r[c].tag);
          if (rc_r[c].resp !== resp_of(id_addr[id]))
            $fatal(1, "client %0d tag %0d: R resp %0d", c, rc_r[c].tag, rc_r[c].resp);
          if (rc_r[c].last !== (beats[rc_r[c].tag] == id_len[id]))
            $fatal(
              1,
              "client %0d tag %0d: RLAST at beat %0d of %0d",
              c,
              rc_r[c].tag,
              beats[rc_r[c].tag],
              id_len[id] + 1
            );
          beats[rc_r[c].tag]++;
          if (rc_r[c].last) begin
            busy[rc_r[c].tag] = 1'b0;
            open--;
            rd_done[c]++;
            if (rc_r[c].resp != AXI_RESP_OKAY) rd_errs++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write clients: c = 0 rxdma, c = 1 cmpl. W of a burst is offered once its AW is offered.
  // ---------------------------------------------------------------------------------------
  for (genvar c = 0; c < 2; c++) begin : g_wr
    bit           busy   [128];
    ebt_axi_req_t wtodo  [  $];
    int unsigned  wbeat;
    int unsigned  issued;
    int unsigned  open;

    always @(posedge core_clk) begin
      if (!core_rst_n) begin
        wc_aw_valid[c] <= 1'b0;
        wc_w_valid[c]  <= 1'b0;
        // Reset (also in the middle of traffic): bursts in flight are lost.
        lost += open;
        open  = 0;
        wbeat = 0;
        wtodo.delete();
        foreach (busy[i]) busy[i] = 1'b0;
      end else begin
        if (wc_aw_valid[c] && wc_aw_ready[c]) wc_aw_valid[c] <= 1'b0;
        if ((!wc_aw_valid[c] || wc_aw_ready[c]) && traffic_on && issued < NumBursts
            && open < WrLimit[c] && $urandom_range(
            99
          ) >= gap_pct) begin
          logic         [AXI_TAG_W-1:0] t;
          ebt_axi_req_t                 r;
          do t = AXI_TAG_W'($urandom()); while (busy[t]);
          r                    = rand_req(t);
          busy[t]              = 1'b1;
          wid_func[{1'(c), t}] = r.func;
          wid_addr[{1'(c), t}] = r.addr;
          wid_len[{1'(c), t}]  = int'(r.len);
          wc_aw_valid[c] <= 1'b1;
          wc_aw[c]       <= r;
          wtodo.push_back(r);
          issued++;
          open++;
        end
        // W beats, in this client's AW order.
        if (wc_w_valid[c] && wc_w_ready[c]) begin
          wc_w_valid[c] <= 1'b0;
          if (wc_w_last[c]) begin
            void'(wtodo.pop_front());
            wbeat = 0;
          end else begin
            wbeat++;
          end
        end
        if ((!wc_w_valid[c] || wc_w_ready[c]) && wtodo.size() != 0 && $urandom_range(
            99
          ) >= gap_pct) begin
          ebt_axi_req_t r;
          logic [63:0] ba;
          r  = wtodo[0];
          ba = beat_addr(r.addr, wbeat);
          wc_w_valid[c] <= 1'b1;
          wc_w_data[c]  <= wr_pattern(ba, {1'(c), r.tag});
          wc_w_strb[c]  <= strb_pattern(ba);
          wc_w_last[c]  <= (wbeat == int'(r.len));
        end
        if (wc_b_valid[c]) begin
          if (!busy[wc_b[c].tag]) $fatal(1, "client %0d: B for idle tag %0d", c, wc_b[c].tag);
          if (wc_b[c].resp !== resp_of(wid_addr[{1'(c), wc_b[c].tag}]))
            $fatal(1, "client %0d tag %0d: B resp %0d", c, wc_b[c].tag, wc_b[c].resp);
          busy[wc_b[c].tag] = 1'b0;
          open--;
          wr_done[c]++;
          if (wc_b[c].resp != AXI_RESP_OKAY) wr_errs++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Memory model on the manager port
  // ---------------------------------------------------------------------------------------
  typedef struct {
    logic [7:0]  id;
    logic [63:0] addr;
    int unsigned len;
    int unsigned beat;
    longint      due;
  } mem_burst_t;

  mem_burst_t  rd_list     [$];
  mem_burst_t  aw_list     [$];
  mem_burst_t  b_list      [$];
  int          r_cur;
  int          b_cur;
  int unsigned w_beat;
  int unsigned max_rd_open;

  task automatic check_areq(string ch, bit wr, logic [7:0] id, logic [63:0] addr, logic [7:0] len,
                            logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                            logic [2:0] prot, logic [15:0] user);
    logic        [      63:0] ea;
    int unsigned              el;
    logic        [FUNC_W-1:0] ef;
    ea = wr ? wid_addr[id] : id_addr[id];
    el = wr ? wid_len[id] : id_len[id];
    ef = wr ? wid_func[id] : id_func[id];
    if (addr !== ea || 32'(len) !== el)
      $fatal(1, "%s id %0h: addr %h len %0d, expected %h %0d", ch, id, addr, len, ea, el);
    if (user !== fm_all_func_cfg[ef].stream_id)
      $fatal(1, "%s id %0h: AxUSER %h, expected %h", ch, id, user, fm_all_func_cfg[ef].stream_id);
    if (size !== 3'($clog2(StrbW)) || burst !== 2'b01 || cache !== 4'b0011 || prot !== 3'b000)
      $fatal(
        1, "%s id %0h: size %0d burst %0d cache %0h prot %0d", ch, id, size, burst, cache, prot
      );
    if ((int'(addr[11:0]) & ~(StrbW - 1)) + (int'(len) + 1) * StrbW > 4096)
      $fatal(1, "%s id %0h crosses 4 KB", ch, id);
  endtask

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      r_cur  = -1;
      b_cur  = -1;
      w_beat = 0;
      rd_list.delete();
      aw_list.delete();
      b_list.delete();
    end else begin
      // AR
      if (m_axi_arvalid && m_axi_arready) begin
        mem_burst_t m;
        check_areq("AR", 1'b0, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                   m_axi_arcache, m_axi_arprot, m_axi_aruser);
        m.id   = m_axi_arid;
        m.addr = m_axi_araddr;
        m.len  = int'(m_axi_arlen);
        m.beat = 0;
        m.due  = cyc + 2 + longint'($urandom_range(($urandom_range(9) == 0) ? 300 : 30));
        rd_list.push_back(m);
        if (rd_list.size() > max_rd_open) max_rd_open = rd_list.size();
      end
      m_axi_arready <= ($urandom_range(99) < mem_rdy);
      // R: one beat of a random due burst per cycle (interleaved, out of order across IDs)
      if (m_axi_rvalid && m_axi_rready) begin
        rd_list[r_cur].beat++;
        if (m_axi_rlast) rd_list.delete(r_cur);
        m_axi_rvalid <= 1'b0;
        r_cur = -1;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        int cand[$];
        cand = {};
        foreach (rd_list[i]) if (rd_list[i].due <= cyc) cand.push_back(i);
        if (cand.size() != 0 && $urandom_range(99) < mem_rdy) begin
          mem_burst_t m;
          r_cur = cand[$urandom_range(cand.size()-1)];
          m     = rd_list[r_cur];
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= m.id;
          m_axi_rdata  <= rd_pattern(beat_addr(m.addr, m.beat));
          m_axi_rresp  <= resp_of(m.addr);
          m_axi_rlast  <= (m.beat == m.len);
        end
      end
      // AW
      if (m_axi_awvalid && m_axi_awready) begin
        mem_burst_t m;
        check_areq("AW", 1'b1, m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                   m_axi_awcache, m_axi_awprot, m_axi_awuser);
        m.id   = m_axi_awid;
        m.addr = m_axi_awaddr;
        m.len  = int'(m_axi_awlen);
        m.beat = 0;
        m.due  = 0;
        aw_list.push_back(m);
      end
      m_axi_awready <= ($urandom_range(99) < mem_rdy);
      // W: belongs to the oldest AW whose data is not complete (accepted only after its AW)
      if (m_axi_wvalid && m_axi_wready) begin
        mem_burst_t m;
        logic [63:0] ba;
        if (aw_list.size() == 0) $fatal(1, "W beat without AW");
        m  = aw_list[0];
        ba = beat_addr(m.addr, w_beat);
        if (m_axi_wdata !== wr_pattern(ba, m.id) || m_axi_wstrb !== strb_pattern(ba))
          $fatal(1, "W id %0h beat %0d: wrong data or strobes", m.id, w_beat);
        if (m_axi_wlast !== (w_beat == m.len))
          $fatal(1, "W id %0h: WLAST at beat %0d of %0d", m.id, w_beat, m.len + 1);
        if (m_axi_wlast) begin
          m.due = cyc + 1 + longint'($urandom_range(40));
          b_list.push_back(m);
          void'(aw_list.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      m_axi_wready <= ($urandom_range(99) < mem_rdy) && (aw_list.size() != 0);
      // B, out of order across IDs
      if (m_axi_bvalid && m_axi_bready) begin
        b_list.delete(b_cur);
        m_axi_bvalid <= 1'b0;
        b_cur = -1;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        int cand[$];
        cand = {};
        foreach (b_list[i]) if (b_list[i].due <= cyc) cand.push_back(i);
        if (cand.size() != 0 && $urandom_range(99) < mem_rdy) begin
          b_cur = cand[$urandom_range(cand.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= b_list[b_cur].id;
          m_axi_bresp  <= resp_of(b_list[b_cur].addr);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outstanding counts: counted on the manager port, compared two cycles later
  // ---------------------------------------------------------------------------------------
  // Issue events show in the count two cycles after the handshake cycle, last responses
  // three cycles after (one more register stage on the response side).
  int inc_rd[NumFunc];
  int dec_rd[NumFunc];
  int inc_wr[NumFunc];
  int dec_wr[NumFunc];
  int hinc_rd[3][NumFunc];
  int hdec_rd[3][NumFunc];
  int hinc_wr[3][NumFunc];
  int hdec_wr[3][NumFunc];
  int max_cnt;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        inc_rd[f] = 0;
        dec_rd[f] = 0;
        inc_wr[f] = 0;
        dec_wr[f] = 0;
        for (int h = 0; h < 3; h++) begin
          hinc_rd[h][f] = 0;
          hdec_rd[h][f] = 0;
          hinc_wr[h][f] = 0;
          hdec_wr[h][f] = 0;
        end
      end
    end else begin
      // Sampled before this edge's updates; hist[h] holds the totals of h + 1 edges ago.
      for (int f = 0; f < NumFunc; f++) begin
        int er;
        int ew;
        er = hinc_rd[1][f] - hdec_rd[2][f];
        ew = hinc_wr[1][f] - hdec_wr[2][f];
        if (int'(axi_fm_rd_outst[f]) != er || int'(axi_fm_wr_outst[f]) != ew)
          $fatal(
            1,
            "function %0d: outstanding rd %0d wr %0d, expected %0d %0d",
            f,
            axi_fm_rd_outst[f],
            axi_fm_wr_outst[f],
            er,
            ew
          );
        if (int'(axi_fm_rd_outst[f]) > max_cnt) max_cnt = int'(axi_fm_rd_outst[f]);
      end
      if (m_axi_arvalid && m_axi_arready) inc_rd[id_func[m_axi_arid]]++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) dec_rd[id_func[m_axi_rid]]++;
      if (m_axi_awvalid && m_axi_awready) inc_wr[wid_func[m_axi_awid]]++;
      if (m_axi_bvalid && m_axi_bready) dec_wr[wid_func[m_axi_bid]]++;
      for (int h = 2; h > 0; h--) begin
        hinc_rd[h] = hinc_rd[h-1];
        hdec_rd[h] = hdec_rd[h-1];
        hinc_wr[h] = hinc_wr[h-1];
        hdec_wr[h] = hdec_wr[h-1];
      end
      hinc_rd[0] = inc_rd;
      hdec_rd[0] = dec_rd;
      hinc_wr[0] = inc_wr;
      hdec_wr[0] = dec_wr;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    longint      t0;
    bit          reset_done;
    int unsigned lost_at_rst;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    traffic_on  = 1'b0;
    gap_pct     = 20;
    mem_rdy     = 80;
    max_cnt     = 0;
    max_rd_open = 0;
    for (int f = 0; f < NumFunc; f++) begin
      fm_all_func_cfg[f]           = '0;
      fm_all_func_cfg[f].stream_id = 16'($urandom());
      fm_all_func_cfg[f].enable    = 1'b1;
    end
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (3) @(posedge core_clk);
    traffic_on = 1'b1;
    t0         = 0;
    // Vary back-pressure while the clients run; one reset in the middle of the traffic.
    while (rd_done[0] + rd_done[1] + wr_done[0] + wr_done[1] + lost < 4 * NumBursts) begin
      repeat (500) @(posedge core_clk);
      t0 += 500;
      if (!reset_done && rd_done[0] + rd_done[1] > NumBursts / 2) begin
        core_rst_n = 1'b0;
        repeat (3) @(posedge core_clk);
        core_rst_n  = 1'b1;
        reset_done  = 1'b1;
        lost_at_rst = lost;
      end
      gap_pct = $urandom_range(2) * 30;
      mem_rdy = 40 + $urandom_range(2) * 30;
      if (t0 > 2000000)
        $fatal(
          1, "watchdog: %0d %0d %0d %0d bursts done", rd_done[0], rd_done[1], wr_done[0], wr_done[1]
        );
    end
    repeat (10) @(posedge core_clk);
    for (int f = 0; f < NumFunc; f++) begin
      if (axi_fm_rd_outst[f] != 0 || axi_fm_wr_outst[f] != 0)
        $fatal(
          1,
          "function %0d: counts %0d %0d after the traffic",
          f,
          axi_fm_rd_outst[f],
          axi_fm_wr_outst[f]
        );
    end
    if (rd_errs == 0 || wr_errs == 0 || max_cnt < 2 || max_rd_open < 4 || lost_at_rst == 0)
      $fatal(
        1,
        "stimulus too weak: errors %0d %0d, max count %0d, reads open %0d",
        rd_errs,
        wr_errs,
        max_cnt,
        max_rd_open
      );
    $display("bursts rd %0d %0d wr %0d %0d, error responses rd %0d wr %0d, max count %0d",
             rd_done[0], rd_done[1], wr_done[0], wr_done[1], rd_errs, wr_errs, max_cnt);
    $display("TEST PASSED");
    $finish;
  end
endmodule
