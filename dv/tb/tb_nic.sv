// tb_nic: top-level testbench of ebt_nic. Core clock 500 MHz, port clocks 312.5 MHz (port 1
// offset in phase), resets, the AXI memory, register and MAC interfaces, protocol checkers,
// a cycle watchdog, and the class environment; runs the test named by +test=NAME.
// Plusargs: +test=NAME, +seed=N (default 1), +max_cycles=N (watchdog, default 3,000,000),
//           +tx_capture=FILE (frames seen on the TX ports, for dv/py/recheck_tx.py), and the
//           test's own (+pkts, +frames, +reps, +corpus).
// Per-port top-level ports are packed vectors [NumPorts-1:0] and packed arrays
// [NumPorts-1:0][DataW-1:0], as the top level declares them.
`timescale 1ns / 1ps
module tb_nic #(
  parameter int unsigned CfgSel = 0
);
  import ebt_tb_pkg::*;

  localparam ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::cfg_of(ebt_cfg_pkg::ebt_cfg_sel_e'(CfgSel));
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned DataW = Cfg.data_w;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned RegAddrW = ebt_cfg_pkg::reg_addr_w(Cfg.num_func);

  // ---------------------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------------------
  // The resets come from ebt_rst_if: power-up reset here, later ones from the environment's
  // reset_block task (a test's request).
  logic core_clk = 1'b0;
  logic core_rst_n;
  logic pclk[2];
  logic prst_n[2];
  initial pclk[0] = 1'b0;
  initial pclk[1] = 1'b0;
  always #1.0 core_clk = ~core_clk;
  always #1.6 pclk[0] = ~pclk[0];
  initial begin
    #0.7;
    forever #1.6 pclk[1] = ~pclk[1];
  end
  ebt_rst_if rst (.clk(core_clk));
  assign core_rst_n = rst.core_rst_n;
  assign prst_n[0]  = rst.port_rst_n[0];
  assign prst_n[1]  = rst.port_rst_n[1];
  // Power-up reset: a falling edge at 0.5 ns, before the first clock edge, so that every
  // asynchronous reset acts at once whatever state the flops start in (a level set at time
  // zero gives no edge).
  // Assertions are off until the reset has been low for two core clock edges: a flop whose
  // asynchronous reset saw no edge (it started low) is cleared only at its first clock edge,
  // and an assertion sampled at that edge would see its power-up value.
  initial begin
    $assertoff;
    rst.core_rst_n = 1'b1;
    rst.port_rst_n = 2'b11;
    #0.5;
    rst.core_rst_n = 1'b0;
    rst.port_rst_n = 2'b00;
    repeat (2) @(posedge core_clk);
    #0.1;
    $asserton;
    repeat (18) @(posedge core_clk);
    rst.core_rst_n = 1'b1;
    rst.port_rst_n = 2'b11;
  end
  always @(posedge core_clk) if (core_rst_n) ebt_tb_pkg::g_cycle <= ebt_tb_pkg::g_cycle + 1;

  // ---------------------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------------------
  ebt_axi_if axi (
    .clk  (core_clk),
    .rst_n(core_rst_n)
  );
  ebt_axil_if axil (
    .clk  (core_clk),
    .rst_n(core_rst_n)
  );
  ebt_axis_if tx0 (
    .clk  (pclk[0]),
    .rst_n(prst_n[0])
  );
  ebt_axis_if tx1 (
    .clk  (pclk[1]),
    .rst_n(prst_n[1])
  );
  ebt_axis_if rx0 (
    .clk  (pclk[0]),
    .rst_n(prst_n[0])
  );
  ebt_axis_if rx1 (
    .clk  (pclk[1]),
    .rst_n(prst_n[1])
  );

  // ---------------------------------------------------------------------------------------
  // Per-port wires of the top level
  // ---------------------------------------------------------------------------------------
  logic [NumPorts-1:0]            port_clk;
  logic [NumPorts-1:0]            port_rst_n;
  logic [NumPorts-1:0]            mac_tx_tvalid;
  logic [NumPorts-1:0]            mac_tx_tready;
  logic [NumPorts-1:0][DataW-1:0] mac_tx_tdata;
  logic [NumPorts-1:0][KeepW-1:0] mac_tx_tkeep;
  logic [NumPorts-1:0]            mac_tx_tlast;
  logic [NumPorts-1:0]            mac_tx_tuser;
  logic [NumPorts-1:0]            mac_rx_tvalid;
  logic [NumPorts-1:0][DataW-1:0] mac_rx_tdata;
  logic [NumPorts-1:0][KeepW-1:0] mac_rx_tkeep;
  logic [NumPorts-1:0]            mac_rx_tlast;
  logic [NumPorts-1:0]            mac_rx_tuser;

  assign port_clk[0]      = pclk[0];
  assign port_rst_n[0]    = prst_n[0];
  assign tx0.tvalid       = mac_tx_tvalid[0];
  assign mac_tx_tready[0] = tx0.tready;
  assign tx0.tdata        = 512'(mac_tx_tdata[0]);
  assign tx0.tkeep        = 64'(mac_tx_tkeep[0]);
  assign tx0.tlast        = mac_tx_tlast[0];
  assign tx0.tuser        = mac_tx_tuser[0];
  assign mac_rx_tvalid[0] = rx0.tvalid;
  assign mac_rx_tdata[0]  = rx0.tdata[DataW-1:0];
  assign mac_rx_tkeep[0]  = rx0.tkeep[KeepW-1:0];
  assign mac_rx_tlast[0]  = rx0.tlast;
  assign mac_rx_tuser[0]  = rx0.tuser;
  if (NumPorts > 1) begin : g_port1
    assign port_clk[NumPorts-1]      = pclk[1];
    assign port_rst_n[NumPorts-1]    = prst_n[1];
    assign tx1.tvalid                = mac_tx_tvalid[NumPorts-1];
    assign mac_tx_tready[NumPorts-1] = tx1.tready;
    assign tx1.tdata                 = 512'(mac_tx_tdata[NumPorts-1]);
    assign tx1.tkeep                 = 64'(mac_tx_tkeep[NumPorts-1]);
    assign tx1.tlast                 = mac_tx_tlast[NumPorts-1];
    assign tx1.tuser                 = mac_tx_tuser[NumPorts-1];
    assign mac_rx_tvalid[NumPorts-1] = rx1.tvalid;
    assign mac_rx_tdata[NumPorts-1]  = rx1.tdata[DataW-1:0];
    assign mac_rx_tkeep[NumPorts-1]  = rx1.tkeep[KeepW-1:0];
    assign mac_rx_tlast[NumPorts-1]  = rx1.tlast;
    assign mac_rx_tuser[NumPorts-1]  = rx1.tuser;
  end else begin : g_no_port1
    assign tx1.tvalid = 1'b0;
    assign tx1.tdata  = '0;
    assign tx1.tkeep  = '0;
    assign tx1.tlast  = 1'b0;
    assign tx1.tuser  = 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------------------
  logic [DataW-1:0] axi_wdata;
  logic [KeepW-1:0] axi_wstrb;
  assign axi.wdata = 512'(axi_wdata);
  assign axi.wstrb = 64'(axi_wstrb);
  logic [RegAddrW-1:0] axil_awaddr;
  logic [RegAddrW-1:0] axil_araddr;
  assign axil_awaddr = axil.awaddr[RegAddrW-1:0];
  assign axil_araddr = axil.araddr[RegAddrW-1:0];

  ebt_nic #(
    .CfgSel(CfgSel)
  ) u_dut (
    // Clocks and resets
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .port_clk      (port_clk),
    .port_rst_n    (port_rst_n),
    // AXI4 manager: write address, data, response
    .m_axi_awvalid (axi.awvalid),
    .m_axi_awready (axi.awready),
    .m_axi_awid    (axi.awid),
    .m_axi_awaddr  (axi.awaddr),
    .m_axi_awlen   (axi.awlen),
    .m_axi_awsize  (axi.awsize),
    .m_axi_awburst (axi.awburst),
    .m_axi_awcache (axi.awcache),
    .m_axi_awprot  (axi.awprot),
    .m_axi_awuser  (axi.awuser),
    .m_axi_wvalid  (axi.wvalid),
    .m_axi_wready  (axi.wready),
    .m_axi_wdata   (axi_wdata),
    .m_axi_wstrb   (axi_wstrb),
    .m_axi_wlast   (axi.wlast),
    .m_axi_bvalid  (axi.bvalid),
    .m_axi_bready  (axi.bready),
    .m_axi_bid     (axi.bid),
    .m_axi_bresp   (axi.bresp),
    // AXI4 manager: read address, data
    .m_axi_arvalid (axi.arvalid),
    .m_axi_arready (axi.arready),
    .m_axi_arid    (axi.arid),
    .m_axi_araddr  (axi.araddr),
    .m_axi_arlen   (axi.arlen),
    .m_axi_arsize  (axi.arsize),
    .m_axi_arburst (axi.arburst),
    .m_axi_arcache (axi.arcache),
    .m_axi_arprot  (axi.arprot),
    .m_axi_aruser  (axi.aruser),
    .m_axi_rvalid  (axi.rvalid),
    .m_axi_rready  (axi.rready),
    .m_axi_rid     (axi.rid),
    .m_axi_rdata   (axi.rdata[DataW-1:0]),
    .m_axi_rresp   (axi.rresp),
    .m_axi_rlast   (axi.rlast),
    // AXI4-Lite subordinate
    .s_axil_awvalid(axil.awvalid),
    .s_axil_awready(axil.awready),
    .s_axil_awaddr (axil_awaddr),
    .s_axil_awprot (axil.awprot),
    .s_axil_wvalid (axil.wvalid),
    .s_axil_wready (axil.wready),
    .s_axil_wdata  (axil.wdata),
    .s_axil_wstrb  (axil.wstrb),
    .s_axil_bvalid (axil.bvalid),
    .s_axil_bready (axil.bready),
    .s_axil_bresp  (axil.bresp),
    .s_axil_arvalid(axil.arvalid),
    .s_axil_arready(axil.arready),
    .s_axil_araddr (axil_araddr),
    .s_axil_arprot (axil.arprot),
    .s_axil_rvalid (axil.rvalid),
    .s_axil_rready (axil.rready),
    .s_axil_rdata  (axil.rdata),
    .s_axil_rresp  (axil.rresp),
    // MAC transmit streams
    .mac_tx_tvalid (mac_tx_tvalid),
    .mac_tx_tready (mac_tx_tready),
    .mac_tx_tdata  (mac_tx_tdata),
    .mac_tx_tkeep  (mac_tx_tkeep),
    .mac_tx_tlast  (mac_tx_tlast),
    .mac_tx_tuser  (mac_tx_tuser),
    // MAC receive streams
    .mac_rx_tvalid (mac_rx_tvalid),
    .mac_rx_tdata  (mac_rx_tdata),
    .mac_rx_tkeep  (mac_rx_tkeep),
    .mac_rx_tlast  (mac_rx_tlast),
    .mac_rx_tuser  (mac_rx_tuser)
  );

  // ---------------------------------------------------------------------------------------
  // Protocol checkers
  // ---------------------------------------------------------------------------------------
  ebt_axi_mgr_chk #(
    .DataW(DataW)
  ) u_axi_chk (
    .clk    (core_clk),
    .rst_n  (core_rst_n),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .awaddr (axi.awaddr),
    .awlen  (axi.awlen),
    .awsize (axi.awsize),
    .awburst(axi.awburst),
    .awcache(axi.awcache),
    .awprot (axi.awprot),
    .awuser (axi.awuser),
    .wvalid (axi.wvalid),
    .wready (axi.wready),
    .wdata  (axi_wdata),
    .wstrb  (axi_wstrb),
    .wlast  (axi.wlast),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid   (axi.arid),
    .araddr (axi.araddr),
    .arlen  (axi.arlen),
    .arsize (axi.arsize),
    .arburst(axi.arburst),
    .arcache(axi.arcache),
    .arprot (axi.arprot),
    .aruser (axi.aruser),
    .rvalid (axi.rvalid),
    .rready (axi.rready),
    .rid    (axi.rid),
    .rlast  (axi.rlast)
  );

  ebt_axil_chk u_axil_chk (
    .clk    (core_clk),
    .rst_n  (core_rst_n),
    .awvalid(axil.awvalid),
    .awready(axil.awready),
    .wvalid (axil.wvalid),
    .wready (axil.wready),
    .bvalid (axil.bvalid),
    .bready (axil.bready),
    .bresp  (axil.bresp),
    .arvalid(axil.arvalid),
    .arready(axil.arready),
    .rvalid (axil.rvalid),
    .rready (axil.rready),
    .rdata  (axil.rdata),
    .rresp  (axil.rresp)
  );

  for (genvar p = 0; p < int'(NumPorts); p++) begin : g_stream_chk
    ebt_axis_chk #(
      .DataW(DataW),
      .Tx   (1'b1)
    ) u_tx_chk (
      .clk   (pclk[p]),
      .rst_n (prst_n[p]),
      .tvalid(mac_tx_tvalid[p]),
      .tready(mac_tx_tready[p]),
      .tdata (mac_tx_tdata[p]),
      .tkeep (mac_tx_tkeep[p]),
      .tlast (mac_tx_tlast[p]),
      .tuser (mac_tx_tuser[p])
    );
    ebt_axis_chk #(
      .DataW(DataW),
      .Tx   (1'b0)
    ) u_rx_chk (
      .clk   (pclk[p]),
      .rst_n (prst_n[p]),
      .tvalid(mac_rx_tvalid[p]),
      .tready(1'b1),
      .tdata (mac_rx_tdata[p]),
      .tkeep (mac_rx_tkeep[p]),
      .tlast (mac_rx_tlast[p]),
      .tuser (mac_rx_tuser[p])
    );
  end


  // The probes below reach into the top level's internal channels; the gate-level build
  // (make gates, EBT_GATE_LEVEL) has a flat netlist without them, and a test that needs
  // them stops there.
`ifndef EBT_GATE_LEVEL
  // ---------------------------------------------------------------------------------------
  // Same-cycle admission detector: rxbuf takes a classification from both ports for one
  // function in one cycle (observed only, to record that the case happened).
  // ---------------------------------------------------------------------------------------
  if (NumPorts > 1) begin : g_cls_tap
    always @(posedge core_clk) begin
      if (core_rst_n && u_dut.rxclass_rxbuf_cls_valid[0] && u_dut.rxclass_rxbuf_cls_ready[0] &&
          u_dut.rxclass_rxbuf_cls_valid[1] && u_dut.rxclass_rxbuf_cls_ready[1] &&
          !u_dut.rxclass_rxbuf_cls[0].drop && !u_dut.rxclass_rxbuf_cls[1].drop &&
          !u_dut.rxclass_rxbuf_cls[0].replicate && !u_dut.rxclass_rxbuf_cls[1].replicate &&
          u_dut.rxclass_rxbuf_cls[0].func == u_dut.rxclass_rxbuf_cls[1].func) begin
        ebt_tb_pkg::g_cls_same_fn++;
        ebt_tb_pkg::g_cls_same_fn_func = int'(u_dut.rxclass_rxbuf_cls[0].func);
      end
    end
  end
  // ---------------------------------------------------------------------------------------
  // Function-event tap: every function event cmpl takes from fm (queue error, reset done,
  // mailbox), for the ordering monitor's firing rule on event vectors.
  // ---------------------------------------------------------------------------------------
  initial ebt_tb_pkg::g_fn_ev_tap = 1;
  always @(posedge core_clk) begin
    if (core_rst_n && u_dut.fm_cmpl_fn_msi_valid && u_dut.fm_cmpl_fn_msi_ready) begin
      int k;
      k = (int'(u_dut.fm_cmpl_fn_msi.func) << 4) | int'(u_dut.fm_cmpl_fn_msi.vector);
      ebt_tb_pkg::g_fn_ev[k] = ebt_tb_pkg::g_fn_ev.exists(k) ? ebt_tb_pkg::g_fn_ev[k] + 1 : 1;
    end
  end
  // ---------------------------------------------------------------------------------------
  // Completion-ring doorbell tap: every CQDB with the arm bit cmpl takes from qm, for the
  // ordering monitor's firing rule (when a re-arm reaches the completion engine).
  // ---------------------------------------------------------------------------------------
  initial ebt_tb_pkg::g_cqdb_tap = 1;
  always @(posedge core_clk) begin
    if (core_rst_n && u_dut.qm_cmpl_cqdb_valid && u_dut.qm_cmpl_cqdb_ready &&
        u_dut.qm_cmpl_cqdb.arm) begin
      ebt_tb_pkg::cqdb_tap_t e;
      e.cyc  = ebt_tb_pkg::g_cycle;
      e.rx   = u_dut.qm_cmpl_cqdb.rx;
      e.qid  = int'(u_dut.qm_cmpl_cqdb.qid);
      e.cons = int'(u_dut.qm_cmpl_cqdb.cons_idx);
      ebt_tb_pkg::g_cqdb.push_back(e);
    end
  end
  // ---------------------------------------------------------------------------------------
  // Classification-time taps: header records accepted by rxclass (per port) and RSS_COMMIT
  // writes accepted by rxclass, in core cycles (ebt_tb_pkg::g_cycle of the accepting edge).
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < int'(NumPorts); p++) begin : g_hdr_tap
    always @(posedge core_clk) begin
      if (core_rst_n && ebt_tb_pkg::g_cls_tap_on && u_dut.rxparse_rxclass_hdr_valid[p] &&
          u_dut.rxparse_rxclass_hdr_ready[p])
        ebt_tb_pkg::g_hdr_cyc[p].push_back(ebt_tb_pkg::g_cycle);
    end
  end
  always @(posedge core_clk) begin
    if (core_rst_n && ebt_tb_pkg::g_cls_tap_on && u_dut.regs_rxclass_req_valid &&
        u_dut.regs_rxclass_req_ready && u_dut.regs_rxclass_req.wr && !u_dut.regs_rxclass_req.pf &&
        32'(u_dut.regs_rxclass_req.addr) == 32'(ebt_tb_pkg::R_RSS_COMMIT) &&
        u_dut.regs_rxclass_req.wdata[0]) begin
      ebt_tb_pkg::g_commit_cyc.push_back(ebt_tb_pkg::g_cycle);
      ebt_tb_pkg::g_commit_fn.push_back(int'(u_dut.regs_rxclass_req.func));
    end
  end
  // Rises of flr_active on fm's function table: the first cycle it reads high.
  for (genvar f = 0; f < int'(Cfg.num_func); f++) begin : g_flr_tap
    logic flr_seen;
    always @(posedge core_clk) begin
      if (!core_rst_n) flr_seen <= 1'b0;
      else begin
        flr_seen <= u_dut.fm_all_func_cfg[f].flr_active;
        if (ebt_tb_pkg::g_cls_tap_on && u_dut.fm_all_func_cfg[f].flr_active && !flr_seen) begin
          ebt_tb_pkg::g_flr_rise_cyc.push_back(ebt_tb_pkg::g_cycle);
          ebt_tb_pkg::g_flr_rise_fn.push_back(f);
        end
      end
    end
  end
  // ---------------------------------------------------------------------------------------
  // Queue-stop tap: grants, charges and job metas of one TX queue on every port, its
  // descriptor requests to dfetch, qm's pushes for it and the error reports qm takes for it
  // (ebt_tb_pkg::g_stop_tap_q; flag layouts there).
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < int'(NumPorts); p++) begin : g_stop_tap
    ebt_pkg::ebt_tx_job_t          job;
    ebt_pkg::ebt_tx_charge_t       chg;
    ebt_pkg::ebt_tx_meta_t         meta;
    logic                    [7:0] job_flags;
    logic                    [7:0] chg_flags;
    logic                    [7:0] meta_flags;
    assign job = u_dut.txsched_txdma_job[p];
    assign chg = u_dut.txdma_txsched_charge[p];
    assign meta = u_dut.txdma_txoff_meta[p];
    assign job_flags = {6'h0, job.cont, job.probe};
    assign chg_flags = {5'h0, chg.ctx_rel, chg.seg_more, chg.hold};
    assign meta_flags = {
      2'h0, meta.tso_bad, meta.flush, meta.seg_end, meta.seg_last, meta.seg_first, meta.seg
    };
    always @(posedge core_clk) begin
      if (core_rst_n && ebt_tb_pkg::g_stop_tap_q >= 0) begin
        if (u_dut.txsched_txdma_job_valid[p] && u_dut.txsched_txdma_job_ready[p] &&
            int'(job.qid) == ebt_tb_pkg::g_stop_tap_q)
          ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_GRANT, job_flags, 32'h0);
        if (u_dut.txdma_txsched_charge_valid[p] && int'(chg.qid) == ebt_tb_pkg::g_stop_tap_q)
          ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_CHARGE, chg_flags, 32'(chg.bytes));
        if (u_dut.txdma_txoff_meta_valid[p] && u_dut.txdma_txoff_meta_ready[p] &&
            int'(meta.qid) == ebt_tb_pkg::g_stop_tap_q)
          ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_META, meta_flags, 32'(meta.first_idx));
      end
    end
  end
  ebt_pkg::ebt_qerr_t dfetch_qerr;
  ebt_pkg::ebt_qerr_t txdma_qerr;
  ebt_pkg::ebt_qerr_t cmpl_qerr;
  ebt_pkg::ebt_tx_desc_req_t desc_req;
  assign desc_req    = u_dut.txdma_dfetch_desc_req;
  assign dfetch_qerr = u_dut.dfetch_qm_qerr;
  assign txdma_qerr  = u_dut.txdma_qm_qerr;
  assign cmpl_qerr   = u_dut.cmpl_qm_qerr;
  always @(posedge core_clk) begin
    if (core_rst_n && ebt_tb_pkg::g_stop_tap_q >= 0) begin
      if (u_dut.qm_all_qcfg_valid && !u_dut.qm_all_qcfg.rx &&
          int'(u_dut.qm_all_qcfg.qid) == ebt_tb_pkg::g_stop_tap_q)
        ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_QOP, 8'h0, 32'(u_dut.qm_all_qcfg.op));
      if (u_dut.txdma_dfetch_desc_req_valid && u_dut.txdma_dfetch_desc_req_ready &&
          int'(desc_req.qid) == ebt_tb_pkg::g_stop_tap_q)
        ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_DREQ, 8'h0, 32'h0);
      if (u_dut.dfetch_qm_qerr_valid && u_dut.dfetch_qm_qerr_ready && !dfetch_qerr.rx &&
          int'(dfetch_qerr.qid) == ebt_tb_pkg::g_stop_tap_q)
        ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_QERR, 8'(ebt_tb_pkg::TAP_SRC_DFETCH), {
                                 12'h0, 4'(dfetch_qerr.cause), 16'(dfetch_qerr.idx)});
      if (u_dut.txdma_qm_qerr_valid && u_dut.txdma_qm_qerr_ready && !txdma_qerr.rx &&
          int'(txdma_qerr.qid) == ebt_tb_pkg::g_stop_tap_q)
        ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_QERR, 8'(ebt_tb_pkg::TAP_SRC_TXDMA), {
                                 12'h0, 4'(txdma_qerr.cause), 16'(txdma_qerr.idx)});
      if (u_dut.cmpl_qm_qerr_valid && u_dut.cmpl_qm_qerr_ready && !cmpl_qerr.rx &&
          int'(cmpl_qerr.qid) == ebt_tb_pkg::g_stop_tap_q)
        ebt_tb_pkg::stop_tap_add(ebt_tb_pkg::TAP_QERR, 8'(ebt_tb_pkg::TAP_SRC_CMPL), {
                                 12'h0, 4'(cmpl_qerr.cause), 16'(cmpl_qerr.idx)});
    end
  end
  // ---------------------------------------------------------------------------------------
  // Stale-selection tap: rxdma's grants and selection FIFO pops counted since reset (the
  // n-th pop takes the n-th grant's selection), the grants a disable's drain counts (those
  // up to its snapshot), and ebt_tb_pkg::g_skip_late, the stale selections dropped before
  // issue while a drain still counts frames, granted after that drain's disable (observed
  // only, to count the case). It reaches into rxdma, so a build with rxdma's netlist in
  // place of its RTL (make gates GATES_UNITS=... rxdma, EBT_GL_RXDMA) has it not.
  // ---------------------------------------------------------------------------------------
`ifndef EBT_GL_RXDMA
  longint unsigned skip_grants;
  longint unsigned skip_pops;
  longint unsigned skip_bound;
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      skip_grants <= 0;
      skip_pops   <= 0;
      skip_bound  <= 0;
    end else begin
      if (u_dut.u_rxdma.dr_start) skip_bound <= skip_grants + longint'(u_dut.u_rxdma.grant_valid);
      if (u_dut.u_rxdma.u_wr.sel_skip && u_dut.u_rxdma.dr_active && !u_dut.u_rxdma.dr_start &&
          (u_dut.u_rxdma.dr_left != '0) && (skip_pops >= skip_bound))
        ebt_tb_pkg::g_skip_late++;
      skip_grants <= skip_grants + longint'(u_dut.u_rxdma.grant_valid);
      skip_pops   <= skip_pops + longint'(u_dut.u_rxdma.u_wr.sel_pop);
    end
  end
`else
  always @(posedge core_clk) begin
    if (ebt_tb_pkg::g_skip_tap_on)
      $fatal(1, "tb_nic: a build with rxdma's netlist has no stale-selection probe");
  end
`endif
`else
  always @(posedge core_clk) begin
    if (ebt_tb_pkg::g_cls_tap_on)
      $fatal(1, "tb_nic: the gate-level build has no classification-time probes");
    if (ebt_tb_pkg::g_stop_tap_q >= 0)
      $fatal(1, "tb_nic: the gate-level build has no queue-stop probes");
    if (ebt_tb_pkg::g_skip_tap_on)
      $fatal(1, "tb_nic: the gate-level build has no stale-selection probe");
  end
`endif
  // ---------------------------------------------------------------------------------------
  // Watchdog and test
  // ---------------------------------------------------------------------------------------
  longint unsigned max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
  end
  always @(posedge core_clk) begin
    if (ebt_tb_pkg::g_cycle > max_cycles && ebt_tb_pkg::g_env != null) ebt_tb_pkg::g_env.report();
    if (ebt_tb_pkg::g_cycle > max_cycles)
      $fatal(1, "tb_nic: watchdog: %0d core cycles without the test ending", max_cycles);
  end

  initial begin
    ebt_env          env;
    ebt_test_base    t;
    string           name;
    string           cap;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "tx_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tx_capture=%s", cap)) cap = "";
    $display("tb_nic: configuration %0d, test %s, seed %0d", CfgSel, name, seed);
    env               = new(CfgSel, seed, axi, axil, tx0, tx1, rx0, rx1, rst, cap);
    ebt_tb_pkg::g_env = env;
    env.start();
    t = ebt_test_select(name, env);
    if (t == null) $fatal(1, "tb_nic: unknown test '%s'", name);
    @(posedge core_rst_n);  // the release of the power-up reset
    repeat (10) @(posedge core_clk);
    t.run();
    env.close();
    $display("TEST PASSED");
    $finish;
  end
endmodule
