// ebt_fifo_ram: synchronous FIFO kept wholly in one RAM, without an output register.
// Function: first word fall-through FIFO of Depth entries of Width bits in an ebt_ram_1r1w;
//           the RAM's read data is the output word (it holds until the next read), so no
//           word is kept in flops: the head is read from the RAM when the output is empty or
//           pops, the next word in the cycle the head pops (a combinational path from
//           out_ready to the RAM read enable).
// Latency:  an entry written in cycle t is at the output in t+2 when the FIFO was empty.
// Handshakes: in_valid/in_ready and out_valid/out_ready; one push and one pop per cycle
//           sustained. fifo_count counts every entry held, the output word included.
module ebt_fifo_ram #(
  parameter  int unsigned Width = 32,
  parameter  int unsigned Depth = 32,
  localparam int unsigned CntW  = $clog2(Depth + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  // write side
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [Width-1:0] in_data,
  // read side
  output logic             out_valid,
  input  logic             out_ready,
  output logic [Width-1:0] out_data,
  // fill level
  output logic [ CntW-1:0] fifo_count
);

  localparam int unsigned PtrW = $clog2(Depth);

  if ((Depth < 2) || ((1 << PtrW) != Depth)) begin : g_bad_depth
    $error("ebt_fifo_ram: Depth must be a power of two, at least 2");
  end

  logic            fifo_push;
  logic            fifo_pop;
  logic            ram_rd;
  logic            head_valid;  // the RAM's read data holds the head entry
  logic [CntW-1:0] ram_count;  // entries in the RAM not yet read
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;

  assign fifo_push = in_valid && in_ready;
  assign fifo_pop  = out_valid && out_ready;
  assign in_ready  = (fifo_count != CntW'(Depth));
  assign out_valid = head_valid;
  // Read the next entry when the output is free after this cycle.
  assign ram_rd    = (ram_count != '0) && (!head_valid || fifo_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      ram_count  <= '0;
      head_valid <= 1'b0;
      fifo_count <= '0;
    end else begin
      if (fifo_push) wr_ptr <= wr_ptr + 1'b1;
      if (ram_rd) rd_ptr <= rd_ptr + 1'b1;
      ram_count  <= ram_count + CntW'(fifo_push) - CntW'(ram_rd);
      head_valid <= ram_rd || (head_valid && !fifo_pop);
      fifo_count <= fifo_count + CntW'(fifo_push) - CntW'(fifo_pop);
    end
  end

  // A read of the entry written in the same cycle cannot happen: ram_count counts an entry
  // from the cycle after its write.
  ebt_ram_1r1w #(
    .Width(Width),
    .Depth(Depth)
  ) u_ram (
    .clk    (clk),
    .wr_en  (fifo_push),
    .wr_addr(wr_ptr),
    .wr_data(in_data),
    .rd_en  (ram_rd),
    .rd_addr(rd_ptr),
    .rd_data(out_data)
  );

endmodule
