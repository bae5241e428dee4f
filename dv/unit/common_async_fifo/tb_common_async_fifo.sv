// tb_common_async_fifo: unit test of ebt_async_fifo, stream and packet mode.
// Function: stream mode with the write clock faster and then slower than the read clock
//           (unrelated ratios), random valid and ready; every word in order. Packet mode:
//           frames written without stalls while the reader stalls for long stretches; every
//           frame that comes out is whole and in order, every dropped frame is counted by
//           wr_drop_pulse and no beat of it appears, and a frame that found room arrives.
// Latency:  not checked.
// Handshakes: drives wr_valid/wr_data/wr_last and rd_ready; cycle watchdog per phase.
module tb_common_async_fifo;
  localparam int unsigned Width = 16;
  localparam int unsigned MaxBeats = 12;

  logic wr_clk;
  logic rd_clk;
  logic rst_n;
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

  // ------------------------------------------------------------------ stream-mode DUT
  logic             s_wr_valid;
  logic             s_wr_ready;
  logic [Width-1:0] s_wr_data;
  logic             s_rd_valid;
  logic             s_rd_ready;
  logic [Width-1:0] s_rd_data;
  logic             s_rd_last;
  logic             s_rd_abort;
  logic             s_drop;

  ebt_async_fifo #(
    .Width    (Width),
    .DepthLog2(3)
  ) u_stream (
    .wr_clk       (wr_clk),
    .wr_rst_n     (rst_n),
    .wr_valid     (s_wr_valid),
    .wr_ready     (s_wr_ready),
    .wr_data      (s_wr_data),
    .wr_last      (1'b0),
    .wr_drop_pulse(s_drop),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rst_n),
    .rd_valid     (s_rd_valid),
    .rd_ready     (s_rd_ready),
    .rd_data      (s_rd_data),
    .rd_last      (s_rd_last),
    .rd_abort     (s_rd_abort)
  );

  // ------------------------------------------------------------------ packet-mode DUT
  logic             p_wr_valid;
  logic             p_wr_ready;
  logic [Width-1:0] p_wr_data;
  logic             p_wr_last;
  logic             p_drop;
  logic             p_rd_valid;
  logic             p_rd_ready;
  logic [Width-1:0] p_rd_data;
  logic             p_rd_last;
  logic             p_rd_abort;

  ebt_async_fifo #(
    .Width        (Width),
    .DepthLog2    (5),
    .PacketMode   (1'b1),
    .MaxFrameBeats(MaxBeats)
  ) u_packet (
    .wr_clk       (wr_clk),
    .wr_rst_n     (rst_n),
    .wr_valid     (p_wr_valid),
    .wr_ready     (p_wr_ready),
    .wr_data      (p_wr_data),
    .wr_last      (p_wr_last),
    .wr_drop_pulse(p_drop),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rst_n),
    .rd_valid     (p_rd_valid),
    .rd_ready     (p_rd_ready),
    .rd_data      (p_rd_data),
    .rd_last      (p_rd_last),
    .rd_abort     (p_rd_abort)
  );

  // ------------------------------------------------------------------ stream traffic
  logic        [Width-1:0] s_ref      [$];
  int unsigned             s_sent;
  int unsigned             s_got;
  int unsigned             s_target;
  bit                      run_stream;

  always @(negedge wr_clk) begin
    if (rst_n && run_stream) begin
      if (!s_wr_valid || s_wr_taken) begin
        s_wr_valid = (s_sent < s_target) && (($urandom % 4) != 0);
        s_wr_data  = Width'($urandom);
      end
    end
  end
  // A word is replaced only after the edge that took it.
  bit s_wr_taken;
  always @(posedge wr_clk) begin
    s_wr_taken = s_wr_valid && s_wr_ready;
    if (s_wr_valid && s_wr_ready) begin
      s_ref.push_back(s_wr_data);
      s_sent++;
    end
  end
  always @(negedge rd_clk) begin
    s_rd_ready = run_stream && (($urandom % 3) != 0);
  end
  always @(posedge rd_clk) begin
    if (s_rd_valid && s_rd_ready) begin
      if (s_ref.size() == 0) begin
        $display("ERROR stream: word out of nothing");
        errors++;
      end else begin
        logic [Width-1:0] exp;
        exp = s_ref.pop_front();
        if (exp !== s_rd_data) begin
          $display("ERROR stream word %0d: got %h expected %h", s_got, s_rd_data, exp);
          errors++;
        end
      end
      s_got++;
    end
  end

  task automatic stream_phase(int unsigned wh, int unsigned rh, int unsigned words);
    wr_half    = wh;
    rd_half    = rh;
    s_sent     = 0;
    s_got      = 0;
    s_target   = words;
    run_stream = 1'b1;
    begin
      int unsigned waited;
      waited = 0;
      while (s_got < words) begin
        @(posedge rd_clk);
        waited++;
        if (waited > words * 20) begin
          $fatal(1, "watchdog: stream phase %0d/%0d", wh, rh);
        end
      end
    end
    run_stream = 1'b0;
    $display("stream phase write half-period %0d read half-period %0d: %0d words", wh, rh, s_got);
  endtask

  // ------------------------------------------------------------------ packet traffic
  typedef logic [Width-1:0] frame_t[$];
  frame_t                  p_frames_in  [$];  // frames written, in order, with a drop mark
  bit                      p_dropped    [$];
  int unsigned             p_drop_count;
  int unsigned             p_frames_out;
  logic        [Width-1:0] p_cur        [$];
  bit                      rd_stall;

  always @(posedge wr_clk) begin
    if (p_drop) begin
      p_drop_count++;
    end
  end
  always @(negedge rd_clk) begin
    p_rd_ready = !rd_stall && (($urandom % 5) != 0);
  end
  always @(posedge rd_clk) begin
    if (p_rd_valid && p_rd_ready) begin
      p_cur.push_back(p_rd_data);
      if (p_rd_last) begin
        // The next frame written that was not dropped must equal this one.
        while ((p_dropped.size() != 0) && p_dropped[0]) begin
          void'(p_dropped.pop_front());
          void'(p_frames_in.pop_front());
        end
        if (p_frames_in.size() == 0) begin
          $display("ERROR packet: frame out of nothing");
          errors++;
        end else begin
          frame_t exp;
          exp = p_frames_in.pop_front();
          void'(p_dropped.pop_front());
          if (exp.size() != p_cur.size()) begin
            $display("ERROR packet frame %0d: %0d beats, expected %0d", p_frames_out, p_cur.size(),
                     exp.size());
            errors++;
          end else begin
            for (int i = 0; i < exp.size(); i++) begin
              if (exp[i] !== p_cur[i]) begin
                $display("ERROR packet frame %0d beat %0d", p_frames_out, i);
                errors++;
              end
            end
          end
          if (p_rd_abort) begin
            $display("ERROR packet frame %0d cut although it fitted", p_frames_out);
            errors++;
          end
        end
        p_cur.delete();
        p_frames_out++;
      end
    end
  end

  // Writes frames back to back; the drop decision is observed through wr_drop_pulse in the
  // cycle of the first beat.
  task automatic write_frames(int unsigned count);
    for (int f = 0; f < count; f++) begin
      frame_t fr;
      int unsigned beats;
      bit dropped;
      beats   = 1 + ($urandom % MaxBeats);
      dropped = 1'b0;
      for (int b = 0; b < beats; b++) begin
        @(negedge wr_clk);
        p_wr_valid = 1'b1;
        p_wr_data  = Width'($urandom);
        p_wr_last  = (b == beats - 1);
        fr.push_back(p_wr_data);
        @(posedge wr_clk);
        #0;
        if (b == 0) begin
          dropped = p_drop;
        end
      end
      p_frames_in.push_back(fr);
      p_dropped.push_back(dropped);
      @(negedge wr_clk);
      p_wr_valid = ($urandom % 2) == 0 ? 1'b0 : 1'b0;
    end
    p_wr_valid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors       = 0;
    wr_half      = 3;
    rd_half      = 5;
    rst_n        = 1'b0;
    run_stream   = 1'b0;
    s_wr_valid   = 1'b0;
    s_wr_data    = '0;
    p_wr_valid   = 1'b0;
    p_wr_data    = '0;
    p_wr_last    = 1'b0;
    rd_stall     = 1'b0;
    p_drop_count = 0;
    p_frames_out = 0;
    #50;
    rst_n = 1'b1;
    #50;
    stream_phase(3, 7, 3000);  // write faster
    stream_phase(7, 3, 3000);  // write slower
    stream_phase(5, 4, 3000);  // close ratio
    // Packet mode: a long read stall forces drops; then everything drains.
    wr_half = 3;
    rd_half = 4;
    fork
      write_frames(300);
      begin
        repeat (6) begin
          rd_stall = 1'b1;
          #(600);
          rd_stall = 1'b0;
          #(900);
        end
      end
    join
    rd_stall = 1'b0;
    #(5000);
    begin
      int unsigned exp_drops;
      int unsigned exp_out;
      exp_drops = 0;
      exp_out   = 0;
      foreach (p_dropped[i]) begin
        exp_out += p_dropped[i] ? 0 : 1;
      end
      $display("packet phase: %0d frames out, %0d dropped", p_frames_out, p_drop_count);
      if (p_drop_count == 0) begin
        $display("ERROR packet: the stall produced no drop; the test does not exercise drops");
        errors++;
      end
      if (p_frames_out + p_drop_count != 300) begin
        $display("ERROR packet: %0d out + %0d dropped != 300 written", p_frames_out, p_drop_count);
        errors++;
      end
      if (exp_out != 0) begin
        $display("ERROR packet: %0d frames that found room never came out", exp_out);
        errors++;
      end
    end
    if (s_ref.size() != 0) begin
      $display("ERROR stream: %0d words left", s_ref.size());
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
