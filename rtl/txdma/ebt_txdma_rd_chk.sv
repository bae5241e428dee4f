// ebt_txdma_rd_chk: concurrent assertions of ebt_txdma_rd (function-level reset).
// Function: no read is cut from a buffer of a function whose reset walk has ended, nor
//           from a buffer of an older generation than its function's (pushed before the
//           function's last done); while a function's walk has ended and its reset is
//           active, every AR of it is one of the reads cut before the walk ended (counted
//           here from the cuts and the AR handshakes, in order).
// Latency:  checker only.
// Handshakes: observes w0 and AR.
module ebt_txdma_rd_chk
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           FIdxW   = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input logic                       core_clk,
  input logic                       core_rst_n,
  input logic         [NumFunc-1:0] fm_txdma_flr_walked,
  input logic         [NumFunc-1:0] fn_gen,
  input logic                       fb_read_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic         [ FUNC_W-1:0] fb_read_func,         // bits above the function index unused
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                       w0s_gen,
  input logic                       txdma_axi_ar_valid,
  input logic                       txdma_axi_ar_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  input ebt_axi_req_t               txdma_axi_ar          // the function only
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  logic [FIdxW-1:0] rd_f;
  assign rd_f = fb_read_func[FIdxW-1:0];

  a_no_read_walked :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fb_read_valid |-> !fm_txdma_flr_walked[rd_f]);
  a_no_read_old_gen :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fb_read_valid |-> (w0s_gen == fn_gen[rd_f]));

  // Per function: reads cut and not yet through AR; at the walk's end, how many of them
  // may still go out.
  logic ar_go;
  assign ar_go = txdma_axi_ar_valid && txdma_axi_ar_ready;

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    int   open_n;
    int   pre_n;
    int   pre_now;
    logic walked_q;
    logic cut_f;
    logic ar_f;
    assign cut_f   = fb_read_valid && (rd_f == FIdxW'(f));
    assign ar_f    = ar_go && (txdma_axi_ar.func[FIdxW-1:0] == FIdxW'(f));
    assign pre_now = (fm_txdma_flr_walked[f] && !walked_q) ? open_n : pre_n;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        open_n   <= 0;
        pre_n    <= 0;
        walked_q <= 1'b0;
      end else begin
        open_n   <= open_n + int'(cut_f) - int'(ar_f);
        pre_n    <= pre_now - int'(ar_f && fm_txdma_flr_walked[f]);
        walked_q <= fm_txdma_flr_walked[f];
      end
    end

    a_ar_after_walk_cut_before :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      (ar_f && fm_txdma_flr_walked[f]) |-> (pre_now > 0));
  end

endmodule
