// tb_afifo_stream: one stream-mode ebt_async_fifo with its traffic and scoreboard.
// Function: while run is high, writes random words (target words per phase) with random
//           valid and reads with random ready; every word must come out once, in order.
//           full_rate: valid and ready always high; after the first word the reader must
//           find a word every read cycle (bubbles counts read cycles without one).
//           rd_hold: the reader stalls; then the FIFO must take exactly 2^DepthLog2 words.
//           clear resets the phase counters.
// Latency:  not checked.
// Handshakes: drives wr_valid/wr_data at the write clock's falling edge and rd_ready at the
//           read clock's falling edge; samples at the rising edges.
module tb_afifo_stream #(
  parameter int unsigned Width     = 16,
  parameter int unsigned DepthLog2 = 3
) (
  input  logic        wr_clk,
  input  logic        rd_clk,
  input  logic        rst_n,
  input  logic        run,
  input  logic        clear,
  input  logic        full_rate,
  input  logic        rd_hold,
  input  int unsigned target,
  output int unsigned sent,
  output int unsigned got,
  output int unsigned bubbles,
  output int unsigned errors
);

  logic             wr_valid;
  logic             wr_ready;
  logic [Width-1:0] wr_data;
  logic             rd_valid;
  logic             rd_ready;
  logic [Width-1:0] rd_data;
  logic             rd_last;
  logic             rd_abort;
  logic             wr_drop;
  bit               wr_taken;
  logic [Width-1:0] ref_q    [$];

  ebt_async_fifo #(
    .Width    (Width),
    .DepthLog2(DepthLog2)
  ) u_dut (
    .wr_clk       (wr_clk),
    .wr_rst_n     (rst_n),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_data      (wr_data),
    .wr_last      (1'b0),
    .wr_drop_pulse(wr_drop),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rst_n),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_data      (rd_data),
    .rd_last      (rd_last),
    .rd_abort     (rd_abort)
  );

  function automatic logic [Width-1:0] rand_word();
    logic [Width-1:0] w;
    for (int unsigned i = 0; i < Width; i++) begin
      w[i] = 1'($urandom());
    end
    return w;
  endfunction

  initial begin
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    wr_taken = 1'b0;
    sent     = 0;
    got      = 0;
    bubbles  = 0;
    errors   = 0;
  end

  always @(posedge clear) begin
    sent    = 0;
    got     = 0;
    bubbles = 0;
  end

  // A word is replaced only after the edge that took it.
  always @(negedge wr_clk) begin
    if (rst_n && run) begin
      if (!wr_valid || wr_taken) begin
        wr_valid = (sent < target) && (full_rate || (($urandom % 4) != 0));
        wr_data  = rand_word();
      end
    end else begin
      wr_valid = 1'b0;
    end
  end

  always @(posedge wr_clk) begin
    wr_taken = wr_valid && wr_ready;
    if (wr_valid && wr_ready) begin
      ref_q.push_back(wr_data);
      sent++;
    end
    if (wr_drop) begin
      $display("ERROR stream %0dx%0d: drop pulse in stream mode", Width, 1 << DepthLog2);
      errors++;
    end
  end

  always @(negedge rd_clk) begin
    rd_ready = run && !rd_hold && (full_rate || (($urandom % 3) != 0));
  end

  always @(posedge rd_clk) begin
    if (run && full_rate && (got > 0) && (got < target) && !rd_valid) begin
      bubbles++;
    end
    if (rd_valid && rd_ready) begin
      if (ref_q.size() == 0) begin
        $display("ERROR stream %0dx%0d: word out of nothing", Width, 1 << DepthLog2);
        errors++;
      end else begin
        logic [Width-1:0] exp;
        exp = ref_q.pop_front();
        if (exp !== rd_data) begin
          $display("ERROR stream %0dx%0d word %0d: got %h expected %h", Width, 1 << DepthLog2, got,
                   rd_data, exp);
          errors++;
        end
        if (rd_last || rd_abort) begin
          $display("ERROR stream %0dx%0d word %0d: last or abort set", Width, 1 << DepthLog2, got);
          errors++;
        end
      end
      got++;
    end
  end

endmodule
