// ebt_csum: pipelined 16-bit one's-complement checksum over beats of Lanes 16-bit lanes.
// Function: byte b of in_data is bits [8b+7:8b]; lane i pairs bytes 2i (high) and 2i+1
//           (low) into one network-order word; in_mask clears any byte. The words of a beat
//           are summed by a binary adder tree with widened two's-complement adds (no carry is
//           lost), folded with end-around carry, and accumulated over the beats of a frame
//           (in_start clears, in_last ends) by a one's-complement adder with end-around carry.
//           Byte parity: lanes pair even with odd bus bytes; if the first byte summed sits at
//           an odd bus byte, set in_swap with in_start: the sum is then byte-swapped at the
//           output, which equals summing the words aligned to the checksum start.
//           out_sum is the folded sum (not complemented); all-zero input gives 0000.
// Latency:  out_valid ebt_csum_pkg::csum_latency(Lanes) cycles after the cycle that presents
//           the last beat: 6 for 32 lanes, 5 for 8 lanes. One beat per cycle, any gap.
// Stages:   s0 input register; tree stages of two adder levels each; fold; accumulator.
// Handshakes: in_valid (no ready); out_valid is a one-cycle pulse (no ready).
module ebt_csum #(
  parameter int unsigned Lanes = 32
) (
  input  logic                clk,
  input  logic                rst_n,
  // beats
  input  logic                in_valid,
  input  logic                in_start,   // first beat of a checksum
  input  logic                in_last,    // last beat of a checksum
  input  logic                in_swap,    // with in_start: first byte is on an odd bus byte
  input  logic [16*Lanes-1:0] in_data,
  input  logic [ 2*Lanes-1:0] in_mask,    // byte b is summed when in_mask[b]
  // result
  output logic                out_valid,
  output logic [        15:0] out_sum
);

  import ebt_csum_pkg::*;

  localparam int unsigned Levels = unsigned'($clog2(Lanes));
  localparam int unsigned SumW = 16 + Levels;

  if ((Lanes < 2) || ((1 << Levels) != Lanes)) begin : g_bad_lanes
    $error("ebt_csum: Lanes must be a power of two, at least 2");
  end

  // A level is registered after its adds when it is even or the last one; level 0 is the
  // input register.
  function automatic bit level_reg(int unsigned lvl);
    return (lvl == 0) || (lvl % 2 == 0) || (lvl == Levels);
  endfunction

  // Level 0 (input register) and control travelling with each level:
  // {valid, start, last, swap}.
  logic [SumW-1:0] word_s0[Lanes];
  logic [     3:0] ctl_s0;

  // ------------------------------------------------------------------------------------
  // s0: mask and pair the bytes of the beat
  // ------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s0 <= '0;
    end else begin
      ctl_s0 <= {in_valid, in_start, in_last, in_swap};
    end
  end

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    logic [7:0] byte_hi;
    logic [7:0] byte_lo;
    assign byte_hi = in_mask[2*i] ? in_data[16*i+:8] : 8'h00;
    assign byte_lo = in_mask[2*i+1] ? in_data[16*i+8+:8] : 8'h00;
    always_ff @(posedge clk) begin
      if (in_valid) begin
        word_s0[i] <= {{(SumW - 16) {1'b0}}, byte_hi, byte_lo};
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Adder tree: level l has Lanes >> l nodes; each level reads the previous one's node_out
  // ------------------------------------------------------------------------------------
  for (genvar l = 1; l <= Levels; l++) begin : g_level
    logic [SumW-1:0] node_in [Lanes >> (l - 1)];
    logic [     3:0] ctl_in;
    logic [SumW-1:0] node_out[      Lanes >> l];
    logic [     3:0] ctl_out;
    if (l == 1) begin : g_first
      assign node_in = word_s0;
      assign ctl_in  = ctl_s0;
    end else begin : g_next
      assign node_in = g_level[l-1].node_out;
      assign ctl_in  = g_level[l-1].ctl_out;
    end
    if (level_reg(l)) begin : g_reg
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctl_out <= '0;
        end else begin
          ctl_out <= ctl_in;
        end
      end
      for (genvar i = 0; i < (Lanes >> l); i++) begin : g_node
        always_ff @(posedge clk) begin
          if (ctl_in[3]) begin
            node_out[i] <= node_in[2*i] + node_in[2*i+1];
          end
        end
      end
    end else begin : g_comb
      assign ctl_out = ctl_in;
      for (genvar i = 0; i < (Lanes >> l); i++) begin : g_node
        assign node_out[i] = node_in[2*i] + node_in[2*i+1];
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Fold: tree sum to 16 bits with end-around carry
  // ------------------------------------------------------------------------------------
  logic [SumW-1:0] tree_sum;
  logic [    16:0] fold_part;
  logic [    15:0] fold_d;
  logic [    15:0] fold_q;
  logic [     3:0] fold_ctl_q;

  assign tree_sum  = g_level[Levels].node_out[0];
  // The upper part is below 2^Levels, so the 17-bit part needs one more end-around carry.
  assign fold_part = {1'b0, tree_sum[15:0]} + 17'(tree_sum[SumW-1:16]);
  assign fold_d    = fold_part[15:0] + {15'd0, fold_part[16]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_ctl_q <= '0;
    end else begin
      fold_ctl_q <= g_level[Levels].ctl_out;
    end
  end

  always_ff @(posedge clk) begin
    if (g_level[Levels].ctl_out[3]) begin
      fold_q <= fold_d;
    end
  end

  // ------------------------------------------------------------------------------------
  // Accumulator over the beats of a frame
  // ------------------------------------------------------------------------------------
  logic        acc_en;
  logic [15:0] acc_d;
  logic [15:0] acc_q;
  logic        acc_swap_q;

  assign acc_en = fold_ctl_q[3];
  assign acc_d  = fold_ctl_q[2] ? fold_q : ones_add16(acc_q, fold_q);

  always_ff @(posedge clk) begin
    if (acc_en) begin
      acc_q <= acc_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      acc_swap_q <= 1'b0;
    end else begin
      out_valid <= acc_en && fold_ctl_q[1];
      if (acc_en && fold_ctl_q[2]) begin
        acc_swap_q <= fold_ctl_q[0];
      end
    end
  end

  assign out_sum = acc_swap_q ? byte_swap16(acc_q) : acc_q;

endmodule
