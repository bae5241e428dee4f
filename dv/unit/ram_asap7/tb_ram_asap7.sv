// tb_ram_asap7: test of the ASAP7 RAM mapping (syn/ram_asap7.f with the macro models).
// Function: one random checker per Width x Depth of every ebt_ram_1rw, ebt_ram_1r1w and
//           ebt_ram_1r1w_2c instance of the Single-25G Compact configuration that maps to
//           macros (8 single-port, 29 1R1W, 1 two-clock shape), plus some flop shapes (small,
//           or kept in flops by the area rule), a partly used column, non-power-of-two depths
//           over several banks and the port FIFO shapes of Dual-100G Server. Each two-clock
//           shape runs twice, with the write clock faster and then slower than the read
//           clock. Each checker runs Cycles cycles against its own reference model.
// Latency:  prints TEST PASSED when every checker is done without error; $fatal otherwise
//           or when the cycle watchdog expires. Seed: +seed=N (default 1).
// Handshakes: none.
module tb_ram_asap7;

  localparam int unsigned Cycles = 4000;
  localparam int unsigned Watchdog = 12 * Cycles;
  localparam int unsigned NumSp = 10;
  localparam int unsigned NumRf = 31;
  // Width, depth of the single-port shapes: TX buffer, RX cell buffer, MSI vectors, queue
  // context SRAM, mailbox, a flop shape, five banks of a non-power-of-two depth, then the
  // exact-match entries, the RSS key image and the exact-match operation words of rxclass.
  localparam int unsigned SpW[NumSp] = '{512, 512, 94, 207, 32, 500, 40, 1476, 32, 32};
  localparam int unsigned SpD[NumSp] = '{128, 256, 64, 16, 128, 4, 300, 16, 40, 64};
  // Width, depth of the 1R1W shapes (the unit whose RAM has the shape, in the width list).
  localparam int unsigned RfW[NumRf] = '{
    128,  // dfetch TX descriptor cache
    207,  // qm context cache lines
    134,  // rxbuf write staging
    146,  // rxparse data FIFO
    410,  // rxparse header FIFO
    31,  // rxbuf queue links
    112,  // rxbuf queue records
    128,  // txdma reorder buffer
    128,  // txoff header templates and final-stage banks
    64,  // dfetch RX descriptor caches
    80,  // txdma job contexts, txoff segment value FIFO
    160,  // dfetch engine state
    127,  // cmpl queue state
    8,  // rxbuf free list and cell links
    103,  // three columns, the last one partly used
    192,  // a flop shape
    104,  // rxparse result FIFO
    1476,  // rxclass exact-match entries, port copy
    32,  // rxclass exact-match hit counters and their mirror
    162,  // txoff end-of-frame FIFO
    36,  // txoff IPv4 record queue
    44,  // txoff TCP/UDP record queue
    93,  // txoff window record queue
    133,  // txoff decision FIFO
    64,  // txoff sums FIFO
    193,  // stats RX completion counter banks
    129,  // stats TX packet counter banks
    65,  // stats TX error and RX drop counter banks
    114,  // stats RX completion overflow FIFO
    82,  // stats TX packet overflow FIFO
    50  // stats TX error and RX drop overflow FIFOs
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
    8,
    16,
    16,
    68,
    32,
    32,
    32,
    32,
    32,
    32,
    32,
    32,
    32,
    32,
    32,
    32
  };
  // Width, depth of the two-clock 1R1W shapes: the port RX FIFO of Compact, the port RX and TX
  // FIFOs of Dual, a shallow four-column tile, three banks of a non-power-of-two depth, a
  // small flop shape.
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
