// ebt_stats_src: event buffer of one event source of a counter pipeline.
// Function: an accumulator register in front of a small FIFO. A new event enters the
//           accumulator; the accumulator is pushed into the FIFO whenever the FIFO has room.
//           While the FIFO is full (the counter RAM is busy with other sources), an event with
//           the accumulator's key is added into it, so repeated events of one counter never
//           need more room; an event with another key finds no room and is reported on
//           src_lost (counted by the unit, never silently dropped).
// Latency:  event to FIFO output 2 cycles when the FIFO is empty (accumulator, FIFO).
// Handshakes: ev_valid has no ready (observed channel); out_valid/out_ready towards the
//           pipeline arbiter. An accumulator absorbs at most one event per cycle and is pushed
//           within the arbiter's round, so the increment width never overflows.
module ebt_stats_src
  import ebt_stats_pkg::*;
#(
  parameter  int unsigned Cnts  = 1,
  parameter  int unsigned Depth = SRC_FIFO_DEPTH,
  localparam int unsigned IncsW = Cnts * INC_W,
  localparam int unsigned CntW  = $clog2(Depth + 1)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // event (observed, no ready)
  input  logic                       ev_valid,
  input  ebt_stats_key_t             ev_key,
  input  logic           [IncsW-1:0] ev_inc,
  // to the pipeline arbiter
  output logic                       out_valid,
  input  logic                       out_ready,
  output ebt_stats_key_t             out_key,
  output logic           [IncsW-1:0] out_inc,
  // an event was lost (FIFO full and another key in the accumulator)
  output logic                       src_lost
);

  if (Cnts < 1) begin : g_bad_cnts
    $error("ebt_stats_src: Cnts must be at least 1");
  end

  logic                             acc_valid;
  ebt_stats_key_t                   acc_key;
  logic           [      IncsW-1:0] acc_inc;
  logic                             fifo_ready;
  logic                             acc_push;
  logic                             acc_merge;
  logic                             acc_load;
  logic           [      IncsW-1:0] acc_sum;
  logic           [KEY_W+IncsW-1:0] fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */  // fill level: only the checker reads it
  logic           [       CntW-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign acc_push  = acc_valid && fifo_ready;
  // The accumulator is kept (not pushed) only when the FIFO is full.
  assign acc_merge = ev_valid && acc_valid && !fifo_ready && (ev_key == acc_key);
  assign acc_load  = ev_valid && (!acc_valid || acc_push);
  assign src_lost  = ev_valid && acc_valid && !fifo_ready && (ev_key != acc_key);

  always_comb begin
    for (int c = 0; c < Cnts; c++) begin
      acc_sum[c*INC_W+:INC_W] = acc_inc[c*INC_W+:INC_W] + ev_inc[c*INC_W+:INC_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
    end else if (acc_load) begin
      acc_valid <= 1'b1;
    end else if (acc_push) begin
      acc_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_load) begin
      acc_key <= ev_key;
      acc_inc <= ev_inc;
    end else if (acc_merge) begin
      acc_inc <= acc_sum;
    end
  end

  ebt_fifo #(
    .Width   (KEY_W + IncsW),
    .Depth   (Depth),
    .RamBased(1'b0)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (acc_valid),
    .in_ready  (fifo_ready),
    .in_data   ({acc_key, acc_inc}),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (fifo_out),
    .fifo_count(fifo_count)
  );

  assign out_key = fifo_out[IncsW+:KEY_W];
  assign out_inc = fifo_out[IncsW-1:0];

endmodule
