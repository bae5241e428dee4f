// ebt_stats_cnt: event counter in flops whose carries are registered between segments.
// Function: counts inc pulses, wrapping at 2^Width. The count is SegW-bit segments; each
//           segment keeps a flag "all ones", set one cycle ahead from a compare of the segment
//           with all ones less one. A segment steps on inc when the flags of every segment
//           below it are set, so no carry crosses a segment boundary in one cycle: the longest
//           path is a SegW-bit increment or the AND of the lower flags into the segment's
//           enables. count is always the exact number of pulses counted.
// Latency:  an inc pulse is in count in the next cycle.
// Handshakes: none; one inc per cycle at most.
module ebt_stats_cnt #(
  parameter  int unsigned Width  = 64,
  parameter  int unsigned SegW   = 16,
  localparam int unsigned NumSeg = Width / SegW
) (
  input  logic             clk,
  input  logic             rst_n,
  // one event
  input  logic             inc,
  // the count
  output logic [Width-1:0] count
);

  if ((SegW < 2) || (NumSeg < 1) || (NumSeg * SegW != Width)) begin : g_bad_width
    $error("ebt_stats_cnt: Width must be a multiple of SegW, SegW at least 2");
  end

  logic [SegW-1:0] seg     [NumSeg];
  logic            seg_ones[NumSeg];  // segment is all ones
  logic            seg_step[NumSeg];  // segment steps this cycle

  always_comb begin
    for (int s = 0; s < NumSeg; s++) begin
      seg_step[s] = inc;
      for (int b = 0; b < s; b++) begin
        seg_step[s] = seg_step[s] && seg_ones[b];
      end
    end
  end

  for (genvar s = 0; s < NumSeg; s++) begin : g_seg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seg[s]      <= '0;
        seg_ones[s] <= 1'b0;
      end else if (seg_step[s]) begin
        seg[s]      <= seg[s] + 1'b1;
        seg_ones[s] <= (seg[s] == {{(SegW - 1) {1'b1}}, 1'b0});
      end
    end

    assign count[s*SegW+:SegW] = seg[s];
  end

endmodule
