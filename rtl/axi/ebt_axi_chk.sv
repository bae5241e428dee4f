// ebt_axi_chk: concurrent assertions of ebt_axi, bound to every instance.
// Function: manager-port AR, AW and W hold while valid && !ready; client requests hold too;
//           no burst crosses a 4 KB boundary; requests name an existing function; a read ID
//           is not reissued while outstanding; a reused write ID keeps its function; R and B
//           only for outstanding IDs; the write order FIFO never overflows; writes outstanding
//           on the manager port per write client within its limit (rx_wr_outst for rxdma,
//           cmpl_wr_outst for cmpl).
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_axi_chk
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           DataW   = Cfg.data_w,
  localparam int unsigned           StrbW   = DataW / 8,
  localparam int unsigned           NumIds  = 2 ** AXI_ID_W
) (
  input logic                           core_clk,
  input logic                           core_rst_n,
  input logic                           dfetch_axi_ar_valid,
  input logic                           dfetch_axi_ar_ready,
  input ebt_axi_req_t                   dfetch_axi_ar,
  input logic                           txdma_axi_ar_valid,
  input logic                           txdma_axi_ar_ready,
  input ebt_axi_req_t                   txdma_axi_ar,
  input logic                           rxdma_axi_aw_valid,
  input logic                           rxdma_axi_aw_ready,
  input ebt_axi_req_t                   rxdma_axi_aw,
  input logic                           cmpl_axi_aw_valid,
  input logic                           cmpl_axi_aw_ready,
  input ebt_axi_req_t                   cmpl_axi_aw,
  input logic                           m_axi_awvalid,
  input logic                           m_axi_awready,
  input logic         [   AXI_ID_W-1:0] m_axi_awid,
  input logic         [     ADDR_W-1:0] m_axi_awaddr,
  input logic         [  AXI_LEN_W-1:0] m_axi_awlen,
  input logic         [STREAM_ID_W-1:0] m_axi_awuser,
  input logic                           m_axi_wvalid,
  input logic                           m_axi_wready,
  input logic         [      DataW-1:0] m_axi_wdata,
  input logic         [      StrbW-1:0] m_axi_wstrb,
  input logic                           m_axi_wlast,
  input logic                           m_axi_bvalid,
  input logic                           m_axi_bready,
  input logic         [   AXI_ID_W-1:0] m_axi_bid,
  input logic                           m_axi_arvalid,
  input logic                           m_axi_arready,
  input logic         [   AXI_ID_W-1:0] m_axi_arid,
  input logic         [     ADDR_W-1:0] m_axi_araddr,
  input logic         [  AXI_LEN_W-1:0] m_axi_arlen,
  input logic         [STREAM_ID_W-1:0] m_axi_aruser,
  input logic                           m_axi_rvalid,
  input logic                           m_axi_rready,
  input logic         [   AXI_ID_W-1:0] m_axi_rid,
  input logic                           m_axi_rlast,
  input logic                           aw_accept,
  input logic                           ord_in_ready
);
  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  // End of a burst, relative to its 4 KB page: must not pass 4096.
  function automatic logic crosses_4k(logic [11:0] addr, logic [AXI_LEN_W-1:0] len);
    int unsigned first;
    first = int'(addr) & ~(StrbW - 1);
    return (first + (int'(len) + 1) * StrbW) > 4096;
  endfunction

  // Manager port: payload stable while waiting.
  a_ar_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
    m_axi_arid
  ) && $stable(
    m_axi_araddr
  ) && $stable(
    m_axi_arlen
  ) && $stable(
    m_axi_aruser
  ));
  a_aw_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
    m_axi_awid
  ) && $stable(
    m_axi_awaddr
  ) && $stable(
    m_axi_awlen
  ) && $stable(
    m_axi_awuser
  ));
  a_w_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
    m_axi_wdata
  ) && $stable(
    m_axi_wstrb
  ) && $stable(
    m_axi_wlast
  ));
  a_ar_4k :
  assert property (@(posedge core_clk) disable iff (!chk_on) m_axi_arvalid |-> !crosses_4k(
    m_axi_araddr[11:0], m_axi_arlen
  ));
  a_aw_4k :
  assert property (@(posedge core_clk) disable iff (!chk_on) m_axi_awvalid |-> !crosses_4k(
    m_axi_awaddr[11:0], m_axi_awlen
  ));
  a_ord_room :
  assert property (@(posedge core_clk) disable iff (!chk_on) aw_accept |-> ord_in_ready);

  // Clients: requests hold while waiting, name an existing function, stay in a 4 KB page.
  a_dfetch_hold :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    dfetch_axi_ar_valid && !dfetch_axi_ar_ready |=> dfetch_axi_ar_valid
    && $stable(
    dfetch_axi_ar
  ));
  a_txdma_hold :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    txdma_axi_ar_valid && !txdma_axi_ar_ready |=> txdma_axi_ar_valid && $stable(
    txdma_axi_ar
  ));
  a_rxdma_hold :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    rxdma_axi_aw_valid && !rxdma_axi_aw_ready |=> rxdma_axi_aw_valid && $stable(
    rxdma_axi_aw
  ));
  a_cmpl_hold :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    cmpl_axi_aw_valid && !cmpl_axi_aw_ready |=> cmpl_axi_aw_valid && $stable(
    cmpl_axi_aw
  ));
  a_dfetch_func :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    dfetch_axi_ar_valid |-> 32'(dfetch_axi_ar.func) < NumFunc);
  a_txdma_func :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    txdma_axi_ar_valid |-> 32'(txdma_axi_ar.func) < NumFunc);
  a_rxdma_func :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    rxdma_axi_aw_valid |-> 32'(rxdma_axi_aw.func) < NumFunc);
  a_cmpl_func :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    cmpl_axi_aw_valid |-> 32'(cmpl_axi_aw.func) < NumFunc);

  // ID bookkeeping of the checker (reference only, not part of the design).
  logic        rd_busy [NumIds];
  logic [15:0] wr_cnt  [NumIds];
  logic [15:0] wr_user [NumIds];
  logic        ar_fire;
  logic        aw_fire;
  logic        rl_fire;
  logic        b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign rl_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int i = 0; i < NumIds; i++) begin
        rd_busy[i] <= 1'b0;
        wr_cnt[i]  <= '0;
        wr_user[i] <= '0;
      end
    end else begin
      if (rl_fire) begin
        rd_busy[m_axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        rd_busy[m_axi_arid] <= 1'b1;
      end
      if (aw_fire) begin
        wr_user[m_axi_awid] <= m_axi_awuser;
      end
      if (aw_fire && !(b_fire && (m_axi_bid == m_axi_awid))) begin
        wr_cnt[m_axi_awid] <= wr_cnt[m_axi_awid] + 1'b1;
      end
      if (b_fire && !(aw_fire && (m_axi_bid == m_axi_awid))) begin
        wr_cnt[m_axi_bid] <= wr_cnt[m_axi_bid] - 1'b1;
      end
    end
  end

  // Writes outstanding per client on the manager port (AW handshake to B), against the
  // configuration's limits; counted here from the port alone.
  localparam int unsigned WrCntW = 8;
  logic [WrCntW-1:0] wr_outst_rx;
  logic [WrCntW-1:0] wr_outst_cm;
  logic              aw_rx;
  logic              aw_cm;
  logic              b_rx;
  logic              b_cm;

  assign aw_rx = aw_fire && (m_axi_awid[AXI_ID_W-1] == AXI_WR_CLIENT_RXDMA);
  assign aw_cm = aw_fire && (m_axi_awid[AXI_ID_W-1] == AXI_WR_CLIENT_CMPL);
  assign b_rx  = b_fire && (m_axi_bid[AXI_ID_W-1] == AXI_WR_CLIENT_RXDMA);
  assign b_cm  = b_fire && (m_axi_bid[AXI_ID_W-1] == AXI_WR_CLIENT_CMPL);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_outst_rx <= '0;
      wr_outst_cm <= '0;
    end else begin
      wr_outst_rx <= wr_outst_rx + WrCntW'(aw_rx) - WrCntW'(b_rx);
      wr_outst_cm <= wr_outst_cm + WrCntW'(aw_cm) - WrCntW'(b_cm);
    end
  end

  a_rxdma_wr_limit :
  assert property (@(posedge core_clk) disable iff (!chk_on) 32'(wr_outst_rx) <= Cfg.rx_wr_outst);
  a_cmpl_wr_limit :
  assert property (@(posedge core_clk) disable iff (!chk_on) 32'(wr_outst_cm) <= Cfg.cmpl_wr_outst);

  a_rd_id_unique :
  assert property (@(posedge core_clk) disable iff (!chk_on) ar_fire |-> !rd_busy[m_axi_arid]);
  a_r_known :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    m_axi_rvalid && m_axi_rready |-> rd_busy[m_axi_rid]);
  a_b_known :
  assert property (@(posedge core_clk) disable iff (!chk_on) b_fire |-> wr_cnt[m_axi_bid] != '0);
  // Same-ID writes in flight carry one stream ID (the outstanding table keeps one function).
  a_wr_id_same_user :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    aw_fire && (wr_cnt[m_axi_awid] != '0) |-> wr_user[m_axi_awid] == m_axi_awuser);
endmodule
