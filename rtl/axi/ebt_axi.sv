// ebt_axi: the AXI4 manager port of Ebbtide-NIC and its four clients.
// Function: round-robin AR arbitration between dfetch and txdma, round-robin AW arbitration
//           between rxdma and cmpl; AxID = {client, tag}, AxUSER = the stream ID of the
//           request's function, full-beat INCR bursts, AxCACHE 0011, AxPROT 000. W bursts go
//           out whole in AW grant order (an order FIFO of granted write clients). R is routed
//           by RID[7] and B by BID[7]; clients take every beat, so RREADY and BREADY are high
//           out of reset. Per-function outstanding read and write counts for function-level
//           reset (ebt_axi_outst). AR, AW and W fields are zero while their valid is low.
// Latency:  client AR/AW to the manager port: 1 cycle (register slice). W: 1 cycle. R and B:
//           1 cycle (input registers) to the client.
// Handshakes: valid/ready on client AR, AW, W and on the manager port; R and B to the
//           clients have no ready. A client's W beats follow its AW order; the unit sends a
//           client's whole W burst before another client's.
module ebt_axi
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           DataW   = Cfg.data_w,
  localparam int unsigned           StrbW   = DataW / 8,
  localparam int unsigned           OutstW  = AXI_ID_W + 1
) (
  input  logic                             core_clk,
  input  logic                             core_rst_n,
  // read client dfetch
  input  logic                             dfetch_axi_ar_valid,
  output logic                             dfetch_axi_ar_ready,
  input  ebt_axi_req_t                     dfetch_axi_ar,
  output logic                             axi_dfetch_r_valid,
  output logic           [      DataW-1:0] axi_dfetch_r_data,
  output ebt_axi_rinfo_t                   axi_dfetch_r,
  // read client txdma
  input  logic                             txdma_axi_ar_valid,
  output logic                             txdma_axi_ar_ready,
  input  ebt_axi_req_t                     txdma_axi_ar,
  output logic                             axi_txdma_r_valid,
  output logic           [      DataW-1:0] axi_txdma_r_data,
  output ebt_axi_rinfo_t                   axi_txdma_r,
  // write client rxdma
  input  logic                             rxdma_axi_aw_valid,
  output logic                             rxdma_axi_aw_ready,
  input  ebt_axi_req_t                     rxdma_axi_aw,
  input  logic                             rxdma_axi_w_valid,
  output logic                             rxdma_axi_w_ready,
  input  logic           [      DataW-1:0] rxdma_axi_w_data,
  input  logic           [      StrbW-1:0] rxdma_axi_w_strb,
  input  logic                             rxdma_axi_w_last,
  output logic                             axi_rxdma_b_valid,
  output ebt_axi_binfo_t                   axi_rxdma_b,
  // write client cmpl
  input  logic                             cmpl_axi_aw_valid,
  output logic                             cmpl_axi_aw_ready,
  input  ebt_axi_req_t                     cmpl_axi_aw,
  input  logic                             cmpl_axi_w_valid,
  output logic                             cmpl_axi_w_ready,
  input  logic           [      DataW-1:0] cmpl_axi_w_data,
  input  logic           [      StrbW-1:0] cmpl_axi_w_strb,
  input  logic                             cmpl_axi_w_last,
  output logic                             axi_cmpl_b_valid,
  output ebt_axi_binfo_t                   axi_cmpl_b,
  // function table (stream IDs) and outstanding counts per function
  input  ebt_func_cfg_t                    fm_all_func_cfg    [NumFunc],
  output logic           [     OutstW-1:0] axi_fm_rd_outst    [NumFunc],
  output logic           [     OutstW-1:0] axi_fm_wr_outst    [NumFunc],
  // AXI4 manager: write address
  output logic                             m_axi_awvalid,
  input  logic                             m_axi_awready,
  output logic           [   AXI_ID_W-1:0] m_axi_awid,
  output logic           [     ADDR_W-1:0] m_axi_awaddr,
  output logic           [  AXI_LEN_W-1:0] m_axi_awlen,
  output logic           [            2:0] m_axi_awsize,
  output logic           [            1:0] m_axi_awburst,
  output logic           [            3:0] m_axi_awcache,
  output logic           [            2:0] m_axi_awprot,
  output logic           [STREAM_ID_W-1:0] m_axi_awuser,
  // AXI4 manager: write data
  output logic                             m_axi_wvalid,
  input  logic                             m_axi_wready,
  output logic           [      DataW-1:0] m_axi_wdata,
  output logic           [      StrbW-1:0] m_axi_wstrb,
  output logic                             m_axi_wlast,
  // AXI4 manager: write response
  input  logic                             m_axi_bvalid,
  output logic                             m_axi_bready,
  input  logic           [   AXI_ID_W-1:0] m_axi_bid,
  input  logic           [            1:0] m_axi_bresp,
  // AXI4 manager: read address
  output logic                             m_axi_arvalid,
  input  logic                             m_axi_arready,
  output logic           [   AXI_ID_W-1:0] m_axi_arid,
  output logic           [     ADDR_W-1:0] m_axi_araddr,
  output logic           [  AXI_LEN_W-1:0] m_axi_arlen,
  output logic           [            2:0] m_axi_arsize,
  output logic           [            1:0] m_axi_arburst,
  output logic           [            3:0] m_axi_arcache,
  output logic           [            2:0] m_axi_arprot,
  output logic           [STREAM_ID_W-1:0] m_axi_aruser,
  // AXI4 manager: read data
  input  logic                             m_axi_rvalid,
  output logic                             m_axi_rready,
  input  logic           [   AXI_ID_W-1:0] m_axi_rid,
  input  logic           [      DataW-1:0] m_axi_rdata,
  input  logic           [            1:0] m_axi_rresp,
  input  logic                             m_axi_rlast
);

  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam logic [2:0] AxSize = 3'($clog2(StrbW));
  localparam logic [3:0] AxCache = 4'b0011;  // modifiable, bufferable
  localparam int unsigned WrOrderDepth = 8;  // AW granted ahead of their W bursts
  // Address request on the manager side: ID, address, length, AxUSER and the function.
  localparam int unsigned AReqW = AXI_ID_W + ADDR_W + AXI_LEN_W + STREAM_ID_W + FUNC_W;
  localparam int unsigned WBeatW = DataW + StrbW + 1;

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_axi: inconsistent configuration");
  end

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [ADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [STREAM_ID_W-1:0] user;
    logic [FUNC_W-1:0]      func;
  } axi_areq_t;

  // Stream ID of a function; the low function bits index the table.
  function automatic logic [STREAM_ID_W-1:0] stream_of(ebt_func_cfg_t tbl[NumFunc],
                                                       logic [FuncIdxW-1:0] func);
    return tbl[func].stream_id;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Read address: round robin, register slice
  // ---------------------------------------------------------------------------------------
  logic         [1:0] ar_req;
  logic         [1:0] ar_grant;
  logic               ar_grant_idx;
  logic               ar_grant_valid;
  logic               ar_slice_ready;
  ebt_axi_req_t       ar_sel;
  axi_areq_t          ar_in;
  axi_areq_t          ar_out;

  assign ar_req[AXI_RD_CLIENT_DFETCH] = dfetch_axi_ar_valid;
  assign ar_req[AXI_RD_CLIENT_TXDMA]  = txdma_axi_ar_valid;

  ebt_rr_arb #(
    .N(2)
  ) u_ar_arb (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (ar_req),
    .grant_accept(ar_grant_valid && ar_slice_ready),
    .grant       (ar_grant),
    .grant_idx   (ar_grant_idx),
    .grant_valid (ar_grant_valid)
  );

  assign ar_sel = (ar_grant_idx == AXI_RD_CLIENT_TXDMA) ? txdma_axi_ar : dfetch_axi_ar;

  always_comb begin
    ar_in.id   = {ar_grant_idx, ar_sel.tag};
    ar_in.addr = ar_sel.addr;
    ar_in.len  = ar_sel.len;
    ar_in.user = stream_of(fm_all_func_cfg, ar_sel.func[FuncIdxW-1:0]);
    ar_in.func = ar_sel.func;
  end

  assign dfetch_axi_ar_ready = ar_grant[AXI_RD_CLIENT_DFETCH] && ar_slice_ready;
  assign txdma_axi_ar_ready  = ar_grant[AXI_RD_CLIENT_TXDMA] && ar_slice_ready;

  ebt_reg_slice #(
    .Width(AReqW)
  ) u_ar_slice (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .in_valid (ar_grant_valid),
    .in_ready (ar_slice_ready),
    .in_data  (ar_in),
    .out_valid(m_axi_arvalid),
    .out_ready(m_axi_arready),
    .out_data (ar_out)
  );

  // The slice's data register has no reset: its fields are driven out while the slice's
  // valid (a reset flop) is high and are zero while it is low, so they are known from reset.
  assign m_axi_arid    = m_axi_arvalid ? ar_out.id : '0;
  assign m_axi_araddr  = m_axi_arvalid ? ar_out.addr : '0;
  assign m_axi_arlen   = m_axi_arvalid ? ar_out.len : '0;
  assign m_axi_arsize  = AxSize;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AxCache;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_aruser  = m_axi_arvalid ? ar_out.user : '0;

  // ---------------------------------------------------------------------------------------
  // Write address: round robin, register slice, order FIFO of granted clients
  // ---------------------------------------------------------------------------------------
  logic         [1:0] aw_req;
  logic         [1:0] aw_grant;
  logic               aw_grant_idx;
  logic               aw_grant_valid;
  logic               aw_slice_ready;
  logic               aw_slice_valid;
  logic               aw_accept;
  logic               ord_in_ready;
  logic               ord_valid;
  logic               ord_client;
  logic               ord_pop;
  ebt_axi_req_t       aw_sel;
  axi_areq_t          aw_in;
  axi_areq_t          aw_out;

  assign aw_req[AXI_WR_CLIENT_RXDMA] = rxdma_axi_aw_valid;
  assign aw_req[AXI_WR_CLIENT_CMPL]  = cmpl_axi_aw_valid;

  ebt_rr_arb #(
    .N(2)
  ) u_aw_arb (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (aw_req),
    .grant_accept(aw_accept),
    .grant       (aw_grant),
    .grant_idx   (aw_grant_idx),
    .grant_valid (aw_grant_valid)
  );

  // The order FIFO only loses room on an accept, so aw_slice_valid holds while it waits.
  assign aw_slice_valid = aw_grant_valid && ord_in_ready;
  assign aw_accept      = aw_slice_valid && aw_slice_ready;
  assign aw_sel         = (aw_grant_idx == AXI_WR_CLIENT_CMPL) ? cmpl_axi_aw : rxdma_axi_aw;

  always_comb begin
    aw_in.id   = {aw_grant_idx, aw_sel.tag};
    aw_in.addr = aw_sel.addr;
    aw_in.len  = aw_sel.len;
    aw_in.user = stream_of(fm_all_func_cfg, aw_sel.func[FuncIdxW-1:0]);
    aw_in.func = aw_sel.func;
  end

  assign rxdma_axi_aw_ready = aw_grant[AXI_WR_CLIENT_RXDMA] && aw_slice_ready && ord_in_ready;
  assign cmpl_axi_aw_ready  = aw_grant[AXI_WR_CLIENT_CMPL] && aw_slice_ready && ord_in_ready;

  ebt_reg_slice #(
    .Width(AReqW)
  ) u_aw_slice (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .in_valid (aw_slice_valid),
    .in_ready (aw_slice_ready),
    .in_data  (aw_in),
    .out_valid(m_axi_awvalid),
    .out_ready(m_axi_awready),
    .out_data (aw_out)
  );

  // Zero while the valid is low, as on AR.
  assign m_axi_awid    = m_axi_awvalid ? aw_out.id : '0;
  assign m_axi_awaddr  = m_axi_awvalid ? aw_out.addr : '0;
  assign m_axi_awlen   = m_axi_awvalid ? aw_out.len : '0;
  assign m_axi_awsize  = AxSize;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AxCache;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awuser  = m_axi_awvalid ? aw_out.user : '0;

  /* verilator lint_off UNUSEDSIGNAL */  // fill level: only the checker reads it
  logic [$clog2(WrOrderDepth+1)-1:0] ord_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_fifo #(
    .Width   (1),
    .Depth   (WrOrderDepth),
    .RamBased(1'b0)
  ) u_wr_order (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .in_valid  (aw_accept),
    .in_ready  (ord_in_ready),
    .in_data   (aw_grant_idx),
    .out_valid (ord_valid),
    .out_ready (ord_pop),
    .out_data  (ord_client),
    .fifo_count(ord_count)
  );

  // ---------------------------------------------------------------------------------------
  // Write data: the burst of the oldest granted AW, register slice
  // ---------------------------------------------------------------------------------------
  logic              w_in_valid;
  logic              w_slice_ready;
  logic [WBeatW-1:0] w_in;
  logic [WBeatW-1:0] w_out;
  logic [WBeatW-1:0] w_port;  // w_out, zero while m_axi_wvalid is low

  always_comb begin
    if (ord_client == AXI_WR_CLIENT_CMPL) begin
      w_in_valid = ord_valid && cmpl_axi_w_valid;
      w_in       = {cmpl_axi_w_data, cmpl_axi_w_strb, cmpl_axi_w_last};
    end else begin
      w_in_valid = ord_valid && rxdma_axi_w_valid;
      w_in       = {rxdma_axi_w_data, rxdma_axi_w_strb, rxdma_axi_w_last};
    end
  end

  assign rxdma_axi_w_ready = ord_valid && (ord_client == AXI_WR_CLIENT_RXDMA) && w_slice_ready;
  assign cmpl_axi_w_ready  = ord_valid && (ord_client == AXI_WR_CLIENT_CMPL) && w_slice_ready;
  assign ord_pop           = w_in_valid && w_slice_ready && w_in[0];

  ebt_reg_slice #(
    .Width(WBeatW)
  ) u_w_slice (
    .clk      (core_clk),
    .rst_n    (core_rst_n),
    .in_valid (w_in_valid),
    .in_ready (w_slice_ready),
    .in_data  (w_in),
    .out_valid(m_axi_wvalid),
    .out_ready(m_axi_wready),
    .out_data (w_out)
  );

  // Zero while the valid is low, as on AR.
  assign w_port      = m_axi_wvalid ? w_out : '0;
  assign m_axi_wdata = w_port[WBeatW-1-:DataW];
  assign m_axi_wstrb = w_port[StrbW:1];
  assign m_axi_wlast = w_port[0];

  // ---------------------------------------------------------------------------------------
  // Read data and write responses: registered once, routed by ID bit 7
  // ---------------------------------------------------------------------------------------
  logic                r_valid_s0;
  logic [AXI_ID_W-1:0] r_id_s0;
  logic [   DataW-1:0] r_data_s0;
  logic [         1:0] r_resp_s0;
  logic                r_last_s0;
  logic                b_valid_s0;
  logic [AXI_ID_W-1:0] b_id_s0;
  logic [         1:0] b_resp_s0;
  logic                r_fire;
  logic                b_fire;

  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // Clients have room for every beat: ready is high from the first cycle after reset.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      m_axi_rready <= 1'b0;
      m_axi_bready <= 1'b0;
      r_valid_s0   <= 1'b0;
      b_valid_s0   <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
      m_axi_bready <= 1'b1;
      r_valid_s0   <= r_fire;
      b_valid_s0   <= b_fire;
    end
  end

  always_ff @(posedge core_clk) begin
    if (r_fire) begin
      r_id_s0   <= m_axi_rid;
      r_data_s0 <= m_axi_rdata;
      r_resp_s0 <= m_axi_rresp;
      r_last_s0 <= m_axi_rlast;
    end
    if (b_fire) begin
      b_id_s0   <= m_axi_bid;
      b_resp_s0 <= m_axi_bresp;
    end
  end

  assign axi_dfetch_r_valid = r_valid_s0 && (r_id_s0[AXI_ID_W-1] == AXI_RD_CLIENT_DFETCH);
  assign axi_txdma_r_valid  = r_valid_s0 && (r_id_s0[AXI_ID_W-1] == AXI_RD_CLIENT_TXDMA);
  assign axi_dfetch_r_data  = r_data_s0;
  assign axi_txdma_r_data   = r_data_s0;
  assign axi_dfetch_r       = '{tag: r_id_s0[AXI_TAG_W-1:0], resp: r_resp_s0, last: r_last_s0};
  assign axi_txdma_r        = '{tag: r_id_s0[AXI_TAG_W-1:0], resp: r_resp_s0, last: r_last_s0};

  assign axi_rxdma_b_valid  = b_valid_s0 && (b_id_s0[AXI_ID_W-1] == AXI_WR_CLIENT_RXDMA);
  assign axi_cmpl_b_valid   = b_valid_s0 && (b_id_s0[AXI_ID_W-1] == AXI_WR_CLIENT_CMPL);
  assign axi_rxdma_b        = '{tag: b_id_s0[AXI_TAG_W-1:0], resp: b_resp_s0};
  assign axi_cmpl_b         = '{tag: b_id_s0[AXI_TAG_W-1:0], resp: b_resp_s0};

  // ---------------------------------------------------------------------------------------
  // Outstanding counts per function
  // ---------------------------------------------------------------------------------------
  ebt_axi_outst #(
    .NumFunc(NumFunc)
  ) u_rd_outst (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .iss_valid (m_axi_arvalid && m_axi_arready),
    .iss_id    (ar_out.id),
    .iss_func  (ar_out.func),
    .done_valid(r_valid_s0 && r_last_s0),
    .done_id   (r_id_s0),
    .outst_cnt (axi_fm_rd_outst)
  );

  ebt_axi_outst #(
    .NumFunc(NumFunc)
  ) u_wr_outst (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .iss_valid (m_axi_awvalid && m_axi_awready),
    .iss_id    (aw_out.id),
    .iss_func  (aw_out.func),
    .done_valid(b_valid_s0),
    .done_id   (b_id_s0),
    .outst_cnt (axi_fm_wr_outst)
  );

  // The function table is read for its stream IDs only.
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int f = 0; f < NumFunc; f++) begin
      unused_cfg ^= ^fm_all_func_cfg[f];
    end
  end

endmodule
