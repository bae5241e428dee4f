// ebt_fifo_chk: concurrent assertions for ebt_fifo, bound to every instance.
// Function: checks the FIFO's handshakes and fill level: output payload stable while
//           stalled, count within 0..Depth, ready low when full, valid low when empty,
//           count tracking pushes and pops.
// Latency:  checker only.
// Handshakes: observes in_valid/in_ready and out_valid/out_ready.
module ebt_fifo_chk #(
  parameter  int unsigned Width    = 32,
  parameter  int unsigned Depth    = 8,
  parameter  bit          RamBased = 1'b0,
  localparam int unsigned CntW     = $clog2(Depth + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             in_ready,
  input logic [Width-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [Width-1:0] out_data,
  input logic [ CntW-1:0] fifo_count
);

  logic in_push;
  logic out_pop;
  assign in_push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= CntW'(Depth));
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_count == CntW'(Depth)) |-> !in_ready);
  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_count == '0) |-> !out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && !out_ready) |=> (out_valid && $stable(
    out_data
  )));
  a_count_track :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fifo_count == $past(
    fifo_count
  ) + CntW'($past(
    in_push
  )) - CntW'($past(
    out_pop
  )));

  // Parameters and the input payload are observed for completeness only.
  logic unused_chk;
  assign unused_chk = ^{in_data, RamBased};

endmodule
