// ebt_regs: AXI4-Lite subordinate and register-bus decoder of Ebbtide-NIC.
// Function: one 4 KB page per function. A page at or above the function count answers DECERR,
//           the PF-reserved region (0x800-0xFFF) of a page other than 0 answers SLVERR; neither
//           reaches a target. FSEL and NUM_FUNC are answered here, unmapped offsets answer OKAY
//           with zero. The rest goes to one register-bus target each (qm, fm, cmpl, rxclass,
//           rxbuf, stats, sav, txsched per port). In the PF region the request's function is
//           FSEL.
// Latency:  AXI-Lite address to target request valid: 2 cycles (input slice, request stage);
//           a local answer is available to B/R 2 cycles after the address.
// Handshakes: AXI4-Lite on s_axil_* (AW and W in any order). Writes and reads are merged into
//           one request stream, alternating when both wait. Up to RegOutst requests are open;
//           each has a slot in the write or the read order ring, allocated in issue order, so
//           B and R return in issue order per channel. Register bus valid/ready requests, no-
//           ready responses in request order per target (a per-target FIFO of slot numbers).
//           s_axil_rdata is zero while s_axil_rvalid is low. The readies are low in reset and
//           rise at the first edge after the release.
module ebt_regs
  import ebt_pkg::*;
  import ebt_regs_pkg::*;
  import ebt_regmap_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           RegAddrW = ebt_cfg_pkg::reg_addr_w(Cfg.num_func)
) (
  input  logic                        core_clk,
  input  logic                        core_rst_n,
  // AXI4-Lite subordinate
  input  logic                        s_axil_awvalid,
  output logic                        s_axil_awready,
  input  logic         [RegAddrW-1:0] s_axil_awaddr,
  input  logic         [         2:0] s_axil_awprot,
  input  logic                        s_axil_wvalid,
  output logic                        s_axil_wready,
  input  logic         [        31:0] s_axil_wdata,
  input  logic         [         3:0] s_axil_wstrb,
  output logic                        s_axil_bvalid,
  input  logic                        s_axil_bready,
  output logic         [         1:0] s_axil_bresp,
  input  logic                        s_axil_arvalid,
  output logic                        s_axil_arready,
  input  logic         [RegAddrW-1:0] s_axil_araddr,
  input  logic         [         2:0] s_axil_arprot,
  output logic                        s_axil_rvalid,
  input  logic                        s_axil_rready,
  output logic         [        31:0] s_axil_rdata,
  output logic         [         1:0] s_axil_rresp,
  // register bus: qm
  output logic                        regs_qm_req_valid,
  input  logic                        regs_qm_req_ready,
  output ebt_reg_req_t                regs_qm_req,
  input  logic                        qm_regs_rsp_valid,
  input  ebt_reg_rsp_t                qm_regs_rsp,
  // register bus: fm
  output logic                        regs_fm_req_valid,
  input  logic                        regs_fm_req_ready,
  output ebt_reg_req_t                regs_fm_req,
  input  logic                        fm_regs_rsp_valid,
  input  ebt_reg_rsp_t                fm_regs_rsp,
  // register bus: cmpl
  output logic                        regs_cmpl_req_valid,
  input  logic                        regs_cmpl_req_ready,
  output ebt_reg_req_t                regs_cmpl_req,
  input  logic                        cmpl_regs_rsp_valid,
  input  ebt_reg_rsp_t                cmpl_regs_rsp,
  // register bus: rxclass
  output logic                        regs_rxclass_req_valid,
  input  logic                        regs_rxclass_req_ready,
  output ebt_reg_req_t                regs_rxclass_req,
  input  logic                        rxclass_regs_rsp_valid,
  input  ebt_reg_rsp_t                rxclass_regs_rsp,
  // register bus: rxbuf
  output logic                        regs_rxbuf_req_valid,
  input  logic                        regs_rxbuf_req_ready,
  output ebt_reg_req_t                regs_rxbuf_req,
  input  logic                        rxbuf_regs_rsp_valid,
  input  ebt_reg_rsp_t                rxbuf_regs_rsp,
  // register bus: stats
  output logic                        regs_stats_req_valid,
  input  logic                        regs_stats_req_ready,
  output ebt_reg_req_t                regs_stats_req,
  input  logic                        stats_regs_rsp_valid,
  input  ebt_reg_rsp_t                stats_regs_rsp,
  // register bus: sav (txoff's source address check table)
  output logic                        regs_sav_req_valid,
  input  logic                        regs_sav_req_ready,
  output ebt_reg_req_t                regs_sav_req,
  input  logic                        sav_regs_rsp_valid,
  input  ebt_reg_rsp_t                sav_regs_rsp,
  // register bus: txsched, one per port (port p answers 0x880 + 0x20 p)
  output logic                        regs_txsched_req_valid[NumPorts],
  input  logic                        regs_txsched_req_ready[NumPorts],
  output ebt_reg_req_t                regs_txsched_req      [NumPorts],
  input  logic                        txsched_regs_rsp_valid[NumPorts],
  input  ebt_reg_rsp_t                txsched_regs_rsp      [NumPorts]
);

  // ---------------------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PageW = RegAddrW - REG_OFS_W;
  localparam int unsigned FselW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam int unsigned SlotW = $clog2(RegOutst);
  localparam int unsigned CntW = $clog2(RegOutst + 1);
  // Response sources: the seven single targets, then txsched[p].
  localparam int unsigned NumSrc = TGT_SINGLE + NumPorts;

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_regs: inconsistent configuration");
  end
  if (NumPorts > 2) begin : g_bad_ports
    $error("ebt_regs: the register map has txsched windows for two ports");
  end
  if (RegOutst != 4) begin : g_bad_outst
    $error("ebt_regs: order rings are sized for four open requests");
  end

  // ---------------------------------------------------------------------------------------
  // AXI4-Lite input slices
  // ---------------------------------------------------------------------------------------
  // The slices' readies are high in reset (they are empty), while a manager may start an
  // access at the first edge after the block's reset input rises, which reaches this unit
  // only through the top level's reset synchronizer. run_q, low in reset and high from the
  // first edge after this unit's reset is released, holds the readies low and keeps the
  // slices from taking anything until then.
  logic                run_q;
  logic                aw_in_ready;
  logic                w_in_ready;
  logic                ar_in_ready;
  logic                aw_valid_s0;
  logic                aw_take_s0;
  logic [RegAddrW-1:0] aw_addr_s0;
  logic                w_valid_s0;
  logic [        35:0] w_data_s0;
  logic                ar_valid_s0;
  logic                ar_take_s0;
  logic [RegAddrW-1:0] ar_addr_s0;

  ebt_reg_slice #(
    .Width(RegAddrW)
  ) u_aw_slice (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .in_valid (s_axil_awvalid && run_q),
    .in_ready (aw_in_ready),
    .in_data  (s_axil_awaddr),
    .out_valid(aw_valid_s0),
    .out_ready(aw_take_s0),
    .out_data (aw_addr_s0)
  );

  ebt_reg_slice #(
    .Width(36)
  ) u_w_slice (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .in_valid (s_axil_wvalid && run_q),
    .in_ready (w_in_ready),
    .in_data  ({s_axil_wstrb, s_axil_wdata}),
    .out_valid(w_valid_s0),
    .out_ready(aw_take_s0),
    .out_data (w_data_s0)
  );

  ebt_reg_slice #(
    .Width(RegAddrW)
  ) u_ar_slice (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .in_valid (s_axil_arvalid && run_q),
    .in_ready (ar_in_ready),
    .in_data  (s_axil_araddr),
    .out_valid(ar_valid_s0),
    .out_ready(ar_take_s0),
    .out_data (ar_addr_s0)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      run_q <= 1'b0;
    end else if (!run_q) begin
      run_q <= 1'b1;
    end
  end

  assign s_axil_awready = aw_in_ready && run_q;
  assign s_axil_wready  = w_in_ready && run_q;
  assign s_axil_arready = ar_in_ready && run_q;

  // ---------------------------------------------------------------------------------------
  // Read/write merge: alternate when both wait
  // ---------------------------------------------------------------------------------------
  logic                wr_avail_s0;
  logic                pick_wr_s0;
  logic                pick_any_s0;
  logic                load_s0;
  logic                prio_wr;
  logic [RegAddrW-1:0] addr_s0;
  logic [    CntW-1:0] outst_cnt;
  logic                req_valid_s1;
  logic                issue_s1;

  assign wr_avail_s0 = aw_valid_s0 && w_valid_s0;
  assign pick_wr_s0  = wr_avail_s0 && (!ar_valid_s0 || prio_wr);
  assign pick_any_s0 = wr_avail_s0 || ar_valid_s0;
  assign addr_s0     = pick_wr_s0 ? aw_addr_s0 : ar_addr_s0;
  // A request is taken when an order slot is free and the request stage can take it.
  assign load_s0     = pick_any_s0 && (outst_cnt < CntW'(RegOutst)) && (!req_valid_s1 || issue_s1);
  assign aw_take_s0  = load_s0 && pick_wr_s0;
  assign ar_take_s0  = load_s0 && !pick_wr_s0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      prio_wr <= 1'b0;
    end else if (load_s0) begin
      prio_wr <= !pick_wr_s0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------
  logic      [REG_OFS_W-1:0] ofs_s0;
  logic      [    PageW-1:0] page_s0;
  logic                      pf_s0;
  regs_tgt_e                 tgt_s0;
  logic      [   PORT_W-1:0] port_s0;
  logic      [          1:0] loc_resp_s0;
  logic      [         31:0] loc_rdata_s0;
  logic                      fsel_wr_s0;
  logic      [    FselW-1:0] fsel;
  logic      [   FUNC_W-1:0] func_s0;

  assign ofs_s0  = {addr_s0[REG_OFS_W-1:2], 2'b00};
  assign page_s0 = addr_s0[RegAddrW-1:REG_OFS_W];
  assign pf_s0   = ofs_s0[REG_OFS_W-1];
  // The PF region acts on FSEL's function. FSEL is written at load (below), so a request
  // loaded after an FSEL write sees the new value and one loaded before it the old value.
  assign func_s0 = pf_s0 ? FUNC_W'(fsel) : FUNC_W'(page_s0);

  function automatic logic in_rng(logic [REG_OFS_W-1:0] ofs, logic [REG_OFS_W-1:0] lo,
                                  logic [REG_OFS_W-1:0] hi);
    return (ofs >= lo) && (ofs <= hi);
  endfunction

  // Target of an offset of an existing page.
  always_comb begin
    tgt_s0  = TGT_LOCAL;
    port_s0 = '0;
    if (in_rng(ofs_s0, REG_TGT_QM_0_LO, REG_TGT_QM_0_HI)) begin
      tgt_s0 = TGT_QM;
    end else if (in_rng(
        ofs_s0, REG_TGT_FM_0_LO, REG_TGT_FM_0_HI
      ) || in_rng(
        ofs_s0, REG_TGT_FM_1_LO, REG_TGT_FM_1_HI
      ) || in_rng(
        ofs_s0, REG_TGT_FM_2_LO, REG_TGT_FM_2_HI
      )) begin
      tgt_s0 = TGT_FM;
    end else if (in_rng(ofs_s0, REG_TGT_CMPL_0_LO, REG_TGT_CMPL_0_HI)) begin
      tgt_s0 = TGT_CMPL;
    end else if (in_rng(
        ofs_s0, REG_TGT_RXCLASS_0_LO, REG_TGT_RXCLASS_0_HI
      ) || in_rng(
        ofs_s0, REG_TGT_RXCLASS_1_LO, REG_TGT_RXCLASS_1_HI
      )) begin
      tgt_s0 = TGT_RXCLASS;
    end else if (in_rng(ofs_s0, REG_TGT_RXBUF_0_LO, REG_TGT_RXBUF_0_HI)) begin
      tgt_s0 = TGT_RXBUF;
    end else if (in_rng(
        ofs_s0, REG_TGT_STATS_0_LO, REG_TGT_STATS_0_HI
      ) || in_rng(
        ofs_s0, REG_TGT_STATS_1_LO, REG_TGT_STATS_1_HI
      )) begin
      tgt_s0 = TGT_STATS;
    end else if (in_rng(ofs_s0, REG_TGT_SAV_0_LO, REG_TGT_SAV_0_HI)) begin
      tgt_s0 = TGT_SAV;
    end else if (in_rng(ofs_s0, REG_TGT_TXSCHED_0_LO, REG_TGT_TXSCHED_0_HI)) begin
      tgt_s0 = TGT_TXSCHED;
    end else if (in_rng(ofs_s0, REG_TGT_TXSCHED_1_LO, REG_TGT_TXSCHED_1_HI) && (NumPorts > 1)) begin
      tgt_s0  = TGT_TXSCHED;
      port_s0 = 1'b1;
    end
  end

  // Local answers: DECERR above the function count, SLVERR for the PF region of another page,
  // FSEL and NUM_FUNC, zero for unmapped offsets.
  logic page_bad_s0;
  logic pf_bad_s0;
  logic local_s0;

  assign page_bad_s0 = (32'(page_s0) >= NumFunc);
  assign pf_bad_s0   = pf_s0 && (page_s0 != '0);
  assign local_s0    = page_bad_s0 || pf_bad_s0 || (tgt_s0 == TGT_LOCAL);

  always_comb begin
    loc_resp_s0  = AXI_RESP_OKAY;
    loc_rdata_s0 = '0;
    if (page_bad_s0) begin
      loc_resp_s0 = AXI_RESP_DECERR;
    end else if (pf_bad_s0) begin
      loc_resp_s0 = AXI_RESP_SLVERR;
    end else if (!pick_wr_s0 && (ofs_s0 == REG_FSEL)) begin
      loc_rdata_s0 = 32'(fsel);
    end else if (!pick_wr_s0 && (ofs_s0 == REG_NUM_FUNC)) begin
      loc_rdata_s0[REG_NUM_FUNC_FUNCS_LSB+:REG_NUM_FUNC_FUNCS_W] = REG_NUM_FUNC_FUNCS_W'(NumFunc);
      loc_rdata_s0[REG_NUM_FUNC_PORTS_LSB+:REG_NUM_FUNC_PORTS_W] = REG_NUM_FUNC_PORTS_W'(NumPorts);
      loc_rdata_s0[REG_NUM_FUNC_QUEUES_LSB+:REG_NUM_FUNC_QUEUES_W] =
          REG_NUM_FUNC_QUEUES_W'(Cfg.num_txq);
    end
  end

  assign fsel_wr_s0 = load_s0 && pick_wr_s0 && !page_bad_s0 && !pf_bad_s0 && (ofs_s0 == REG_FSEL);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fsel <= '0;
    end else if (fsel_wr_s0) begin
      fsel <= w_data_s0[REG_FSEL_FUNC_LSB+:FselW];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Order rings: one slot per open request, allocated at load, freed on the B/R handshake
  // ---------------------------------------------------------------------------------------
  logic         [SlotW-1:0] wr_head;
  logic         [SlotW-1:0] wr_tail;
  logic         [SlotW-1:0] rd_head;
  logic         [SlotW-1:0] rd_tail;
  logic                     wr_alloc     [RegOutst];
  logic                     wr_pend      [RegOutst];
  logic         [      1:0] wr_resp      [RegOutst];
  logic                     rd_alloc     [RegOutst];
  logic                     rd_pend      [RegOutst];
  logic         [      1:0] rd_resp      [RegOutst];
  logic         [     31:0] rd_data      [RegOutst];
  logic                     b_fire;
  logic                     r_fire;

  // Response of each source this cycle, decoded against its slot FIFO head.
  logic                     src_rsp_valid[  NumSrc];
  ebt_reg_rsp_t             src_rsp      [  NumSrc];
  logic                     src_rsp_wr   [  NumSrc];
  logic         [SlotW-1:0] src_rsp_slot [  NumSrc];

  // Answer of this cycle per slot. A slot's request went to one target, so at most one
  // source answers a slot in a cycle.
  logic                     wr_clr       [RegOutst];
  logic                     wr_err       [RegOutst];
  logic                     rd_clr       [RegOutst];
  logic                     rd_err       [RegOutst];

  always_comb begin
    for (int e = 0; e < RegOutst; e++) begin
      wr_clr[e] = 1'b0;
      wr_err[e] = 1'b0;
      rd_clr[e] = 1'b0;
      rd_err[e] = 1'b0;
      for (int k = 0; k < NumSrc; k++) begin
        if (src_rsp_valid[k] && (src_rsp_slot[k] == SlotW'(e))) begin
          if (src_rsp_wr[k]) begin
            wr_clr[e] = 1'b1;
            wr_err[e] |= src_rsp[k].err;
          end else begin
            rd_clr[e] = 1'b1;
            rd_err[e] |= src_rsp[k].err;
          end
        end
      end
    end
  end

  // Write ring.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_head <= '0;
      wr_tail <= '0;
      for (int e = 0; e < RegOutst; e++) begin
        wr_alloc[e] <= 1'b0;
        wr_pend[e]  <= 1'b0;
        wr_resp[e]  <= AXI_RESP_OKAY;
      end
    end else begin
      for (int e = 0; e < RegOutst; e++) begin
        wr_pend[e] <= wr_pend[e] && !wr_clr[e];
        if (wr_err[e]) begin
          wr_resp[e] <= AXI_RESP_SLVERR;
        end
      end
      if (aw_take_s0) begin
        wr_alloc[wr_tail] <= 1'b1;
        wr_pend[wr_tail]  <= !local_s0;
        wr_resp[wr_tail]  <= loc_resp_s0;
        wr_tail           <= wr_tail + 1'b1;
      end
      if (b_fire) begin
        wr_alloc[wr_head] <= 1'b0;
        wr_head           <= wr_head + 1'b1;
      end
    end
  end

  // Read ring. Data words are datapath registers: written on allocation and on the answer.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_head <= '0;
      rd_tail <= '0;
      for (int e = 0; e < RegOutst; e++) begin
        rd_alloc[e] <= 1'b0;
        rd_pend[e]  <= 1'b0;
        rd_resp[e]  <= AXI_RESP_OKAY;
      end
    end else begin
      for (int e = 0; e < RegOutst; e++) begin
        rd_pend[e] <= rd_pend[e] && !rd_clr[e];
        if (rd_err[e]) begin
          rd_resp[e] <= AXI_RESP_SLVERR;
        end
      end
      if (ar_take_s0) begin
        rd_alloc[rd_tail] <= 1'b1;
        rd_pend[rd_tail]  <= !local_s0;
        rd_resp[rd_tail]  <= loc_resp_s0;
        rd_tail           <= rd_tail + 1'b1;
      end
      if (r_fire) begin
        rd_alloc[rd_head] <= 1'b0;
        rd_head           <= rd_head + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    for (int e = 0; e < RegOutst; e++) begin
      for (int k = 0; k < NumSrc; k++) begin
        if (src_rsp_valid[k] && !src_rsp_wr[k] && (src_rsp_slot[k] == SlotW'(e))) begin
          rd_data[e] <= src_rsp[k].rdata;
        end
      end
    end
    if (ar_take_s0) begin
      rd_data[rd_tail] <= loc_rdata_s0;
    end
  end

  // B and R from the ring heads: valid once the answer of the head request is in.
  assign s_axil_bvalid = wr_alloc[wr_head] && !wr_pend[wr_head];
  assign s_axil_bresp  = wr_resp[wr_head];
  assign s_axil_rvalid = rd_alloc[rd_head] && !rd_pend[rd_head];
  assign s_axil_rresp  = rd_resp[rd_head];
  // The data words have no reset: zero while rvalid (from reset flops) is low.
  assign s_axil_rdata  = s_axil_rvalid ? rd_data[rd_head] : '0;
  assign b_fire        = s_axil_bvalid && s_axil_bready;
  assign r_fire        = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      outst_cnt <= '0;
    end else begin
      outst_cnt <= outst_cnt + CntW'(load_s0) - CntW'(b_fire) - CntW'(r_fire);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request stage s1: one target request, held until its target took it
  // ---------------------------------------------------------------------------------------
  ebt_reg_req_t              req_s1;
  regs_tgt_e                 tgt_s1;
  logic         [PORT_W-1:0] port_s1;
  logic         [ SlotW-1:0] slot_s1;
  logic                      src_req_valid[NumSrc];
  logic                      src_req_ready[NumSrc];
  logic                      src_take     [NumSrc];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      req_valid_s1 <= 1'b0;
    end else if (load_s0) begin
      req_valid_s1 <= !local_s0;
    end else if (issue_s1) begin
      req_valid_s1 <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (load_s0) begin
      req_s1.wr    <= pick_wr_s0;
      req_s1.pf    <= pf_s0;
      req_s1.func  <= func_s0;
      req_s1.addr  <= ofs_s0;
      req_s1.wdata <= pick_wr_s0 ? w_data_s0[31:0] : '0;
      req_s1.wstrb <= pick_wr_s0 ? w_data_s0[35:32] : '0;
      tgt_s1       <= tgt_s0;
      port_s1      <= port_s0;
      slot_s1      <= pick_wr_s0 ? wr_tail : rd_tail;
    end
  end

  // Valid per source. The request stage only holds target requests, and their order slot is
  // already allocated, so valid depends on flops only and holds until the transfer.
  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      src_req_valid[k] = 1'b0;
    end
    if (req_valid_s1) begin
      case (tgt_s1)
        TGT_QM:      src_req_valid[SRC_QM] = 1'b1;
        TGT_FM:      src_req_valid[SRC_FM] = 1'b1;
        TGT_CMPL:    src_req_valid[SRC_CMPL] = 1'b1;
        TGT_RXCLASS: src_req_valid[SRC_RXCLASS] = 1'b1;
        TGT_RXBUF:   src_req_valid[SRC_RXBUF] = 1'b1;
        TGT_STATS:   src_req_valid[SRC_STATS] = 1'b1;
        TGT_SAV:     src_req_valid[SRC_SAV] = 1'b1;
        TGT_TXSCHED: src_req_valid[TGT_SINGLE+int'(port_s1)] = 1'b1;
        default:     ;
      endcase
    end
  end

  always_comb begin
    for (int k = 0; k < NumSrc; k++) begin
      src_take[k] = src_req_valid[k] && src_req_ready[k];
    end
  end

  // At most one source is valid, so s1 issues when any source takes the request.
  always_comb begin
    issue_s1 = 1'b0;
    for (int k = 0; k < NumSrc; k++) begin
      issue_s1 |= src_take[k];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Target ports
  // ---------------------------------------------------------------------------------------
  assign regs_qm_req_valid          = src_req_valid[SRC_QM];
  assign regs_qm_req                = req_s1;
  assign src_req_ready[SRC_QM]      = regs_qm_req_ready;
  assign src_rsp_valid[SRC_QM]      = qm_regs_rsp_valid;
  assign src_rsp[SRC_QM]            = qm_regs_rsp;

  assign regs_fm_req_valid          = src_req_valid[SRC_FM];
  assign regs_fm_req                = req_s1;
  assign src_req_ready[SRC_FM]      = regs_fm_req_ready;
  assign src_rsp_valid[SRC_FM]      = fm_regs_rsp_valid;
  assign src_rsp[SRC_FM]            = fm_regs_rsp;

  assign regs_cmpl_req_valid        = src_req_valid[SRC_CMPL];
  assign regs_cmpl_req              = req_s1;
  assign src_req_ready[SRC_CMPL]    = regs_cmpl_req_ready;
  assign src_rsp_valid[SRC_CMPL]    = cmpl_regs_rsp_valid;
  assign src_rsp[SRC_CMPL]          = cmpl_regs_rsp;

  assign regs_rxclass_req_valid     = src_req_valid[SRC_RXCLASS];
  assign regs_rxclass_req           = req_s1;
  assign src_req_ready[SRC_RXCLASS] = regs_rxclass_req_ready;
  assign src_rsp_valid[SRC_RXCLASS] = rxclass_regs_rsp_valid;
  assign src_rsp[SRC_RXCLASS]       = rxclass_regs_rsp;

  assign regs_rxbuf_req_valid       = src_req_valid[SRC_RXBUF];
  assign regs_rxbuf_req             = req_s1;
  assign src_req_ready[SRC_RXBUF]   = regs_rxbuf_req_ready;
  assign src_rsp_valid[SRC_RXBUF]   = rxbuf_regs_rsp_valid;
  assign src_rsp[SRC_RXBUF]         = rxbuf_regs_rsp;

  assign regs_stats_req_valid       = src_req_valid[SRC_STATS];
  assign regs_stats_req             = req_s1;
  assign src_req_ready[SRC_STATS]   = regs_stats_req_ready;
  assign src_rsp_valid[SRC_STATS]   = stats_regs_rsp_valid;
  assign src_rsp[SRC_STATS]         = stats_regs_rsp;

  assign regs_sav_req_valid         = src_req_valid[SRC_SAV];
  assign regs_sav_req               = req_s1;
  assign src_req_ready[SRC_SAV]     = regs_sav_req_ready;
  assign src_rsp_valid[SRC_SAV]     = sav_regs_rsp_valid;
  assign src_rsp[SRC_SAV]           = sav_regs_rsp;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign regs_txsched_req_valid[p]   = src_req_valid[TGT_SINGLE+p];
    assign regs_txsched_req[p]         = req_s1;
    assign src_req_ready[TGT_SINGLE+p] = regs_txsched_req_ready[p];
    assign src_rsp_valid[TGT_SINGLE+p] = txsched_regs_rsp_valid[p];
    assign src_rsp[TGT_SINGLE+p]       = txsched_regs_rsp[p];
  end

  // ---------------------------------------------------------------------------------------
  // Per-source FIFOs of {write, slot}: which order slot the source's next answer fills
  // ---------------------------------------------------------------------------------------
  logic           slot_fifo_ready[NumSrc];
  logic           slot_fifo_valid[NumSrc];
  logic [SlotW:0] slot_fifo_head [NumSrc];

  for (genvar k = 0; k < NumSrc; k++) begin : g_src
    /* verilator lint_off UNUSEDSIGNAL */  // fill level: only the checker reads it
    logic [$clog2(RegOutst+1)-1:0] slot_fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */
    ebt_fifo #(
      .Width   (SlotW + 1),
      .Depth   (RegOutst),
      .RamBased(1'b0)
    ) u_slot_fifo (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .in_valid  (src_take[k]),
      .in_ready  (slot_fifo_ready[k]),
      .in_data   ({req_s1.wr, slot_s1}),
      .out_valid (slot_fifo_valid[k]),
      .out_ready (src_rsp_valid[k]),
      .out_data  (slot_fifo_head[k]),
      .fifo_count(slot_fifo_count)
    );
    assign src_rsp_wr[k]   = slot_fifo_head[k][SlotW];
    assign src_rsp_slot[k] = slot_fifo_head[k][SlotW-1:0];
  end

  // Protection bits are not used: every page is accessible with any AxPROT. Address bits
  // [1:0] are ignored (word access). The slot FIFO flags are read by the checker only.
  logic unused_bits;
  always_comb begin
    unused_bits = ^{s_axil_awprot, s_axil_arprot, addr_s0[1:0]};
    for (int k = 0; k < NumSrc; k++) begin
      unused_bits ^= slot_fifo_ready[k] ^ slot_fifo_valid[k];
    end
  end

endmodule
