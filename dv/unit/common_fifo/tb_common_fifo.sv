// tb_common_fifo: unit test of ebt_fifo (flops, RAM with two- and one-entry output stages)
//                 and ebt_reg_slice.
// Function: random valid and ready on both sides of each cell; a queue per cell is the
//           reference; every output word is compared in order, all inputs must come out,
//           and full throughput is measured with both sides always ready.
// Latency:  not checked (first word fall-through is checked by the throughput phase).
// Handshakes: drives in_valid/in_data, out_ready; a cycle watchdog ends a hung run.
module tb_common_fifo;
  localparam int unsigned Width = 16;
  localparam int unsigned NumWords = 4000;
  localparam int unsigned NumDut = 4;

  logic clk;
  logic rst_n;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic             in_valid    [NumDut];
  logic             in_ready    [NumDut];
  logic [Width-1:0] in_data     [NumDut];
  logic             out_valid   [NumDut];
  logic             out_ready   [NumDut];
  logic [Width-1:0] out_data    [NumDut];
  logic [      3:0] cnt_flop;
  logic [      3:0] cnt_ram;
  logic [      3:0] cnt_ram_ob1;

  ebt_fifo #(
    .Width   (Width),
    .Depth   (9),
    .RamBased(1'b0)
  ) u_fifo_flop (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid[0]),
    .in_ready  (in_ready[0]),
    .in_data   (in_data[0]),
    .out_valid (out_valid[0]),
    .out_ready (out_ready[0]),
    .out_data  (out_data[0]),
    .fifo_count(cnt_flop)
  );

  ebt_fifo #(
    .Width   (Width),
    .Depth   (8),
    .RamBased(1'b1)
  ) u_fifo_ram (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid[1]),
    .in_ready  (in_ready[1]),
    .in_data   (in_data[1]),
    .out_valid (out_valid[1]),
    .out_ready (out_ready[1]),
    .out_data  (out_data[1]),
    .fifo_count(cnt_ram)
  );

  ebt_fifo #(
    .Width   (Width),
    .Depth   (8),
    .RamBased(1'b1),
    .OutDepth(1)
  ) u_fifo_ram_ob1 (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid[3]),
    .in_ready  (in_ready[3]),
    .in_data   (in_data[3]),
    .out_valid (out_valid[3]),
    .out_ready (out_ready[3]),
    .out_data  (out_data[3]),
    .fifo_count(cnt_ram_ob1)
  );

  ebt_reg_slice #(
    .Width(Width)
  ) u_slice (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid[2]),
    .in_ready (in_ready[2]),
    .in_data  (in_data[2]),
    .out_valid(out_valid[2]),
    .out_ready(out_ready[2]),
    .out_data (out_data[2])
  );

  logic [Width-1:0] ref_q[NumDut][$];
  int unsigned sent[NumDut];
  int unsigned got[NumDut];
  int unsigned in_pct;
  int unsigned out_pct;
  int unsigned errors;
  int unsigned cycles;

  // Drive and check on opposite edges so that the DUT samples stable inputs.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NumDut; d++) begin
        if (!in_valid[d] || in_taken[d]) begin
          // the previous word (if any) was taken at the last posedge
          in_valid[d] = (sent[d] < NumWords) && (($urandom % 100) < in_pct);
          in_data[d]  = Width'($urandom);
        end
        out_ready[d] = (($urandom % 100) < out_pct);
      end
    end
  end

  bit in_taken[NumDut];

  always @(posedge clk) begin
    if (rst_n) begin
      cycles <= cycles + 1;
      for (int d = 0; d < NumDut; d++) begin
        in_taken[d] = in_valid[d] && in_ready[d];
        if (in_valid[d] && in_ready[d]) begin
          ref_q[d].push_back(in_data[d]);
          sent[d] = sent[d] + 1;
        end
        if (out_valid[d] && out_ready[d]) begin
          if (ref_q[d].size() == 0) begin
            $display("ERROR dut %0d: output with nothing sent", d);
            errors++;
          end else begin
            logic [Width-1:0] exp;
            exp = ref_q[d].pop_front();
            if (exp !== out_data[d]) begin
              $display("ERROR dut %0d word %0d: got %h expected %h", d, got[d], out_data[d], exp);
              errors++;
            end
          end
          got[d] = got[d] + 1;
        end
      end
    end
  end

  task automatic run_phase(int unsigned ip, int unsigned op);
    in_pct  = ip;
    out_pct = op;
    for (int d = 0; d < NumDut; d++) begin
      sent[d] = 0;
      got[d]  = 0;
    end
    while ((got[0] < NumWords) || (got[1] < NumWords) || (got[2] < NumWords) ||
           (got[3] < NumWords)) begin
      @(posedge clk);
      if (cycles > 400000) begin
        $fatal(1, "watchdog: phase %0d/%0d did not finish", ip, op);
      end
    end
    $display("phase %0d/%0d done at cycle %0d: got %0d %0d %0d %0d", ip, op, cycles, got[0],
             got[1], got[2], got[3]);
    // Drain: stop sending, let everything come out.
    in_pct = 0;
    repeat (20) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n  = 1'b0;
    errors = 0;
    cycles = 0;
    for (int d = 0; d < NumDut; d++) begin
      in_valid[d]  = 1'b0;
      in_data[d]   = '0;
      out_ready[d] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    run_phase(50, 50);
    run_phase(90, 30);
    run_phase(30, 90);
    // Throughput: both sides always ready, count cycles for NumWords words.
    begin
      int unsigned start;
      start = cycles;
      run_phase(100, 100);
      if (cycles - start > NumWords + 40) begin
        $display("ERROR throughput: %0d words took %0d cycles", NumWords, cycles - start);
        errors++;
      end
    end
    for (int d = 0; d < NumDut; d++) begin
      if (ref_q[d].size() != 0) begin
        $display("ERROR dut %0d: %0d words never came out", d, ref_q[d].size());
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
