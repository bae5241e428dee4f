// ebt_regs_chk: concurrent assertions of ebt_regs, bound to every instance.
// Function: AXI4-Lite readies low until the first edge after reset; B and R hold until
//           accepted; register-bus requests hold until accepted;
//           at most RegOutst requests open; a slot FIFO is never pushed when full and a
//           target never answers without an open request.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_regs_chk
  import ebt_pkg::*;
  import ebt_regs_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumSrc   = TGT_SINGLE + NumPorts,
  localparam int unsigned           CntW     = $clog2(RegOutst + 1)
) (
  input logic                    core_clk,
  input logic                    core_rst_n,
  input logic                    s_axil_awready,
  input logic                    s_axil_wready,
  input logic                    s_axil_arready,
  input logic                    s_axil_bvalid,
  input logic                    s_axil_bready,
  input logic         [     1:0] s_axil_bresp,
  input logic                    s_axil_rvalid,
  input logic                    s_axil_rready,
  input logic         [    31:0] s_axil_rdata,
  input logic         [     1:0] s_axil_rresp,
  input logic         [CntW-1:0] outst_cnt,
  input logic                    src_req_valid  [NumSrc],
  input logic                    src_req_ready  [NumSrc],
  input logic                    src_take       [NumSrc],
  input logic                    src_rsp_valid  [NumSrc],
  input logic                    slot_fifo_ready[NumSrc],
  input logic                    slot_fifo_valid[NumSrc],
  input ebt_reg_req_t            req_s1
);
  // Checks start the cycle after reset release. A flop keeps core_rst_n an asynchronous-only net.
  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  // A manager may present an access while this unit is still in reset: nothing is taken then.
  a_ready_after_reset :
  assert property (@(posedge core_clk)
    !chk_on |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_b_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
    s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
    s_axil_rdata
  ) && $stable(
    s_axil_rresp
  ));
  a_outst_max :
  assert property (@(posedge core_clk) disable iff (!chk_on) outst_cnt <= CntW'(RegOutst));

  for (genvar k = 0; k < NumSrc; k++) begin : g_src
    a_req_stable :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      src_req_valid[k] && !src_req_ready[k] |=> src_req_valid[k] && $stable(
      req_s1
    ));
    a_slot_push :
    assert property (@(posedge core_clk) disable iff (!chk_on) src_take[k] |-> slot_fifo_ready[k]);
    a_rsp_expected :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      src_rsp_valid[k] |-> slot_fifo_valid[k]);
  end
endmodule
