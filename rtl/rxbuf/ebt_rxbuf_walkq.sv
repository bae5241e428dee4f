// ebt_rxbuf_walkq: queue of frame chains to return to the free-cell list.
// Function: takes at most one request per cycle: a flushed unicast frame first (a), then a
//           frame the enqueue engine drops (b), then a shared frame whose last reference
//           went (c, only while the queue keeps room for the other two in flight).
// Latency:  a request reaches the walker the cycle after it is queued.
// Handshakes: a and b have no ready (their issuers check count and in_ready); c and the
//           walker side are valid/ready.
module ebt_rxbuf_walkq
  import ebt_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL,
  parameter int unsigned Depth = 8,
  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned CellW = $clog2(NumCells),
  localparam int unsigned MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                     Cfg.rx_cell_bytes,
  localparam int unsigned NcW = $clog2(MaxCells + 1),
  localparam int unsigned CntW = $clog2(Depth + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             a_valid,
  input  logic [CellW-1:0] a_cell,
  input  logic [  NcW-1:0] a_ncells,
  input  logic             b_valid,
  input  logic [CellW-1:0] b_cell,
  input  logic [  NcW-1:0] b_ncells,
  input  logic             c_valid,
  output logic             c_ready,
  input  logic [CellW-1:0] c_cell,
  input  logic [  NcW-1:0] c_ncells,
  output logic             in_ready,
  output logic [ CntW-1:0] count,
  output logic             walk_valid,
  input  logic             walk_ready,
  output logic [CellW-1:0] walk_cell,
  output logic [  NcW-1:0] walk_ncells
);

  logic             in_valid;
  logic [CellW-1:0] in_cell;
  logic [  NcW-1:0] in_ncells;

  always_comb begin
    in_valid  = 1'b0;
    in_cell   = c_cell;
    in_ncells = c_ncells;
    c_ready   = 1'b0;
    if (a_valid) begin
      in_valid  = 1'b1;
      in_cell   = a_cell;
      in_ncells = a_ncells;
    end else if (b_valid) begin
      in_valid  = 1'b1;
      in_cell   = b_cell;
      in_ncells = b_ncells;
    end else if (c_valid && (count <= CntW'(Depth - 4))) begin
      in_valid = 1'b1;
      c_ready  = 1'b1;
    end
  end

  ebt_fifo #(
    .Width   (CellW + NcW),
    .Depth   (Depth),
    .RamBased(1'b0)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   ({in_cell, in_ncells}),
    .out_valid (walk_valid),
    .out_ready (walk_ready),
    .out_data  ({walk_cell, walk_ncells}),
    .fifo_count(count)
  );

endmodule
