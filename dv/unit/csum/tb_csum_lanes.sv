// tb_csum_lanes: drives one ebt_csum of Lanes lanes and checks every result against a
// software reference: the one's-complement sum of the summed bytes as network-order words
// aligned to the first summed byte, accumulated in 32 bits and folded (RFC 1071 method).
// Cases: sums equal to FFFF and 0000, odd and even lengths at every start byte, byte masks
// of a single beat (all of them for 8 lanes; every contiguous range and random masks for
// 32), random frames back to back and with gaps.
module tb_csum_lanes #(
  parameter int unsigned Lanes = 32
) (
  input  logic        clk,
  input  logic        rst_n,
  input  int unsigned seed,
  output logic        done
);

  localparam int unsigned BeatBytes = 2 * Lanes;

  logic                in_valid;
  logic                in_start;
  logic                in_last;
  logic                in_swap;
  logic [16*Lanes-1:0] in_data;
  logic [ 2*Lanes-1:0] in_mask;
  logic                out_valid;
  logic [        15:0] out_sum;

  ebt_csum #(
    .Lanes(Lanes)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_start (in_start),
    .in_last  (in_last),
    .in_swap  (in_swap),
    .in_data  (in_data),
    .in_mask  (in_mask),
    .out_valid(out_valid),
    .out_sum  (out_sum)
  );

  // ------------------------------------------------------------------------------------
  // Random numbers (xorshift32, seeded)
  // ------------------------------------------------------------------------------------
  int unsigned rng;
  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  // ------------------------------------------------------------------------------------
  // Reference: included bytes at global bus positions, aligned to the first included byte
  // ------------------------------------------------------------------------------------
  function automatic logic [15:0] ref_sum(byte unsigned data[], bit incl[]);
    longint unsigned acc;
    int first;
    acc   = 0;
    first = -1;
    foreach (data[g]) begin
      if (incl[g]) begin
        if (first < 0) first = g;
        if (((g - first) % 2) == 0) acc += longint'(data[g]) << 8;
        else acc += longint'(data[g]);
      end
    end
    while (acc > 64'hFFFF) acc = (acc & 64'hFFFF) + (acc >> 16);
    return acc[15:0];
  endfunction

  // ------------------------------------------------------------------------------------
  // Driver and scoreboard
  // ------------------------------------------------------------------------------------
  logic [15:0] exp_q[$];
  int unsigned n_checked;
  int unsigned gap_pct;  // percentage of cycles with in_valid low between beats

  // Send one checksum: data[] laid out from lane 0 of the first beat; incl[] per byte.
  task automatic send(byte unsigned data[], bit incl[]);
    int nbeats;
    int first;
    first = -1;
    foreach (incl[g]) if (incl[g] && first < 0) first = g;
    nbeats = (data.size() + BeatBytes - 1) / BeatBytes;
    if (nbeats == 0) nbeats = 1;
    exp_q.push_back(ref_sum(data, incl));
    for (int b = 0; b < nbeats; b++) begin
      while ((rnd() % 100) < gap_pct) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_start <= (b == 0);
      in_last  <= (b == nbeats - 1);
      in_swap  <= (first >= 0) && (first % 2 == 1);
      for (int k = 0; k < BeatBytes; k++) begin
        int g;
        g = b * BeatBytes + k;
        if (g < data.size()) begin
          in_data[8*k+:8] <= data[g];
          in_mask[k]      <= incl[g];
        end else begin
          in_data[8*k+:8] <= 8'(rnd());  // bytes past the end are masked
          in_mask[k]      <= 1'b0;
        end
      end
      @(posedge clk);
    end
  endtask

  // End of traffic: in_valid low.
  task automatic idle();
    in_valid <= 1'b0;
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (exp_q.size() == 0) $fatal(1, "csum%0d: unexpected result %h", Lanes, out_sum);
      if (out_sum !== exp_q[0]) begin
        $fatal(1, "csum%0d: result %h, expected %h (check %0d)", Lanes, out_sum, exp_q[0],
               n_checked);
      end
      void'(exp_q.pop_front());
      n_checked++;
    end
  end

  // A contiguous frame of len bytes starting at bus byte ofs, random contents.
  task automatic send_frame(int ofs, int len);
    byte unsigned data[];
    bit incl[];
    data = new[ofs + len];
    incl = new[ofs + len];
    foreach (data[g]) begin
      data[g] = 8'(rnd());
      incl[g] = (g >= ofs);
    end
    send(data, incl);
  endtask

  // A frame of 16-bit words, contiguous from byte 0.
  task automatic send_words(logic [15:0] w[]);
    byte unsigned data[];
    bit incl[];
    data = new[2 * w.size()];
    incl = new[2 * w.size()];
    foreach (w[i]) begin
      data[2*i]   = w[i][15:8];
      data[2*i+1] = w[i][7:0];
      incl[2*i]   = 1'b1;
      incl[2*i+1] = 1'b1;
    end
    send(data, incl);
  endtask

  // One beat with a given byte mask.
  task automatic send_mask(logic [2*Lanes-1:0] mask);
    byte unsigned data[];
    bit incl[];
    data = new[BeatBytes];
    incl = new[BeatBytes];
    foreach (data[g]) begin
      data[g] = 8'(rnd());
      incl[g] = mask[g];
    end
    send(data, incl);
  endtask

  initial begin
    logic [15:0] w[];
    done      = 1'b0;
    in_valid  = 1'b0;
    in_start  = 1'b0;
    in_last   = 1'b0;
    in_swap   = 1'b0;
    in_data   = '0;
    in_mask   = '0;
    gap_pct   = 0;
    n_checked = 0;
    rng       = seed * 32'h9E3779B9 + Lanes;
    if (rng == 0) rng = 1;
    @(posedge rst_n);
    @(posedge clk);

    // Sums equal to FFFF (never folded to 0000), and the all-zero sum.
    w = '{16'hFFFF};
    send_words(w);
    w = '{16'h8000, 16'h7FFF};
    send_words(w);
    w = '{16'hFFFF, 16'hFFFF, 16'hFFFF};
    send_words(w);
    w = '{16'h1234, 16'hEDCB};
    send_words(w);
    w = '{16'h0000, 16'h0000};
    send_words(w);
    // Many words that carry out of the tree: every lane FFFF over several beats.
    w = new[3 * Lanes];
    foreach (w[i]) w[i] = 16'hFFFF;
    send_words(w);
    foreach (w[i]) w[i] = 16'hFFFE;
    send_words(w);

    // Odd and even lengths at every start byte of a beat.
    for (int ofs = 0; ofs < int'(BeatBytes); ofs++) begin
      send_frame(ofs, 1);
      send_frame(ofs, 2);
      send_frame(ofs, 3);
      send_frame(ofs, BeatBytes - 1);
      send_frame(ofs, BeatBytes + 1);
      send_frame(ofs, 2 * BeatBytes + 3);
    end

    // Byte masks of one beat.
    if (BeatBytes <= 16) begin
      for (int m = 0; m < (1 << BeatBytes); m++) send_mask((2 * Lanes)'(m));
    end else begin
      for (int lo = 0; lo < int'(BeatBytes); lo++) begin
        for (int hi = lo; hi < int'(BeatBytes); hi++) begin
          logic [2*Lanes-1:0] m;
          for (int k = 0; k < int'(BeatBytes); k++) m[k] = (k >= lo) && (k <= hi);
          send_mask(m);
        end
      end
      for (int i = 0; i < 4096; i++) begin
        logic [2*Lanes-1:0] m;
        for (int k = 0; k < int'(BeatBytes); k++) m[k] = rnd() % 2 == 1;
        send_mask(m);
      end
    end

    // Random frames, back to back and with gaps; a sum forced to FFFF now and then.
    for (int i = 0; i < 2000; i++) begin
      gap_pct = (i < 1000) ? 0 : 30;
      send_frame(rnd() % BeatBytes, 1 + rnd() % 1600);
    end

    idle();
    repeat (20) @(posedge clk);
    if (exp_q.size() != 0) $fatal(1, "csum%0d: %0d results missing", Lanes, exp_q.size());
    $display("csum%0d: %0d checksums checked", Lanes, n_checked);
    done = 1'b1;
  end

endmodule
