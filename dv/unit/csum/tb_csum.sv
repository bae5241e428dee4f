// tb_csum: unit test of the checksum unit: ebt_ones_add16, ebt_csum (32 and 8 lanes) and
// ebt_csum_incr, each against an independent software reference.
// The incremental update is checked with the worked example of the FPGA TCP/IP checksum
// paper (section on checksum incremental update: HC 1200, field 4006 -> 3006, HC' 2200) and
// against a full recomputation of random headers.
module tb_csum;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  logic        done32;
  logic        done8;
  logic        done_incr;
  longint      cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Watchdog.
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 2_000_000) $fatal(1, "tb_csum: watchdog");
  end
  initial cycles = 0;

  tb_csum_lanes #(
    .Lanes(32)
  ) u_lanes32 (
    .clk  (clk),
    .rst_n(rst_n),
    .seed (seed),
    .done (done32)
  );

  tb_csum_lanes #(
    .Lanes(8)
  ) u_lanes8 (
    .clk  (clk),
    .rst_n(rst_n),
    .seed (seed),
    .done (done8)
  );

  // ------------------------------------------------------------------------------------
  // ebt_ones_add16: corners and random operands against a + b modulo FFFF
  // ------------------------------------------------------------------------------------
  logic [15:0] add_a;
  logic [15:0] add_b;
  logic [15:0] add_sum;

  ebt_ones_add16 u_add (
    .ones_a  (add_a),
    .ones_b  (add_b),
    .ones_sum(add_sum)
  );

  function automatic logic [15:0] ref_add(logic [15:0] a, logic [15:0] b);
    int unsigned s;
    s = int'(a) + int'(b);
    if (s > 32'hFFFF) s = s - 32'hFFFF;
    return s[15:0];
  endfunction

  // ------------------------------------------------------------------------------------
  // ebt_csum_incr
  // ------------------------------------------------------------------------------------
  logic        incr_in_valid;
  logic [15:0] incr_hc;
  logic [15:0] incr_m_old;
  logic [15:0] incr_m_new;
  logic        incr_out_valid;
  logic [15:0] incr_out_hc;

  ebt_csum_incr u_incr (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (incr_in_valid),
    .in_hc    (incr_hc),
    .in_m_old (incr_m_old),
    .in_m_new (incr_m_new),
    .out_valid(incr_out_valid),
    .out_hc   (incr_out_hc)
  );

  // Full checksum of 10 header words (complement of the folded sum).
  function automatic logic [15:0] ref_hdr_csum(logic [15:0] w[10]);
    int unsigned acc;
    acc = 0;
    foreach (w[i]) acc += 32'(w[i]);
    while (acc > 32'hFFFF) acc = (acc & 32'hFFFF) + (acc >> 16);
    return ~acc[15:0];
  endfunction

  task automatic incr_check(logic [15:0] hc, logic [15:0] m_old, logic [15:0] m_new,
                            logic [15:0] expected);
    @(posedge clk);
    incr_in_valid <= 1'b1;
    incr_hc       <= hc;
    incr_m_old    <= m_old;
    incr_m_new    <= m_new;
    @(posedge clk);
    incr_in_valid <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (!incr_out_valid) $fatal(1, "csum_incr: no result two cycles after the request");
    if (incr_out_hc !== expected) begin
      $fatal(1, "csum_incr: %h with %h -> %h gave %h, expected %h", hc, m_old, m_new, incr_out_hc,
             expected);
    end
  endtask

  int unsigned rng;
  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  initial begin
    logic [15:0] hdr    [10];
    logic [15:0] hdr_new[10];
    logic [15:0] hc;
    logic [15:0] m_new;
    int          idx;
    done_incr     = 1'b0;
    incr_in_valid = 1'b0;
    add_a         = '0;
    add_b         = '0;
    @(posedge rst_n);
    rng = seed * 32'h85EBCA6B + 7;
    if (rng == 0) rng = 1;

    // ones_add16.
    for (int i = 0; i < 20000; i++) begin
      case (i)
        0: begin
          add_a = 16'hFFFF;
          add_b = 16'h0001;
        end
        1: begin
          add_a = 16'hFFFF;
          add_b = 16'hFFFF;
        end
        2: begin
          add_a = 16'h0000;
          add_b = 16'h0000;
        end
        3: begin
          add_a = 16'h8000;
          add_b = 16'h8000;
        end
        default: begin
          add_a = 16'(rnd());
          add_b = 16'(rnd());
        end
      endcase
      #0;
      #1;
      if (add_sum !== ref_add(add_a, add_b)) begin
        $fatal(1, "ones_add16: %h + %h = %h, expected %h", add_a, add_b, add_sum, ref_add(add_a,
                                                                                          add_b));
      end
    end
    if (ref_add(16'hFFFF, 16'h0001) != 16'h0001) $fatal(1, "reference add broken");

    // Worked example, directed: 1200 with 4006 -> 3006 gives 2200.
    incr_check(16'h1200, 16'h4006, 16'h3006, 16'h2200);
    // Carries that wrap around, worked by hand: ~0001 + ~0000 = FFFE + FFFF = 1:FFFD -> FFFE,
    // + FFFE = 1:FFFC -> FFFD, complement 0002; ~0000 + ~0001 = FFFF + FFFE -> FFFE,
    // + FFFF -> FFFE, complement 0001; ~FFFE + ~8000 = 0001 + 7FFF = 8000, + 8001 = 1:0001
    // -> 0002, complement FFFD.
    incr_check(16'h0001, 16'h0000, 16'hFFFE, 16'h0002);
    incr_check(16'h0000, 16'h0001, 16'hFFFF, 16'h0001);
    incr_check(16'hFFFE, 16'h8000, 16'h8001, 16'hFFFD);

    // Random headers: incremental update equals the recomputed checksum.
    for (int i = 0; i < 5000; i++) begin
      foreach (hdr[k]) hdr[k] = 16'(rnd());
      hdr[0] = 16'h4500;  // version/IHL word keeps the sum away from the zero residue
      hdr[5] = 16'h0000;  // checksum field
      hc     = ref_hdr_csum(hdr);
      idx    = 1 + rnd() % 9;
      if (idx == 5) idx = 4;
      m_new = 16'(rnd());
      if (i % 10 == 0) m_new = hdr[idx] - 16'h0100;  // a TTL-like decrement
      hdr_new      = hdr;
      hdr_new[idx] = m_new;
      incr_check(hc, hdr[idx], m_new, ref_hdr_csum(hdr_new));
    end
    // Two words changed at once, as for a segment's total length and identification: the
    // update with the one's-complement sums of the old and of the new words.
    for (int i = 0; i < 2000; i++) begin
      logic [15:0] m_old2;
      logic [15:0] m_new2;
      foreach (hdr[k]) hdr[k] = 16'(rnd());
      hdr[0]     = 16'h4500;
      hdr[5]     = 16'h0000;
      hc         = ref_hdr_csum(hdr);
      hdr_new    = hdr;
      hdr_new[1] = 16'(rnd());
      hdr_new[2] = hdr[2] + 16'(rnd() % 64);
      m_old2     = ~ref_hdr_csum('{hdr[1], hdr[2], 0, 0, 0, 0, 0, 0, 0, 0});
      m_new2     = ~ref_hdr_csum('{hdr_new[1], hdr_new[2], 0, 0, 0, 0, 0, 0, 0, 0});
      incr_check(hc, m_old2, m_new2, ref_hdr_csum(hdr_new));
    end
    done_incr = 1'b1;
  end

  initial begin
    wait (done32 && done8 && done_incr);
    $display("TEST PASSED");
    $finish;
  end

endmodule
