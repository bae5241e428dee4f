// tb_ram_asap7: test of the ASAP7 RAM mapping (syn/ram_asap7.f with the macro models).
// Function: one random checker per RAM shape of the Single-25G Compact configuration that
//           maps to macros, some flop shapes (small, or kept in flops by the area rule) and
//           a non-power-of-two depth over three banks; the two-clock 1R1W wrapper at the
//           port FIFO shapes of both configurations and some more, with the write clock
//           faster and then slower than the read clock; each against its own model.
// Latency:  prints TEST PASSED when every checker is done without error; $fatal otherwise
//           or when the cycle watchdog expires. Seed: +seed=N (default 1).
// Handshakes: none.
module tb_ram_asap7;

  localparam int unsigned Cycles = 4000;
  localparam int unsigned Watchdog = 12 * Cycles;
  localparam int unsigned NumSp = 7;
  localparam int unsigned NumRf = 16;
  // Width, depth of the single-port shapes.
  localparam int unsigned SpW[NumSp] = '{512, 512, 94, 207, 32, 500, 40};
  localparam int unsigned SpD[NumSp] = '{128, 256, 64, 16, 128, 4, 300};
  // Width, depth of the 1R1W shapes.
  localparam int unsigned RfW[NumRf] = '{
    128,
    207,
    134,
    146,
    410,
    31,
    112,
    128,
    16,
    64,
    80,
    160,
    127,
    8,
    103,
    192
  };
  localparam int unsigned RfD[NumRf] = '{
    128,
    32,
    32,
    32,
    16,
    288,
    256,
    512,
    16,
    64,
    32,
    16,
    16,
    256,
    16,
    8
  };
  // Width, depth of the two-clock 1R1W shapes: the port FIFO shapes (Compact RX, Dual RX, Dual
  // TX, Compact TX), three banks of a non-power-of-two depth, a small flop shape.
  localparam int unsigned Num2c = 6;
  localparam int unsigned TcW[Num2c] = '{147, 579, 578, 146, 40, 8};
  localparam int unsigned TcD[Num2c] = '{128, 64, 16, 16, 300, 4};

  logic        clk;
  int unsigned seed;
  logic        sp_done  [  NumSp];
  int unsigned sp_errors[  NumSp];
  logic        rf_done  [  NumRf];
  int unsigned rf_errors[  NumRf];
  // Clock pairs that never rise at the same instant: write faster (a), write slower (b).
  logic        wclk_a;
  logic        rclk_a;
  logic        wclk_b;
  logic        rclk_b;
  logic        tc_done  [2*Num2c];
  int unsigned tc_errors[2*Num2c];

  for (genvar i = 0; i < NumSp; i++) begin : g_sp
    tb_ram_1rw_chk #(
      .Width (SpW[i]),
      .Depth (SpD[i]),
      .Cycles(Cycles)
    ) u_chk (
      .clk   (clk),
      .seed  (seed + i),
      .done  (sp_done[i]),
      .errors(sp_errors[i])
    );
  end

  for (genvar i = 0; i < NumRf; i++) begin : g_rf
    tb_ram_1r1w_chk #(
      .Width (RfW[i]),
      .Depth (RfD[i]),
      .Cycles(Cycles)
    ) u_chk (
      .clk   (clk),
      .seed  (seed + 100 + i),
      .done  (rf_done[i]),
      .errors(rf_errors[i])
    );
  end

  for (genvar i = 0; i < Num2c; i++) begin : g_2c
    tb_ram_1r1w_2c_chk #(
      .Width (TcW[i]),
      .Depth (TcD[i]),
      .Cycles(Cycles)
    ) u_chk_a (
      .wr_clk(wclk_a),
      .rd_clk(rclk_a),
      .seed  (seed + 200 + i),
      .done  (tc_done[2*i]),
      .errors(tc_errors[2*i])
    );
    tb_ram_1r1w_2c_chk #(
      .Width (TcW[i]),
      .Depth (TcD[i]),
      .Cycles(Cycles)
    ) u_chk_b (
      .wr_clk(wclk_b),
      .rd_clk(rclk_b),
      .seed  (seed + 300 + i),
      .done  (tc_done[2*i+1]),
      .errors(tc_errors[2*i+1])
    );
  end

  // Rising edges: wclk_a at 3 + 6k, rclk_a at 4 + 8k, wclk_b at 5 + 10k, rclk_b at 2 + 4k
  // (odd against even instants).
  initial begin
    wclk_a = 1'b0;
    forever #3 wclk_a = !wclk_a;
  end
  initial begin
    rclk_a = 1'b0;
    forever #4 rclk_a = !rclk_a;
  end
  initial begin
    wclk_b = 1'b0;
    forever #5 wclk_b = !wclk_b;
  end
  initial begin
    rclk_b = 1'b0;
    forever #2 rclk_b = !rclk_b;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    int unsigned total;
    bit          all_done;
    for (int unsigned c = 0; c < Watchdog; c++) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int unsigned i = 0; i < NumSp; i++) all_done &= (sp_done[i] === 1'b1);
      for (int unsigned i = 0; i < NumRf; i++) all_done &= (rf_done[i] === 1'b1);
      for (int unsigned i = 0; i < 2 * Num2c; i++) all_done &= (tc_done[i] === 1'b1);
      if (all_done) break;
    end
    if (!all_done) $fatal(1, "watchdog: checkers not done after %0d cycles", Watchdog);
    total = 0;
    for (int unsigned i = 0; i < NumSp; i++) total += sp_errors[i];
    for (int unsigned i = 0; i < NumRf; i++) total += rf_errors[i];
    for (int unsigned i = 0; i < 2 * Num2c; i++) total += tc_errors[i];
    if (total != 0) $fatal(1, "%0d RAM mismatches", total);
    $display("TEST PASSED");
    $finish;
  end

endmodule
