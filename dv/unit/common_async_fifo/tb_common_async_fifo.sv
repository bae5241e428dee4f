// tb_common_async_fifo: unit test of ebt_async_fifo, stream and packet mode, both storages.
// Function: four instances: stream mode in flops (16 x 8) and in RAM (576 x 16, the Dual TX
//           port shape), packet mode in flops (16 x 32) and in RAM (145 x 128, the Compact
//           RX port shape). Stream phases: write clock faster, slower and close to the read
//           clock with random valid and ready (every word once, in order); full rate with the
//           write clock faster (no read cycle without a word after the first); a fill with the
//           reader stalled (exactly 2^DepthLog2 words taken). Packet phase: frames written
//           without stalls while the reader stalls for long stretches (see tb_afifo_packet),
//           with the reader slower and then faster than the writer.
// Latency:  not checked.
// Handshakes: the instances drive their own traffic; watchdog per phase.
module tb_common_async_fifo;

  localparam int unsigned SfW = 16;
  localparam int unsigned SfLog2 = 3;
  localparam int unsigned SrW = 576;
  localparam int unsigned SrLog2 = 4;
  localparam int unsigned NumStream = 2;
  localparam int unsigned NumPacket = 2;
  localparam int unsigned Frames = 300;

  logic        wr_clk;
  logic        rd_clk;
  logic        rst_n;
  int unsigned wr_half;
  int unsigned rd_half;
  int unsigned seed;
  int unsigned errors;

  initial begin
    wr_clk = 1'b0;
    forever #(wr_half) wr_clk = !wr_clk;
  end
  initial begin
    rd_clk = 1'b0;
    #1;
    forever #(rd_half) rd_clk = !rd_clk;
  end

  // ------------------------------------------------------------------ stream instances
  logic        s_run;
  logic        s_clear;
  logic        s_full_rate;
  logic        s_rd_hold;
  int unsigned s_target;
  int unsigned s_sent      [NumStream];
  int unsigned s_got       [NumStream];
  int unsigned s_bubbles   [NumStream];
  int unsigned s_errors    [NumStream];

  tb_afifo_stream #(
    .Width    (SfW),
    .DepthLog2(SfLog2)
  ) u_s_flop (
    .wr_clk   (wr_clk),
    .rd_clk   (rd_clk),
    .rst_n    (rst_n),
    .run      (s_run),
    .clear    (s_clear),
    .full_rate(s_full_rate),
    .rd_hold  (s_rd_hold),
    .target   (s_target),
    .sent     (s_sent[0]),
    .got      (s_got[0]),
    .bubbles  (s_bubbles[0]),
    .errors   (s_errors[0])
  );

  tb_afifo_stream #(
    .Width    (SrW),
    .DepthLog2(SrLog2)
  ) u_s_ram (
    .wr_clk   (wr_clk),
    .rd_clk   (rd_clk),
    .rst_n    (rst_n),
    .run      (s_run),
    .clear    (s_clear),
    .full_rate(s_full_rate),
    .rd_hold  (s_rd_hold),
    .target   (s_target),
    .sent     (s_sent[1]),
    .got      (s_got[1]),
    .bubbles  (s_bubbles[1]),
    .errors   (s_errors[1])
  );

  // ------------------------------------------------------------------ packet instances
  logic        p_start;
  logic        p_stall;
  logic        p_check;
  logic        p_done  [NumPacket];
  int unsigned p_errors[NumPacket];

  tb_afifo_packet #(
    .Width    (16),
    .DepthLog2(5),
    .MaxBeats (12)
  ) u_p_flop (
    .wr_clk  (wr_clk),
    .rd_clk  (rd_clk),
    .rst_n   (rst_n),
    .start   (p_start),
    .count   (Frames),
    .rd_stall(p_stall),
    .check   (p_check),
    .wr_done (p_done[0]),
    .errors  (p_errors[0])
  );

  tb_afifo_packet #(
    .Width    (145),
    .DepthLog2(7),
    .MaxBeats (96)
  ) u_p_ram (
    .wr_clk  (wr_clk),
    .rd_clk  (rd_clk),
    .rst_n   (rst_n),
    .start   (p_start),
    .count   (Frames),
    .rd_stall(p_stall),
    .check   (p_check),
    .wr_done (p_done[1]),
    .errors  (p_errors[1])
  );

  // Sent and received totals over both stream instances.
  function automatic bit stream_all_got(int unsigned words);
    for (int unsigned i = 0; i < NumStream; i++) begin
      if (s_got[i] < words) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic stream_phase(int unsigned wh, int unsigned rh, int unsigned words, bit full,
                              bit fill);
    int unsigned waited;
    wr_half = wh;
    rd_half = rh;
    s_clear = 1'b1;
    #1;
    s_clear     = 1'b0;
    s_target    = words;
    s_full_rate = full;
    s_rd_hold   = fill;
    s_run       = 1'b1;
    waited      = 0;
    if (fill) begin
      // The reader stalls long enough for every pointer to settle.
      repeat (200) @(posedge rd_clk);
      if (s_sent[0] != (1 << SfLog2)) begin
        $display("ERROR fill: flop FIFO took %0d words, expected %0d", s_sent[0], 1 << SfLog2);
        errors++;
      end
      if (s_sent[1] != (1 << SrLog2)) begin
        $display("ERROR fill: RAM FIFO took %0d words, expected %0d", s_sent[1], 1 << SrLog2);
        errors++;
      end
      s_rd_hold = 1'b0;
    end
    while (!stream_all_got(
      words
    )) begin
      @(posedge rd_clk);
      waited++;
      if (waited > words * 20) begin
        $fatal(1, "watchdog: stream phase %0d/%0d", wh, rh);
      end
    end
    s_run = 1'b0;
    if (full) begin
      for (int unsigned i = 0; i < NumStream; i++) begin
        if (s_bubbles[i] != 0) begin
          $display("ERROR full rate, instance %0d: %0d read cycles without a word", i,
                   s_bubbles[i]);
          errors++;
        end
      end
    end
    repeat (20) @(posedge rd_clk);
    $display("stream phase write half-period %0d read half-period %0d (full rate %0d, fill %0d):",
             wh, rh, full, fill, " %0d and %0d words", s_got[0], s_got[1]);
  endtask

  task automatic packet_phase(int unsigned wh, int unsigned rh);
    wr_half = wh;
    rd_half = rh;
    p_start = 1'b1;
    fork
      begin
        int unsigned waited;
        waited = 0;
        repeat (2) @(posedge wr_clk);  // the writers have cleared wr_done
        while (!(p_done[0] && p_done[1])) begin
          @(posedge wr_clk);
          waited++;
          if (waited > Frames * 200 * 4) $fatal(1, "watchdog: packet phase %0d/%0d", wh, rh);
        end
      end
      begin
        repeat (12) begin
          p_stall = 1'b1;
          #(1200);
          p_stall = 1'b0;
          #(1500);
        end
      end
    join
    p_start = 1'b0;
    p_stall = 1'b0;
    #(20000);
    $display("packet phase write half-period %0d read half-period %0d done", wh, rh);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors      = 0;
    wr_half     = 3;
    rd_half     = 5;
    rst_n       = 1'b0;
    s_run       = 1'b0;
    s_clear     = 1'b0;
    s_full_rate = 1'b0;
    s_rd_hold   = 1'b0;
    s_target    = 0;
    p_start     = 1'b0;
    p_stall     = 1'b0;
    p_check     = 1'b0;
    #50;
    rst_n = 1'b1;
    #50;
    stream_phase(3, 7, 3000, 1'b0, 1'b0);  // write faster
    stream_phase(7, 3, 3000, 1'b0, 1'b0);  // write slower
    stream_phase(5, 4, 3000, 1'b0, 1'b0);  // close ratio
    stream_phase(3, 7, 3000, 1'b1, 1'b0);  // full rate, write faster
    stream_phase(5, 4, 1000, 1'b0, 1'b1);  // fill with the reader stalled, then drain
    // Packet mode: long read stalls force drops and cuts; then everything drains. Reader
    // slower than the writer, then faster.
    packet_phase(3, 4);
    packet_phase(3, 2);
    p_check = 1'b1;
    #1;
    for (int unsigned i = 0; i < NumStream; i++) errors += s_errors[i];
    for (int unsigned i = 0; i < NumPacket; i++) errors += p_errors[i];
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
