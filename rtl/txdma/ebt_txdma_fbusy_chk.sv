// ebt_txdma_fbusy_chk: concurrent assertions of ebt_txdma_fbusy.
// Function: no function's work or buffer count goes below zero or past its maximum; a
//           port's sent FIFO never refuses a job the drain takes, and txoff never returns a
//           credit for which no job was taken.
// Latency:  checker only.
// Handshakes: observes the events and the FIFOs.
module ebt_txdma_fbusy_chk
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           Jobs     = Cfg.tx_jobs_port,
  localparam int unsigned           MaxWork  = 8 + NumPorts * (64 + Jobs) + Cfg.tx_rd_outst,
  localparam int unsigned           CntW     = $clog2(MaxWork + 1)
) (
  input logic            core_clk,
  input logic            core_rst_n,
  input logic [CntW-1:0] work_cnt          [ NumFunc],
  input logic [     3:0] work_inc          [ NumFunc],
  input logic [     3:0] work_dec          [ NumFunc],
  input logic [CntW-1:0] buf_cnt           [ NumFunc][2],
  input logic [     1:0] buf_inc           [ NumFunc][2],
  input logic            buf_dec           [ NumFunc][2],
  input logic            sent_valid        [NumPorts],
  input logic            sent_in_ready     [NumPorts],
  input logic            sent_out_valid    [NumPorts],
  input logic            txoff_txdma_credit[NumPorts]
);

  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    a_work_no_underflow :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      (32'(work_cnt[f]) + 32'(work_inc[f])) >= 32'(work_dec[f]));
    a_work_no_overflow :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      (32'(work_cnt[f]) + 32'(work_inc[f]) - 32'(work_dec[f])) <= MaxWork);
    for (genvar g = 0; g < 2; g++) begin : g_gen
      a_buf_no_underflow :
      assert property (@(posedge core_clk) disable iff (!chk_on)
        (32'(buf_cnt[f][g]) + 32'(buf_inc[f][g])) >= 32'(buf_dec[f][g]));
      a_buf_no_overflow :
      assert property (@(posedge core_clk) disable iff (!chk_on)
        (32'(buf_cnt[f][g]) + 32'(buf_inc[f][g]) - 32'(buf_dec[f][g])) <= MaxWork);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_sent_room :
    assert property (@(posedge core_clk) disable iff (!chk_on) sent_valid[p] |-> sent_in_ready[p]);
    a_credit_has_job :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      txoff_txdma_credit[p] |-> sent_out_valid[p]);
  end

endmodule
