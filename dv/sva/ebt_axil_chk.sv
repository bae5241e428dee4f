// ebt_axil_chk: protocol checker of the block's AXI4-Lite subordinate port.
// Checks: B and R valid and payload stable until ready; a response only for an accepted
//         request (one B per AW and W pair, one R per AR); every manager-side valid stable
//         until ready (checks the driver too); responses are OKAY, SLVERR or DECERR.
`timescale 1ns / 1ps
module ebt_axil_chk (
  input logic        clk,
  input logic        rst_n,
  input logic        awvalid,
  input logic        awready,
  input logic        wvalid,
  input logic        wready,
  input logic        bvalid,
  input logic        bready,
  input logic [ 1:0] bresp,
  input logic        arvalid,
  input logic        arready,
  input logic        rvalid,
  input logic        rready,
  input logic [31:0] rdata,
  input logic [ 1:0] rresp
);
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
    bresp
  ))
  else $error("axil_chk: B changed or dropped before bready");
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
    {rdata, rresp}
  ))
  else $error("axil_chk: R changed or dropped before rready");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("axil_chk: AW valid dropped");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else $error("axil_chk: W valid dropped");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else $error("axil_chk: AR valid dropped");
  a_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bvalid |-> bresp != 2'b01) and (rvalid |-> rresp != 2'b01))
  else $error("axil_chk: EXOKAY on AXI4-Lite");

  int n_aw;
  int n_w;
  int n_b;
  int n_ar;
  int n_r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_aw = 0;
      n_w  = 0;
      n_b  = 0;
      n_ar = 0;
      n_r  = 0;
    end else begin
      if (awvalid && awready) n_aw++;
      if (wvalid && wready) n_w++;
      if (arvalid && arready) n_ar++;
      if (bvalid && bready) begin
        n_b++;
        if (n_b > n_aw || n_b > n_w) $error("axil_chk: B before its AW and W were accepted");
      end
      if (rvalid && rready) begin
        n_r++;
        if (n_r > n_ar) $error("axil_chk: R before its AR was accepted");
      end
    end
  end
endmodule
