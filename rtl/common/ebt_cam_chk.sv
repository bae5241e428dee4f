// ebt_cam_chk: concurrent assertions for ebt_cam, bound to every instance.
// Function: a hit names a valid entry whose key matches, lk_hit is high exactly when some
//           valid entry matches, and the free index names an invalid entry.
// Latency:  checker only.
// Handshakes: none (combinational lookup).
module ebt_cam_chk #(
  parameter  int unsigned Entries = 16,
  parameter  int unsigned KeyW    = 48,
  parameter  int unsigned DataW   = 8,
  localparam int unsigned IdxW    = (Entries <= 2) ? 1 : $clog2(Entries)
) (
  input logic               clk,
  input logic               rst_n,
  input logic [Entries-1:0] cam_valid,
  input logic [Entries-1:0] cam_match,
  input logic               lk_hit,
  input logic [   IdxW-1:0] lk_idx,
  input logic               free_valid,
  input logic [   IdxW-1:0] free_idx
);

  a_hit_any :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hit == (|cam_match));
  a_hit_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    lk_hit |-> (cam_valid[lk_idx] && cam_match[lk_idx]));
  a_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !cam_valid[free_idx]);
  a_free_any :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == !(&cam_valid));

  logic unused_chk;
  assign unused_chk = ^{KeyW, DataW};

endmodule
