// ebt_axi_mgr_chk: protocol checker of the block's AXI4 manager port (instantiated in the
// top-level testbench on the port's wires).
// Checks: AW/W/AR valid and payload stable until ready; B/R ready are the block's, so only
//         their handshakes are counted; AxSIZE full beat, AxBURST INCR, AxCACHE 0011, AxPROT
//         000; no burst past 4 KB or across a 4 KB boundary; W beats per burst = AWLEN + 1
//         with WLAST on the last one only (W may lead AW); no B or R for an ID that has
//         nothing outstanding.
`timescale 1ns / 1ps
module ebt_axi_mgr_chk #(
  parameter int unsigned DataW = 512
) (
  input logic               clk,
  input logic               rst_n,
  input logic               awvalid,
  input logic               awready,
  input logic [        7:0] awid,
  input logic [       63:0] awaddr,
  input logic [        7:0] awlen,
  input logic [        2:0] awsize,
  input logic [        1:0] awburst,
  input logic [        3:0] awcache,
  input logic [        2:0] awprot,
  input logic [       15:0] awuser,
  input logic               wvalid,
  input logic               wready,
  input logic [  DataW-1:0] wdata,
  input logic [DataW/8-1:0] wstrb,
  input logic               wlast,
  input logic               bvalid,
  input logic               bready,
  input logic [        7:0] bid,
  input logic               arvalid,
  input logic               arready,
  input logic [        7:0] arid,
  input logic [       63:0] araddr,
  input logic [        7:0] arlen,
  input logic [        2:0] arsize,
  input logic [        1:0] arburst,
  input logic [        3:0] arcache,
  input logic [        2:0] arprot,
  input logic [       15:0] aruser,
  input logic               rvalid,
  input logic               rready,
  input logic [        7:0] rid,
  input logic               rlast
);
  localparam int unsigned BeatBytes = DataW / 8;
  localparam logic [2:0] FullSize = 3'($clog2(BeatBytes));
  localparam int unsigned MaxBeats = 4096 / BeatBytes;

  // Handshake stability.
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
    {awid, awaddr, awlen, awsize, awburst, awcache, awprot, awuser}
  ))
  else $error("axi_mgr_chk: AW changed or dropped before awready");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
    {wdata, wstrb, wlast}
  ))
  else $error("axi_mgr_chk: W changed or dropped before wready");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
    {arid, araddr, arlen, arsize, arburst, arcache, arprot, aruser}
  ))
  else $error("axi_mgr_chk: AR changed or dropped before arready");

  // Burst attributes.
  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awsize == FullSize && awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000)
  else
    $error("axi_mgr_chk: AW size/burst/cache/prot %0d/%0d/%b/%b", awsize, awburst, awcache, awprot);
  a_ar_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arsize == FullSize && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000)
  else
    $error("axi_mgr_chk: AR size/burst/cache/prot %0d/%0d/%b/%b", arsize, arburst, arcache, arprot);

  function automatic logic crosses_4k(logic [63:0] a, logic [7:0] len);
    logic [63:0] aligned;
    logic [63:0] last;
    aligned = a & ~64'(BeatBytes - 1);
    last    = aligned + 64'((int'(len) + 1) * BeatBytes) - 1;
    return (a[63:12] != last[63:12]) || (int'(len) + 1 > int'(MaxBeats));
  endfunction

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !crosses_4k(awaddr, awlen))
  else $error("axi_mgr_chk: AW %h len %0d crosses 4 KB", awaddr, awlen);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !crosses_4k(araddr, arlen))
  else $error("axi_mgr_chk: AR %h len %0d crosses 4 KB", araddr, arlen);
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {awvalid, wvalid, arvalid, bready, rready}
  ))
  else $error("axi_mgr_chk: X on a valid or ready");

  // W beat counting against AW lengths, in order; W may lead its AW.
  int unsigned aw_lens[$];
  int unsigned w_lens [$];
  int unsigned w_cnt;
  int unsigned rd_out [int];
  int unsigned wr_out [int];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_cnt = 0;
      rd_out.delete();
      wr_out.delete();
    end else begin
      if (awvalid && awready) begin
        aw_lens.push_back(int'(awlen) + 1);
        wr_out[int'(awid)] = (wr_out.exists(int'(awid)) ? wr_out[int'(awid)] : 0) + 1;
      end
      if (arvalid && arready)
        rd_out[int'(arid)] = (rd_out.exists(int'(arid)) ? rd_out[int'(arid)] : 0) + 1;
      if (wvalid && wready) begin
        w_cnt++;
        if (wlast) begin
          w_lens.push_back(w_cnt);
          w_cnt = 0;
        end else if (aw_lens.size() > w_lens.size() && w_cnt >= aw_lens[w_lens.size()]) begin
          $error("axi_mgr_chk: W burst longer than its AWLEN+1 (%0d) without WLAST",
                 aw_lens[w_lens.size()]);
        end
      end
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0])
          $error("axi_mgr_chk: W burst of %0d beats for AWLEN+1 = %0d", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (bvalid && bready) begin
        if (!wr_out.exists(int'(bid)) || wr_out[int'(bid)] == 0)
          $error("axi_mgr_chk: B for id %h with no write outstanding", bid);
        else wr_out[int'(bid)]--;
      end
      if (rvalid && rready && rlast) begin
        if (!rd_out.exists(int'(rid)) || rd_out[int'(rid)] == 0)
          $error("axi_mgr_chk: R for id %h with no read outstanding", rid);
        else rd_out[int'(rid)]--;
      end
    end
  end
endmodule
