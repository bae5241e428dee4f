// ebt_async_fifo_chk: concurrent assertions for ebt_async_fifo, bound to every instance.
// Function: write side: no write accepted while full; a stalled write stays offered with
//           its payload held, except while the FIFO's write side or the write source is in
//           reset (src_rst_n: the source's own reset, which may come before the write
//           side's and withdraws the offer; tied high where the source has no other reset);
//           read side: read payload stable while stalled; with RAM storage, a RAM read only
//           of an entry whose pointer crossed, output stage within its two entries, and
//           rd_valid exactly when the output stage holds an entry.
// Latency:  checker only.
// Handshakes: observes wr_valid/wr_ready (write clock) and rd_valid/rd_ready (read clock).
module ebt_async_fifo_chk #(
  parameter int unsigned Width         = 32,
  parameter int unsigned DepthLog2     = 4,
  parameter bit          PacketMode    = 1'b0,
  parameter int unsigned MaxFrameBeats = 0
) (
  input logic             wr_clk,
  input logic             wr_rst_n,
  input logic             src_rst_n,
  input logic             wr_valid,
  input logic             wr_ready,
  input logic [Width-1:0] wr_data,
  input logic             wr_last,
  input logic             wr_full,
  input logic             wr_push,
  input logic             rd_clk,
  input logic             rd_rst_n,
  input logic             rd_valid,
  input logic             rd_ready,
  input logic [Width-1:0] rd_data,
  input logic             rd_last,
  input logic             rd_mem_avail,
  input logic             rd_mem_rd,
  input logic [      1:0] rd_ob_count
);

  a_no_push_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_full |-> !wr_push);
  if (!PacketMode) begin : g_stream
    a_wr_stable :
    assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !src_rst_n)
      (wr_valid && !wr_ready) |=> (wr_valid && $stable(
      wr_data
    ) && $stable(
      wr_last
    )));
  end
  a_rd_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    (rd_valid && !rd_ready) |=> (rd_valid && $stable(
    rd_data
  ) && $stable(
    rd_last
  )));

  // Prefetch (constant zero with flop storage, where these hold trivially).
  a_mem_rd_avail :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_mem_rd |-> rd_mem_avail);
  a_ob_bound :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_ob_count <= 2'd2);
  if ((Width + 2) * (1 << DepthLog2) > 4096) begin : g_ram
    a_ob_valid :
    assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid == (rd_ob_count != '0));
  end

  // The write payload is checked in stream mode only.
  logic unused_chk;
  assign unused_chk = ^{DepthLog2, MaxFrameBeats, src_rst_n, wr_valid, wr_ready, wr_data, wr_last};

endmodule
