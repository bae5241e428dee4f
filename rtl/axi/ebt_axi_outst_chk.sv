// ebt_axi_outst_chk: concurrent assertions of ebt_axi_outst, bound to every instance.
// Function: a count never goes below zero or past its maximum.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_axi_outst_chk
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned OutstW   = AXI_ID_W + 1,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input logic                core_clk,
  input logic                core_rst_n,
  input logic                inc_valid_s1,
  input logic [FuncIdxW-1:0] inc_func_s1,
  input logic                dec_valid_s1,
  input logic [FuncIdxW-1:0] dec_func_s1,
  input logic [  OutstW-1:0] outst_cnt   [NumFunc]
);
  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  a_no_underflow :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    dec_valid_s1 && !(inc_valid_s1 && (inc_func_s1 == dec_func_s1))
    |-> outst_cnt[dec_func_s1] != '0);
  a_no_overflow :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    inc_valid_s1 && !(dec_valid_s1 && (inc_func_s1 == dec_func_s1))
    |-> outst_cnt[inc_func_s1] != '1);
endmodule
