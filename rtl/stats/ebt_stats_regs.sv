// ebt_stats_regs: register target of the statistics unit (offsets 0x400-0x7FF of every page
//                 and the port no-destination counters at 0xA00-0xA0F of the PF region).
// Function: decodes one request at a time. STATS_QSEL and the latched high halves are per
//           function flops; a counter _LO read translates the function-relative queue with the
//           function table (a queue the function does not own reads zero), reads the entry
//           through the counter pipeline that holds it (RX drops: through each partial drop
//           pipeline in turn, summed), answers bits 31:0 and latches bits 63:32 for the
//           function's next _HI read. Port drop and no-destination counters and STATS_LOST
//           answer on the PF's page only. Writes other than STATS_QSEL and unused offsets
//           answer zero.
// Latency:  handshake to answer 2 cycles for flop registers, 7 for a counter on an idle
//           pipeline (decode, arbitration, 3-cycle read, sum), 5 more per further RX drop part.
// Handshakes: req_valid/req_ready (ready while no request is held); rsp_valid is a pulse
//           (no ready). Counter reads use the pipelines' rd_req/rd_rsp ports, one at a time.
module ebt_stats_regs
  import ebt_pkg::*;
  import ebt_stats_pkg::*;
  import ebt_regmap_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           WordW    = MAX_CNTS * CNT_W,
  localparam int unsigned           NumPipes = num_pipes(Cfg.num_ports)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // register bus (regs)
  input  logic                       regs_stats_req_valid,
  output logic                       regs_stats_req_ready,
  input  ebt_reg_req_t               regs_stats_req,
  output logic                       stats_regs_rsp_valid,
  output ebt_reg_rsp_t               stats_regs_rsp,
  // function table (fm)
  input  ebt_func_cfg_t              fm_all_func_cfg     [ NumFunc],
  // counter pipelines: read ports (entries padded to MAX_CNTS counters)
  output logic                       pipe_rd_valid       [NumPipes],
  input  logic                       pipe_rd_ready       [NumPipes],
  output logic          [ QID_W-1:0] pipe_rd_qid,
  output logic          [FUNC_W-1:0] pipe_rd_func,
  input  logic                       pipe_rsp_valid      [NumPipes],
  input  logic          [ WordW-1:0] pipe_rsp_q          [NumPipes],
  input  logic          [ WordW-1:0] pipe_rsp_f          [NumPipes],
  // flop counters
  input  logic          [ CNT_W-1:0] port_drops          [NumPorts],
  input  logic          [ CNT_W-1:0] port_nodest         [NumPorts],
  input  logic          [LOST_W-1:0] lost_count
);

  localparam int unsigned FIdxW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam int unsigned QselW = REG_STATS_QSEL_QUEUE_W;
  localparam int unsigned WinBytes = WIN_CNTS * 8;

  if (NumPorts > REG_STATS_PORT_DROPS_LO_COUNT) begin : g_bad_ports
    $error("ebt_stats_regs: the register map has port counters for two ports");
  end
  if ((REG_STATS_Q_RX_ERRORS_LO != REG_STATS_Q_TX_PKTS_LO + 12'(WinBytes - 8)) ||
      (REG_STATS_FN_RX_ERRORS_LO != REG_STATS_FN_TX_PKTS_LO + 12'(WinBytes - 8)) ||
      (REG_STATS_Q_TX_PKTS_HI != REG_STATS_Q_TX_PKTS_LO + 12'd4) ||
      (REG_STATS_PORT_DROPS_HI != REG_STATS_PORT_DROPS_LO + 12'd4) ||
      (REG_STATS_PORT_DROPS_LO_STRIDE != 8) ||
      (REG_STATS_PORT_NODEST_HI != REG_STATS_PORT_NODEST_LO + 12'd4) ||
      (REG_STATS_PORT_NODEST_LO_STRIDE != 8) ||
      (NumPorts > REG_STATS_PORT_NODEST_LO_COUNT)) begin : g_bad_map
    $error("ebt_stats_regs: counter words are not laid out as pairs in table order");
  end

  // ---------------------------------------------------------------------------------------
  // Per-function state: queue select and latched high half
  // ---------------------------------------------------------------------------------------
  logic [QselW-1:0] qsel  [NumFunc];
  logic [     31:0] hi_lat[NumFunc];

  // ---------------------------------------------------------------------------------------
  // Request handling: idle, decode, issue, wait, answer
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_DEC   = 3'd1,
    ST_ISSUE = 3'd2,
    ST_WAIT  = 3'd3,
    ST_ACC   = 3'd4,
    ST_RSP   = 3'd5
  } st_e;

  typedef enum logic [1:0] {
    K_LOCAL = 2'd0,  // answered from flops in decode
    K_QWIN  = 2'd1,  // queue window counter
    K_FWIN  = 2'd2   // function counter
  } kind_e;

  st_e                            state;
  st_e                            state_next;
  ebt_reg_req_t                   req_q;
  logic                           req_take;
  logic           [    FIdxW-1:0] fidx;
  logic           [    FIdxW-1:0] lat_idx;  // high-half latch: the PF's for the PF region
  logic           [REG_OFS_W-1:0] ofs;
  ebt_func_cfg_t                  fcfg;
  // decode results (combinational in ST_DEC)
  kind_e                          dec_kind;
  logic           [          2:0] dec_k;
  logic                           dec_foreign;
  logic           [    QID_W-1:0] dec_qid;
  logic           [         31:0] dec_rdata;
  logic                           dec_lat_en;
  logic           [         31:0] dec_lat;
  // held for the counter read
  kind_e                          rd_kind;
  logic           [   PIPE_W-1:0] rd_pipe;
  logic           [          1:0] rd_cnt_sel;
  logic                           rd_multi;  // RX drops: sum every part from PIPE_RX_DROP on
  logic                           rd_more;
  ebt_stats_sel_t                 dec_sel;
  logic           [         31:0] rsp_rdata;
  logic                           rd_done;
  logic           [    CNT_W-1:0] rd_cnt;
  logic           [    CNT_W-1:0] cnt_q;
  logic           [    CNT_W-1:0] acc;
  logic           [    CNT_W-1:0] acc_sum;

  assign regs_stats_req_ready = (state == ST_IDLE);
  assign req_take             = regs_stats_req_valid && regs_stats_req_ready;
  assign fidx                 = req_q.func[FIdxW-1:0];
  // In the PF region regs gives FSEL as the function; those counters are the PF's own, so
  // their high halves use the PF's latch whatever FSEL holds.
  assign lat_idx              = req_q.pf ? '0 : fidx;
  assign ofs                  = req_q.addr;
  assign fcfg                 = fm_all_func_cfg[fidx];

  function automatic logic in_rng(logic [REG_OFS_W-1:0] a, logic [REG_OFS_W-1:0] lo,
                                  int unsigned bytes);
    return (a >= lo) && (32'(a) < 32'(lo) + bytes);
  endfunction

  // Counter index inside a window of LO/HI pairs.
  function automatic logic [2:0] win_idx(logic [REG_OFS_W-1:0] a, logic [REG_OFS_W-1:0] lo);
    return 3'((a - lo) >> 3);
  endfunction

  // Decode, from the held request and the function's table entry.
  always_comb begin
    logic [QID_W:0] rel;
    logic [QID_W:0] cnt;
    logic           port_ok;
    dec_kind    = K_LOCAL;
    dec_rdata   = '0;
    dec_lat_en  = 1'b0;
    dec_lat     = '0;
    rel         = {1'b0, QID_W'(qsel[fidx])};
    dec_k       = win_idx(ofs, REG_STATS_Q_TX_PKTS_LO);
    // The window's TX counters (k < 3) select the TX queue, the others the RX queue.
    cnt         = (dec_k < 3'd3) ? fcfg.txq_count : fcfg.rxq_count;
    dec_qid     = ((dec_k < 3'd3) ? fcfg.txq_base : fcfg.rxq_base) + rel[QID_W-1:0];
    dec_foreign = (rel >= cnt);
    port_ok     = 1'b0;
    if (!req_q.wr) begin
      if (ofs == REG_STATS_QSEL) begin
        dec_rdata = 32'(qsel[fidx]);
      end else if (ofs == REG_STATS_LOST) begin
        dec_rdata = (req_q.func == '0) ? lost_count : '0;
      end else if (in_rng(
          ofs, REG_STATS_Q_TX_PKTS_LO, WinBytes
        ) || in_rng(
          ofs, REG_STATS_FN_TX_PKTS_LO, WinBytes
        )) begin
        if (ofs[2]) begin
          dec_rdata = hi_lat[lat_idx];
        end else if (in_rng(ofs, REG_STATS_FN_TX_PKTS_LO, WinBytes)) begin
          dec_kind = K_FWIN;
          dec_k    = win_idx(ofs, REG_STATS_FN_TX_PKTS_LO);
        end else if (!dec_foreign) begin
          dec_kind = K_QWIN;
        end else begin
          dec_lat_en = 1'b1;  // a foreign queue reads zero, high half included
        end
      end else if (in_rng(ofs, REG_STATS_PORT_DROPS_LO, 8 * REG_STATS_PORT_DROPS_LO_COUNT)) begin
        if (ofs[2]) begin
          dec_rdata = hi_lat[lat_idx];
        end else begin
          dec_lat_en = 1'b1;
          for (int p = 0; p < NumPorts; p++) begin
            port_ok = (req_q.func == '0) && (win_idx(ofs, REG_STATS_PORT_DROPS_LO) == 3'(p));
            if (port_ok) begin
              dec_rdata = port_drops[p][31:0];
              dec_lat   = port_drops[p][63:32];
            end
          end
        end
      end else if (in_rng(ofs, REG_STATS_PORT_NODEST_LO, 8 * REG_STATS_PORT_NODEST_LO_COUNT)) begin
        // PF-reserved region: regs answers SLVERR to every other page before it gets here,
        // and gives FSEL as the function, so the region flag is what identifies the PF.
        if (ofs[2]) begin
          dec_rdata = hi_lat[lat_idx];
        end else begin
          dec_lat_en = 1'b1;
          for (int p = 0; p < NumPorts; p++) begin
            port_ok = req_q.pf && (win_idx(ofs, REG_STATS_PORT_NODEST_LO) == 3'(p));
            if (port_ok) begin
              dec_rdata = port_nodest[p][31:0];
              dec_lat   = port_nodest[p][63:32];
            end
          end
        end
      end
    end
  end

  always_comb begin
    state_next = state;
    case (state)
      ST_IDLE:  if (req_take) state_next = ST_DEC;
      ST_DEC:   state_next = (dec_kind == K_LOCAL) ? ST_RSP : ST_ISSUE;
      ST_ISSUE: if (pipe_rd_ready[rd_pipe]) state_next = ST_WAIT;
      ST_WAIT:  if (rd_done) state_next = ST_ACC;
      ST_ACC:   state_next = rd_more ? ST_ISSUE : ST_RSP;
      default:  state_next = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      state <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      req_q <= regs_stats_req;
    end
    if (state == ST_DEC) begin
      rd_kind     <= dec_kind;
      rd_pipe     <= dec_sel.pipe;
      rd_cnt_sel  <= dec_sel.cnt;
      rd_multi    <= (dec_sel.pipe == PIPE_RX_DROP);
      acc         <= '0;
      pipe_rd_qid <= dec_qid;
      rsp_rdata   <= dec_rdata;
    end
    if ((state == ST_WAIT) && rd_done) begin
      cnt_q <= rd_cnt;
    end
    if (state == ST_ACC) begin
      acc       <= acc_sum;
      rd_pipe   <= rd_pipe + 1'b1;
      rsp_rdata <= acc_sum[31:0];
    end
  end

  assign dec_sel = win_sel(int'(dec_k));
  assign rd_more = rd_multi && (rd_pipe != PIPE_W'(NumPipes - 1));

  // Sum of the parts, carry select: both high-half candidates beside the low-half add.
  always_comb begin
    logic [32:0] lo;
    logic [31:0] hi;
    lo      = {1'b0, acc[31:0]} + {1'b0, cnt_q[31:0]};
    hi      = acc[63:32] + cnt_q[63:32];
    acc_sum = {lo[32] ? hi + 1'b1 : hi, lo[31:0]};
  end

  assign pipe_rd_func = req_q.func;

  // ---------------------------------------------------------------------------------------
  // Counter read
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NumPipes; i++) begin
      pipe_rd_valid[i] = (state == ST_ISSUE) && (rd_pipe == PIPE_W'(i));
    end
  end

  always_comb begin
    logic [WordW-1:0] word;
    rd_done = 1'b0;
    word    = '0;
    for (int i = 0; i < NumPipes; i++) begin
      if (rd_pipe == PIPE_W'(i)) begin
        rd_done = pipe_rsp_valid[i];
        word    = (rd_kind == K_QWIN) ? pipe_rsp_q[i] : pipe_rsp_f[i];
      end
    end
    rd_cnt = word[rd_cnt_sel*CNT_W+:CNT_W];
  end

  // ---------------------------------------------------------------------------------------
  // Per-function registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        qsel[f]   <= '0;
        hi_lat[f] <= '0;
      end
    end else begin
      if ((state == ST_DEC) && req_q.wr && (ofs == REG_STATS_QSEL)) begin
        qsel[fidx] <= req_q.wdata[REG_STATS_QSEL_QUEUE_LSB+:QselW];
      end
      if ((state == ST_DEC) && dec_lat_en) begin
        hi_lat[lat_idx] <= dec_lat;
      end else if ((state == ST_ACC) && !rd_more) begin
        hi_lat[lat_idx] <= acc_sum[63:32];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------------------
  assign stats_regs_rsp_valid = (state == ST_RSP);
  assign stats_regs_rsp.rdata = rsp_rdata;
  assign stats_regs_rsp.err   = 1'b0;

  // Not used by this target: byte strobes
  // (treated as 0xF), write data above the queue field, upper function bits of a smaller
  // configuration, the rest of the function table entry.
  logic unused_bits;
  assign unused_bits = ^{req_q.wstrb, req_q.wdata, req_q.func, fcfg};

endmodule
