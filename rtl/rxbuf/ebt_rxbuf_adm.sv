// ebt_rxbuf_adm: receive buffer admission and space accounting, with the RXB_* registers.
// Function: decides each frame at its start, before any cell is written: the destination
//           function must be enabled and not in reset, the queue enabled, and a maximum frame
//           must fit the physical uncommitted cells and either the function's guaranteed
//           quota or its common-pool limit together with the pool's room. The frame reserves
//           a maximum frame (MaxCells) in the chosen bucket; the writer and the enqueue
//           engine return the unused part at frame end, consumption and drops the rest.
//           Both ports are decided in the same cycle; port 1 is checked against the counters
//           with port 0's charge added when port 0 is admitted, so that nothing is
//           over-committed even for one function at its quota edge. func_idle tells, per
//           function, that it holds no cell and no reservation (so no frame between
//           admission and its last cell), for the function-level reset drain.
// Latency:  decisions are made every other cycle (decide, then apply to the counters);
//           the response is registered: one to three cycles after the request.
// Handshakes: req is held until rsp_valid (pulse, no ready); releases, trims and cell
//           returns have no ready; register requests are answered the next cycle.
module ebt_rxbuf_adm
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc = Cfg.num_func,
  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                     Cfg.rx_cell_bytes,
  localparam int unsigned NcW = $clog2(MaxCells + 1),
  localparam int unsigned CntW = $clog2(NumCells + 1),
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input  logic                         clk,
  input  logic                         rst_n,
  // admission requests and responses, per port
  input  logic                         req_valid    [NumPorts],
  input  ebt_rx_cls_t                  req          [NumPorts],
  input  logic                         req_qen      [NumPorts],  // the request's queue is enabled
  input  logic                         req_shared   [NumPorts],  // for a replicated frame
  input  logic                         req_phys_held[NumPorts],  // the frame is reserved
  output logic                         rsp_valid    [NumPorts],
  output logic                         rsp_admit    [NumPorts],
  output logic                         rsp_bucket   [NumPorts],  // 0 quota, 1 common pool
  // function table
  input  ebt_func_cfg_t                func_cfg     [ NumFunc],
  // physical returns: unused reservation at frame end, and cells back on the free list
  input  logic                         trim_valid   [NumPorts],
  input  logic            [   NcW-1:0] trim_cells   [NumPorts],
  input  logic                         cell_freed,
  input  logic                         slot_freed,               // a shared-frame slot came back
  // function releases: a = enqueue engine, b = frame consumed, c = flush
  input  logic                         rel_a_valid,
  input  logic            [FUNC_W-1:0] rel_a_func,
  input  logic                         rel_a_bucket,
  input  logic            [   NcW-1:0] rel_a_cells,
  input  logic                         rel_b_valid,
  input  logic            [FUNC_W-1:0] rel_b_func,
  input  logic                         rel_b_bucket,
  input  logic            [   NcW-1:0] rel_b_cells,
  input  logic                         rel_c_valid,
  input  logic            [FUNC_W-1:0] rel_c_func,
  input  logic                         rel_c_bucket,
  input  logic            [   NcW-1:0] rel_c_cells,
  // free cells for RXB_FREE
  input  logic            [  CntW-1:0] free_cells,
  // register target
  input  logic                         reg_req_valid,
  output logic                         reg_req_ready,
  /* verilator lint_off UNUSEDSIGNAL */  // byte strobes are treated as 0xF
  input  ebt_reg_req_t                 reg_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                         reg_rsp_valid,
  output ebt_reg_rsp_t                 reg_rsp,
  // drop events at frame start, per port
  output logic                         drop_valid   [NumPorts],
  output ebt_rxbuf_drop_t              drop         [NumPorts],
  // accounting state for checkers
  output logic            [  CntW-1:0] uncommitted,
  // function holds no cell and no reservation (registered)
  output logic                         func_idle    [ NumFunc]
);

  // Use counts are as wide as the limits: a charge is admitted only when the count plus the
  // charge stays within a limit of RXB_CELLS_W bits, and releases return only what was
  // charged, so no count can wrap. They cannot be held to the physical cell count: the
  // replicas of a frame stored once are charged to each subscribed function, so the pool
  // bucket of all functions together can exceed the cells of the buffer.
  localparam int unsigned UseW = RXB_CELLS_W;
  localparam int unsigned SumW = RXB_CELLS_W + 2;
  localparam int unsigned NumShared = rxb_num_shared(NumFunc);
  localparam int unsigned SlotW = $clog2(NumShared + 1);

  logic [      SlotW-1:0] slots_free;  // shared-frame slots not held

  // ------------------------------------------------------------------ state
  logic                   phase_apply;  // 0: decide, 1: apply
  logic [       UseW-1:0] used_q                                     [NumFunc];
  logic [       UseW-1:0] used_p                                     [NumFunc];
  logic [       UseW-1:0] pool_used;
  logic [       CntW-1:0] uncom;
  logic [RXB_CELLS_W-1:0] quota                                      [NumFunc];
  logic [RXB_CELLS_W-1:0] plimit                                     [NumFunc];
  logic [RXB_CELLS_W-1:0] pool_size;

  assign uncommitted = uncom;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_apply <= 1'b0;
    end else begin
      phase_apply <= !phase_apply;
    end
  end

  // ------------------------------------------------------------------ decision
  localparam logic [SumW-1:0] R1 = SumW'(MaxCells);
  localparam logic [SumW-1:0] R2 = SumW'(2 * MaxCells);

  logic                  [FuncIdxW-1:0] d_func  [NumPorts];
  logic                                 d_elig  [NumPorts];
  ebt_rxbuf_drop_cause_e                d_cause [NumPorts];
  logic                                 d_admit [NumPorts];
  logic                                 d_bucket[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_pre
    logic func_on;
    assign d_func[p] = req[p].func[FuncIdxW-1:0];
    assign func_on   = func_cfg[d_func[p]].enable && !func_cfg[d_func[p]].flr_active;
    // Causes in order of precedence; d_elig means only space remains to be checked.
    always_comb begin
      d_cause[p] = RXB_DROP_NO_SPACE;
      d_elig[p]  = 1'b0;
      if (req[p].drop) begin
        d_cause[p] = RXB_DROP_NO_DEST;
      end else if (!func_on) begin
        d_cause[p] = RXB_DROP_FUNC_OFF;
      end else if (!req_qen[p]) begin
        d_cause[p] = RXB_DROP_QUEUE_OFF;
      end else begin
        d_elig[p] = 1'b1;
      end
    end
  end

  // Port 0 against the counters.
  logic q_fit0;
  logic p_fit0;
  logic pool_fit0;
  logic phys0;
  assign q_fit0    = (SumW'(used_q[d_func[0]]) + R1) <= SumW'(quota[d_func[0]]);
  assign p_fit0    = (SumW'(used_p[d_func[0]]) + R1) <= SumW'(plimit[d_func[0]]);
  assign pool_fit0 = (SumW'(pool_used) + R1) <= SumW'(pool_size);
  // A frame reserves its physical cells (and a replicated one a shared-frame slot) with its
  // first admitted destination only.
  logic need_phys[NumPorts];
  logic need_slot[NumPorts];
  for (genvar p = 0; p < NumPorts; p++) begin : g_need
    assign need_phys[p] = !req_phys_held[p];
    assign need_slot[p] = req_shared[p] && !req_phys_held[p];
  end
  assign phys0 = (!need_phys[0] || (SumW'(uncom) >= R1)) && (!need_slot[0] || (slots_free != '0));
  assign d_admit[0]  = req_valid[0] && !phase_apply && d_elig[0] && phys0 &&
                       (q_fit0 || (p_fit0 && pool_fit0));
  assign d_bucket[0] = !q_fit0;

  if (NumPorts > 1) begin : g_port1
    // Port 1 against the counters plus port 0's charge: both sums are formed in parallel
    // and port 0's outcome selects one, so the chain stays one compare deep.
    logic same_f;
    logic q_single;
    logic q_double;
    logic p_single;
    logic p_double;
    logic pool_single;
    logic pool_double;
    logic q_fit1;
    logic p_fit1;
    logic pool_fit1;
    logic phys1;
    assign same_f      = (d_func[1] == d_func[0]);
    assign q_single    = (SumW'(used_q[d_func[1]]) + R1) <= SumW'(quota[d_func[1]]);
    assign q_double    = (SumW'(used_q[d_func[1]]) + R2) <= SumW'(quota[d_func[1]]);
    assign p_single    = (SumW'(used_p[d_func[1]]) + R1) <= SumW'(plimit[d_func[1]]);
    assign p_double    = (SumW'(used_p[d_func[1]]) + R2) <= SumW'(plimit[d_func[1]]);
    assign pool_single = (SumW'(pool_used) + R1) <= SumW'(pool_size);
    assign pool_double = (SumW'(pool_used) + R2) <= SumW'(pool_size);
    assign q_fit1      = (d_admit[0] && !d_bucket[0] && same_f) ? q_double : q_single;
    assign p_fit1      = (d_admit[0] && d_bucket[0] && same_f) ? p_double : p_single;
    assign pool_fit1   = (d_admit[0] && d_bucket[0]) ? pool_double : pool_single;
    logic phys_two;
    logic slot_two;
    assign phys_two = d_admit[0] && need_phys[0];
    assign slot_two = d_admit[0] && need_slot[0];
    assign phys1 = (!need_phys[1] || (phys_two ? (SumW'(uncom) >= R2) : (SumW'(uncom) >= R1))) &&
                   (!need_slot[1] || (slot_two ? (slots_free > SlotW'(1)) : (slots_free != '0)));
    assign d_admit[1]  = req_valid[1] && !phase_apply && d_elig[1] && phys1 &&
                         (q_fit1 || (p_fit1 && pool_fit1));
    assign d_bucket[1] = !q_fit1;
  end

  // ------------------------------------------------------------------ responses
  logic a_admit [NumPorts];
  logic a_bucket[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_rsp
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid[p] <= 1'b0;
        a_admit[p]   <= 1'b0;
      end else begin
        rsp_valid[p] <= req_valid[p] && !phase_apply;
        a_admit[p]   <= d_admit[p];
      end
    end
    always_ff @(posedge clk) begin
      if (req_valid[p] && !phase_apply) begin
        a_bucket[p]   <= d_bucket[p];
        drop[p].func  <= req[p].func;
        drop[p].qid   <= req[p].drop ? '0 : req[p].qid;
        drop[p].cause <= d_cause[p];
        drop[p].len   <= '0;
      end
    end
    assign rsp_admit[p]  = a_admit[p];
    assign rsp_bucket[p] = a_bucket[p];
    assign drop_valid[p] = rsp_valid[p] && !a_admit[p];
  end

  // ------------------------------------------------------------------ counters
  // Charges are applied in the apply cycle from the registered decisions; releases may come
  // in any cycle and only lower the counts, so a decision on older counts is never optimistic.
  logic [FuncIdxW-1:0] a_func[NumPorts];
  for (genvar p = 0; p < NumPorts; p++) begin : g_afunc
    always_ff @(posedge clk) begin
      if (req_valid[p] && !phase_apply) begin
        a_func[p] <= d_func[p];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // f is a small loop index
  function automatic logic [UseW-1:0] rel_term(logic v, logic [FUNC_W-1:0] rf, logic rb,
                                               logic [NcW-1:0] rc, int unsigned f, logic b);
    return (v && (rf[FuncIdxW-1:0] == FuncIdxW'(f)) && (rb == b)) ? UseW'(rc) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar f = 0; f < NumFunc; f++) begin : g_cnt
    logic [UseW-1:0] chg_q;
    logic [UseW-1:0] chg_p;
    logic [UseW-1:0] rel_q;
    logic [UseW-1:0] rel_p;
    always_comb begin
      chg_q = '0;
      chg_p = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (rsp_valid[p] && a_admit[p] && (a_func[p] == FuncIdxW'(f))) begin
          if (a_bucket[p]) begin
            chg_p = chg_p + UseW'(MaxCells);
          end else begin
            chg_q = chg_q + UseW'(MaxCells);
          end
        end
      end
      rel_q = rel_term(rel_a_valid, rel_a_func, rel_a_bucket, rel_a_cells, f, 1'b0) +
        rel_term(rel_b_valid, rel_b_func, rel_b_bucket, rel_b_cells, f, 1'b0) +
        rel_term(rel_c_valid, rel_c_func, rel_c_bucket, rel_c_cells, f, 1'b0);
      rel_p = rel_term(rel_a_valid, rel_a_func, rel_a_bucket, rel_a_cells, f, 1'b1) +
        rel_term(rel_b_valid, rel_b_func, rel_b_bucket, rel_b_cells, f, 1'b1) +
        rel_term(rel_c_valid, rel_c_func, rel_c_bucket, rel_c_cells, f, 1'b1);
    end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used_q[f] <= '0;
        used_p[f] <= '0;
      end else begin
        used_q[f] <= used_q[f] + chg_q - rel_q;
        used_p[f] <= used_p[f] + chg_p - rel_p;
      end
    end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        func_idle[f] <= 1'b1;
      end else begin
        func_idle[f] <= (used_q[f] == '0) && (used_p[f] == '0);
      end
    end
  end

  // physical and slot charges of the apply cycle
  logic a_phys[NumPorts];
  logic a_slot[NumPorts];
  for (genvar p = 0; p < NumPorts; p++) begin : g_aphys
    always_ff @(posedge clk) begin
      if (req_valid[p] && !phase_apply) begin
        a_phys[p] <= need_phys[p];
        a_slot[p] <= need_slot[p];
      end
    end
  end

  logic [SlotW-1:0] slot_chg;
  always_comb begin
    slot_chg = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (rsp_valid[p] && a_admit[p] && a_slot[p]) slot_chg = slot_chg + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_free <= SlotW'(NumShared);
    end else begin
      slots_free <= slots_free - slot_chg + SlotW'(slot_freed);
    end
  end

  logic [UseW-1:0] pool_chg;
  logic [UseW-1:0] pool_rel;
  logic [CntW-1:0] uncom_chg;
  logic [CntW-1:0] uncom_ret;

  always_comb begin
    pool_chg  = '0;
    uncom_chg = '0;
    uncom_ret = CntW'(cell_freed);
    for (int p = 0; p < NumPorts; p++) begin
      if (rsp_valid[p] && a_admit[p]) begin
        if (a_phys[p]) begin
          uncom_chg = uncom_chg + CntW'(MaxCells);
        end
        if (a_bucket[p]) begin
          pool_chg = pool_chg + UseW'(MaxCells);
        end
      end
      if (trim_valid[p]) begin
        uncom_ret = uncom_ret + CntW'(trim_cells[p]);
      end
    end
    pool_rel = ((rel_a_valid && rel_a_bucket) ? UseW'(rel_a_cells) : '0) +
               ((rel_b_valid && rel_b_bucket) ? UseW'(rel_b_cells) : '0) +
               ((rel_c_valid && rel_c_bucket) ? UseW'(rel_c_cells) : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_used <= '0;
      uncom     <= CntW'(NumCells);
    end else begin
      pool_used <= pool_used + pool_chg - pool_rel;
      uncom     <= uncom - uncom_chg + uncom_ret;
    end
  end

  // ------------------------------------------------------------------ registers
  logic                reg_wr;
  logic [FuncIdxW-1:0] reg_func;
  assign reg_req_ready = 1'b1;
  assign reg_wr        = reg_req_valid && reg_req.wr && reg_req.pf;
  assign reg_func      = reg_req.func[FuncIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        quota[f]  <= '0;
        plimit[f] <= '0;
      end
      pool_size <= '0;
    end else if (reg_wr) begin
      case (reg_req.addr)
        ebt_regmap_pkg::REG_RXB_QUOTA:     quota[reg_func] <= reg_req.wdata[RXB_CELLS_W-1:0];
        ebt_regmap_pkg::REG_RXB_POOL:      plimit[reg_func] <= reg_req.wdata[RXB_CELLS_W-1:0];
        ebt_regmap_pkg::REG_RXB_POOL_SIZE: pool_size <= reg_req.wdata[RXB_CELLS_W-1:0];
        default:                           ;
      endcase
    end
  end

  logic [REG_DATA_W-1:0] reg_rdata;
  always_comb begin
    reg_rdata = '0;
    if (reg_req.pf && !reg_req.wr) begin
      case (reg_req.addr)
        ebt_regmap_pkg::REG_RXB_QUOTA:     reg_rdata = REG_DATA_W'(quota[reg_func]);
        ebt_regmap_pkg::REG_RXB_POOL:      reg_rdata = REG_DATA_W'(plimit[reg_func]);
        ebt_regmap_pkg::REG_RXB_POOL_SIZE: reg_rdata = REG_DATA_W'(pool_size);
        ebt_regmap_pkg::REG_RXB_FREE:      reg_rdata = REG_DATA_W'(free_cells);
        ebt_regmap_pkg::REG_RXB_USED:      reg_rdata = {used_p[reg_func], used_q[reg_func]};
        ebt_regmap_pkg::REG_RXB_POOL_USED: reg_rdata = REG_DATA_W'(pool_used);
        default:                           ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp_valid <= 1'b0;
    end else begin
      reg_rsp_valid <= reg_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_req_valid) begin
      reg_rsp.rdata <= reg_rdata;
      reg_rsp.err   <= 1'b0;
    end
  end

endmodule
