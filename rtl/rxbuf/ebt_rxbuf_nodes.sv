// ebt_rxbuf_nodes: free list of the receive buffer's replica list nodes.
// Function: nodes never used since reset are handed out by a counter, then nodes come from
//           a FIFO of returned nodes; one node out and one back per cycle.
// Latency:  a returned node can be handed out the cycle after it is pushed.
// Handshakes: none; node_pop only while node_avail, pushes always find room (the FIFO holds
//           every node).
module ebt_rxbuf_nodes #(
  parameter  int unsigned NumRep  = 256,
  localparam int unsigned RepIdxW = $clog2(NumRep)
) (
  input  logic               clk,
  input  logic               rst_n,
  output logic               node_avail,
  output logic [RepIdxW-1:0] node_idx,
  input  logic               node_pop,
  input  logic               node_push,
  input  logic [RepIdxW-1:0] push_idx
);

  if ((NumRep & (NumRep - 1)) != 0 || NumRep < 2) begin : g_bad_rep
    $error("ebt_rxbuf_nodes: NumRep must be a power of two");
  end

  logic [           RepIdxW:0] node_init;
  logic                        node_init_left;
  logic                        node_fifo_valid;
  logic [         RepIdxW-1:0] node_fifo_out;
  logic                        node_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // not needed: the FIFO holds every node
  logic [$clog2(NumRep+1)-1:0] node_count;
  logic                        unused_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign node_init_left  = (node_init != (RepIdxW + 1)'(NumRep));
  assign node_avail      = node_init_left || node_fifo_valid;
  assign node_idx        = node_init_left ? node_init[RepIdxW-1:0] : node_fifo_out;
  assign unused_in_ready = node_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_init <= '0;
    end else if (node_pop && node_init_left) begin
      node_init <= node_init + 1'b1;
    end
  end

  ebt_fifo #(
    .Width   (RepIdxW),
    .Depth   (NumRep),
    .RamBased(1'b0)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (node_push),
    .in_ready  (node_in_ready),
    .in_data   (push_idx),
    .out_valid (node_fifo_valid),
    .out_ready (node_pop && !node_init_left),
    .out_data  (node_fifo_out),
    .fifo_count(node_count)
  );

endmodule
