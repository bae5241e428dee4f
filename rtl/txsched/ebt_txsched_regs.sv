// ebt_txsched_regs: scheduler registers of one port (TXS_RATE, TXS_BURST, TXS_WEIGHT per
//           function selected by FSEL, TXS_PERIOD per port).
// Function: decodes requests in the port's window 0x880 + 0x20 * Port; other offsets read
//           zero and ignore writes. Per-function settings are flop arrays (64 entries).
//           Byte strobes are treated as all ones.
// Latency:  response one cycle after the request is accepted.
// Handshakes: request valid/ready (always ready); response valid, no ready.
module ebt_txsched_regs
  import ebt_pkg::*;
  import ebt_txsched_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           Port    = 0,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           FIdxW   = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input  logic                         core_clk,
  input  logic                         core_rst_n,
  // Register bus
  input  logic                         regs_txsched_req_valid,
  output logic                         regs_txsched_req_ready,
  /* verilator lint_off UNUSEDSIGNAL */  // strobes are treated as all ones
  input  ebt_reg_req_t                 regs_txsched_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                         txsched_regs_rsp_valid,
  output ebt_reg_rsp_t                 txsched_regs_rsp,
  // Settings
  output logic         [TS_RATE_W-1:0] cfg_rate              [NumFunc],
  output logic                         cfg_unlimited         [NumFunc],
  output logic         [TS_RATE_W-1:0] cfg_burst             [NumFunc],
  output logic         [ TS_WGT_W-1:0] cfg_weight            [NumFunc],
  output logic         [ TS_PER_W-1:0] cfg_period
);

  import ebt_regmap_pkg::*;

  localparam logic [11:0] WinBase = REG_TXS_RATE + 12'(Port * REG_TXS_PORT1_SIZE);
  localparam logic [4:0] OfsRate = 5'(REG_TXS_RATE - REG_TXS_RATE);
  localparam logic [4:0] OfsBurst = 5'(REG_TXS_BURST - REG_TXS_RATE);
  localparam logic [4:0] OfsWeight = 5'(REG_TXS_WEIGHT - REG_TXS_RATE);
  localparam logic [4:0] OfsPeriod = 5'(REG_TXS_PERIOD - REG_TXS_RATE);

  if (Port >= Cfg.num_ports) begin : g_bad_port
    $error("ebt_txsched_regs: Port must be below num_ports");
  end

  logic                  req_take;
  logic                  in_win;
  logic                  func_ok;
  logic [           4:0] ofs;
  logic [    FUNC_W-1:0] fsel;
  logic [     FIdxW-1:0] fidx;
  logic [REG_DATA_W-1:0] rdata;

  assign regs_txsched_req_ready = 1'b1;
  assign req_take               = regs_txsched_req_valid;
  assign in_win                 = (regs_txsched_req.addr[11:5] == WinBase[11:5]);
  assign ofs                    = regs_txsched_req.addr[4:0];
  assign fsel                   = regs_txsched_req.func;
  assign func_ok                = (32'(fsel) < NumFunc);
  assign fidx                   = FIdxW'(fsel);

  always_comb begin
    rdata = '0;
    if (in_win) begin
      unique case (ofs)
        OfsRate: begin
          if (func_ok) begin
            rdata[REG_TXS_RATE_UNLIMITED_LSB] = cfg_unlimited[fidx];
            rdata[TS_RATE_W-1:0]              = cfg_rate[fidx];
          end
        end
        OfsBurst: begin
          if (func_ok) rdata[TS_RATE_W-1:0] = cfg_burst[fidx];
        end
        OfsWeight: begin
          if (func_ok) rdata[TS_WGT_W-1:0] = cfg_weight[fidx];
        end
        OfsPeriod: rdata[TS_PER_W-1:0] = cfg_period;
        default:   rdata = '0;
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        cfg_rate[f]      <= '0;
        cfg_unlimited[f] <= 1'b1;
        cfg_burst[f]     <= '0;
        cfg_weight[f]    <= TS_WEIGHT_RESET;
      end
      cfg_period <= TS_PERIOD_RESET;
    end else if (req_take && regs_txsched_req.wr && in_win) begin
      for (int f = 0; f < NumFunc; f++) begin
        if (fsel == FUNC_W'(f)) begin
          if (ofs == OfsRate) begin
            cfg_rate[f]      <= regs_txsched_req.wdata[TS_RATE_W-1:0];
            cfg_unlimited[f] <= regs_txsched_req.wdata[REG_TXS_RATE_UNLIMITED_LSB];
          end
          if (ofs == OfsBurst) begin
            cfg_burst[f] <= regs_txsched_req.wdata[TS_RATE_W-1:0];
          end
          if (ofs == OfsWeight) begin
            cfg_weight[f] <= regs_txsched_req.wdata[TS_WGT_W-1:0];
          end
        end
      end
      if (ofs == OfsPeriod) begin
        cfg_period <= regs_txsched_req.wdata[TS_PER_W-1:0];
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      txsched_regs_rsp_valid <= 1'b0;
    end else begin
      txsched_regs_rsp_valid <= req_take;
    end
  end

  always_ff @(posedge core_clk) begin
    if (req_take) begin
      txsched_regs_rsp.rdata <= regs_txsched_req.wr ? '0 : rdata;
      txsched_regs_rsp.err   <= 1'b0;
    end
  end

endmodule
