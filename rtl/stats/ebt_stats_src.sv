// ebt_stats_src: event buffer of one event source of a counter pipeline.
// Function: an accumulator register in front of a FIFO: a two-entry head in flops and, behind
//           it, an overflow FIFO in RAM (a register file) that takes the entries while the head
//           is full or the overflow is not empty, so order is kept and an event reaches the
//           head of an empty buffer as fast as through flops. A new event enters the
//           accumulator; the accumulator is pushed into the FIFO whenever the FIFO has room.
//           While the FIFO is full (the counter RAM is busy with other sources), an event with
//           the accumulator's key is added into it, so repeated events of one counter never
//           need more room; an event with another key finds no room and is reported on
//           src_lost (counted by the unit, never silently dropped). An event whose generation
//           differs from its function's (func_gen) is stale: in the accumulator it is
//           overwritten or dropped, never pushed or merged into; at the FIFO head it is popped
//           without asking the arbiter, so the slot goes to the next request.
// Latency:  event to FIFO output 2 cycles when the FIFO is empty (accumulator, head).
// Handshakes: ev_valid has no ready (observed channel); out_valid/out_ready towards the
//           pipeline arbiter. An accumulator absorbs at most one event per cycle and is pushed
//           within the arbiter's round, so the increment width never overflows.
module ebt_stats_src
  import ebt_stats_pkg::*;
#(
  parameter  int unsigned Cnts  = 1,
  // overflow FIFO entries, in RAM
  parameter  int unsigned Depth = SRC_FIFO_DEPTH,
  parameter  int unsigned NumF  = 64,
  localparam int unsigned IncsW = Cnts * INC_W,
  localparam int unsigned CntW  = $clog2(Depth + 1),
  localparam int unsigned HeadD = SRC_HEAD_DEPTH,
  localparam int unsigned HCntW = $clog2(HeadD + 1),
  localparam int unsigned FIdxW = (NumF <= 2) ? 1 : $clog2(NumF)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // current generation of every function
  input  logic           [ NumF-1:0] func_gen,
  // event (observed, no ready)
  input  logic                       ev_valid,
  input  ebt_stats_key_t             ev_key,
  input  logic           [IncsW-1:0] ev_inc,
  // to the pipeline arbiter
  output logic                       out_valid,
  input  logic                       out_ready,
  output ebt_stats_key_t             out_key,
  output logic           [IncsW-1:0] out_inc,
  // the head holds an event, live or stale (a stale one is being popped)
  output logic                       out_held,
  // an event was lost (FIFO full and another key in the accumulator)
  output logic                       src_lost
);

  if (Cnts < 1) begin : g_bad_cnts
    $error("ebt_stats_src: Cnts must be at least 1");
  end

  logic                             acc_valid;
  logic                             acc_stale;
  logic                             acc_live;
  logic                             head_valid;
  logic                             head_stale;
  logic                             head_pop;
  ebt_stats_key_t                   head_key;
  ebt_stats_key_t                   acc_key;
  logic           [      IncsW-1:0] acc_inc;
  logic                             fifo_ready;
  logic                             acc_push;
  logic                             acc_merge;
  logic                             acc_load;
  logic           [      IncsW-1:0] acc_sum;
  logic           [KEY_W+IncsW-1:0] fifo_out;
  logic                             head_in_ready;
  logic                             head_in_valid;
  logic           [KEY_W+IncsW-1:0] head_in_data;
  logic                             to_head;  // the pushed entry goes straight to the head
  logic                             ovf_in_ready;
  logic                             ovf_out_valid;
  logic           [KEY_W+IncsW-1:0] ovf_out_data;
  logic           [       CntW-1:0] ovf_count;
  /* verilator lint_off UNUSEDSIGNAL */  // fill level: only the checker reads it
  logic           [      HCntW-1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A stale accumulator (its function's scrub started after it was loaded) is dropped: it
  // is neither pushed nor merged into, so no old part reaches the new generation.
  assign acc_stale = acc_valid && (acc_key.gen != func_gen[acc_key.func[FIdxW-1:0]]);
  assign acc_live  = acc_valid && !acc_stale;
  assign acc_push  = acc_live && fifo_ready;
  // The accumulator is kept (not pushed) only when the FIFO is full.
  assign acc_merge = ev_valid && acc_live && !fifo_ready && (ev_key == acc_key);
  assign acc_load  = ev_valid && (!acc_live || fifo_ready);
  assign src_lost  = ev_valid && acc_live && !fifo_ready && (ev_key != acc_key);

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
    end else if (acc_push || acc_stale) begin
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

  // The head takes a pushed entry only while the overflow FIFO is empty (its output stage
  // included), and otherwise refills from the overflow FIFO: every entry in the overflow was
  // pushed after every entry in the head.
  assign to_head    = (ovf_count == '0) && head_in_ready;
  assign fifo_ready = to_head || ovf_in_ready;

  ebt_fifo #(
    .Width   (KEY_W + IncsW),
    .Depth   (Depth),
    .RamBased(1'b1),
    .OutDepth(1)
  ) u_ovf (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (acc_live && !to_head),
    .in_ready  (ovf_in_ready),
    .in_data   ({acc_key, acc_inc}),
    .out_valid (ovf_out_valid),
    .out_ready (head_in_ready),
    .out_data  (ovf_out_data),
    .fifo_count(ovf_count)
  );

  assign head_in_valid = (acc_live && to_head) || ovf_out_valid;
  assign head_in_data  = ovf_out_valid ? ovf_out_data : {acc_key, acc_inc};

  ebt_fifo #(
    .Width   (KEY_W + IncsW),
    .Depth   (HeadD),
    .RamBased(1'b0)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (head_in_valid),
    .in_ready  (head_in_ready),
    .in_data   (head_in_data),
    .out_valid (head_valid),
    .out_ready (head_pop),
    .out_data  (fifo_out),
    .fifo_count(head_count)
  );

  // A stale head is popped at once and never offered to the arbiter.
  assign head_key   = fifo_out[IncsW+:KEY_W];
  assign head_stale = head_valid && (head_key.gen != func_gen[head_key.func[FIdxW-1:0]]);
  assign head_pop   = out_ready || head_stale;
  assign out_valid  = head_valid && !head_stale;
  assign out_held   = head_valid;
  assign out_key    = head_key;
  assign out_inc    = fifo_out[IncsW-1:0];

endmodule
