// ebt_txoff_recq: record queues of the transmit offload parser.
// Function: three queues of per-frame records in ebt_ram_1r1w (TXOFF_REC_DEPTH rows): the
//           window record, written as the frame's last window beat is routed; the IPv4
//           words, written as that beat passes the fixed stage; the TCP/UDP words, written as
//           it passes the L4 stage. All three are read together, one row per frame, one
//           cycle before that beat reaches the decision. The parser's chain never stalls, so
//           rows are written and read in frame order, each queue once per frame; at most
//           Stages + 1 frames lie between a write and its read.
// Latency:  read data one cycle after rd_en (it holds until the next read).
// Handshakes: none (write and read enables; the chain's fixed latency orders them).
module ebt_txoff_recq #(
  parameter int unsigned Stages = 9  // registers of the parser's beat chain, minus one
) (
  input  logic                      clk,
  input  logic                      rst_n,
  // writes
  input  logic                      win_wr_en,
  input  ebt_txoff_pkg::txoff_win_t win_wr_data,
  input  logic                      l3_wr_en,
  input  ebt_txoff_pkg::txoff_l3q_t l3_wr_data,
  input  logic                      l4_wr_en,
  input  ebt_txoff_pkg::txoff_l4q_t l4_wr_data,
  // reads
  input  logic                      rd_en,
  output ebt_txoff_pkg::txoff_win_t win_rd_data,
  output ebt_txoff_pkg::txoff_l3q_t l3_rd_data,
  output ebt_txoff_pkg::txoff_l4q_t l4_rd_data
);

  import ebt_txoff_pkg::*;

  localparam int unsigned AddrW = $clog2(TXOFF_REC_DEPTH);

  if (Stages + 1 >= TXOFF_REC_DEPTH) begin : g_bad_depth
    $error("ebt_txoff_recq: record queues shallower than the beat chain");
  end

  logic [AddrW-1:0] win_wr;
  logic [AddrW-1:0] l3_wr;
  logic [AddrW-1:0] l4_wr;
  logic [AddrW-1:0] rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wr <= '0;
      l3_wr  <= '0;
      l4_wr  <= '0;
      rd     <= '0;
    end else begin
      if (win_wr_en) win_wr <= win_wr + 1'b1;
      if (l3_wr_en) l3_wr <= l3_wr + 1'b1;
      if (l4_wr_en) l4_wr <= l4_wr + 1'b1;
      if (rd_en) rd <= rd + 1'b1;
    end
  end

  ebt_ram_1r1w #(
    .Width($bits(txoff_win_t)),
    .Depth(TXOFF_REC_DEPTH)
  ) u_win_q (
    .clk    (clk),
    .wr_en  (win_wr_en),
    .wr_addr(win_wr),
    .wr_data(win_wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd),
    .rd_data(win_rd_data)
  );

  ebt_ram_1r1w #(
    .Width($bits(txoff_l3q_t)),
    .Depth(TXOFF_REC_DEPTH)
  ) u_l3_q (
    .clk    (clk),
    .wr_en  (l3_wr_en),
    .wr_addr(l3_wr),
    .wr_data(l3_wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd),
    .rd_data(l3_rd_data)
  );

  ebt_ram_1r1w #(
    .Width($bits(txoff_l4q_t)),
    .Depth(TXOFF_REC_DEPTH)
  ) u_l4_q (
    .clk    (clk),
    .wr_en  (l4_wr_en),
    .wr_addr(l4_wr),
    .wr_data(l4_wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd),
    .rd_data(l4_rd_data)
  );

endmodule
