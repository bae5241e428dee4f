// ebt_txsched_dec: one-hot decoder of a queue number in two levels.
// Function: oh[i] is high when en is high and idx == i. The low and high halves of idx are
//           decoded separately (at most 32 outputs each) and each output is the AND of one
//           bit of each, so the per-queue writes of the scheduler's bitmaps share one small
//           decoder per event instead of an indexed write per bitmap.
// Latency:  combinational.
// Handshakes: none.
module ebt_txsched_dec #(
  parameter  int unsigned N  = 1024,
  localparam int unsigned IW = (N <= 2) ? 1 : $clog2(N)
) (
  input  logic          en,
  input  logic [IW-1:0] idx,
  output logic [ N-1:0] oh
);

  localparam int unsigned LoW = (IW + 1) / 2;
  localparam int unsigned HiW = IW - LoW;
  localparam int unsigned LoN = 1 << LoW;
  localparam int unsigned HiN = 1 << HiW;

  if ((N & (N - 1)) != 0 || N < 2) begin : g_bad_n
    $error("ebt_txsched_dec: N must be a power of two, at least 2");
  end

  logic [LoN-1:0] lo;
  logic [HiN-1:0] hi;

  always_comb begin
    for (int i = 0; i < LoN; i++) begin
      lo[i] = (idx[LoW-1:0] == LoW'(i));
    end
    for (int i = 0; i < HiN; i++) begin
      hi[i] = en && ((32'(idx) >> LoW) == i);
    end
    for (int i = 0; i < N; i++) begin
      oh[i] = hi[i>>LoW] && lo[i&(LoN-1)];
    end
  end

endmodule
