// ebt_fifo: synchronous FIFO, first word fall-through, flops or RAM.
// Function: Depth entries of Width bits. RamBased = 0 keeps the entries in flops (at most
//           4,096 bits); RamBased = 1 keeps them in an ebt_ram_1r1w and prefetches into an
//           output stage of OutDepth entries that hides the RAM's read latency. OutDepth 1
//           halves the output flops for wide words: the RAM's read data is then also a
//           bypass to the output, and the next read is issued in the cycle the held word
//           pops (a combinational path from out_ready to the RAM read enable).
// Latency:  flops: an entry written in cycle t is visible at the output in t+1.
//           RAM: visible in t+3 (OutDepth 2) or t+2 (OutDepth 1).
// Handshakes: in_valid/in_ready and out_valid/out_ready; one push and one pop per cycle
//           sustained. fifo_count counts every entry held, output stage included.
module ebt_fifo #(
  parameter  int unsigned Width    = 32,
  parameter  int unsigned Depth    = 8,
  parameter  bit          RamBased = 1'b0,
  parameter  int unsigned OutDepth = 2,
  localparam int unsigned CntW     = $clog2(Depth + 1)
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

  localparam int unsigned PtrW = (Depth <= 2) ? 1 : $clog2(Depth);

  if (Depth < 2) begin : g_bad_depth
    $error("ebt_fifo: Depth must be at least 2");
  end
  if (!RamBased && (Width * Depth > 4096)) begin : g_bad_flops
    $error("ebt_fifo: more than 4,096 bits of flops; use RamBased");
  end
  if (RamBased && (OutDepth != 1) && (OutDepth != 2)) begin : g_bad_out_depth
    $error("ebt_fifo: OutDepth must be 1 or 2");
  end
  if (RamBased && (Width * OutDepth > 4096)) begin : g_bad_out_flops
    $error("ebt_fifo: output stage over 4,096 bits of flops; use OutDepth 1");
  end

  logic            fifo_push;
  logic            fifo_pop;
  logic            rd_advance;  // the entry at rd_ptr leaves the array this cycle
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;

  assign fifo_push = in_valid && in_ready;
  assign fifo_pop  = out_valid && out_ready;
  assign in_ready  = (fifo_count != CntW'(Depth));

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (fifo_push) begin
      wr_ptr <= ptr_inc(wr_ptr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
    end else if (rd_advance) begin
      rd_ptr <= ptr_inc(rd_ptr);
    end
  end

  // Every entry held, the output stage of the RAM variants included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= '0;
    end else if (fifo_push && !fifo_pop) begin
      fifo_count <= fifo_count + 1'b1;
    end else if (!fifo_push && fifo_pop) begin
      fifo_count <= fifo_count - 1'b1;
    end
  end

  if (!RamBased) begin : g_flops
    logic [Width-1:0] fifo_mem[Depth];

    assign rd_advance = fifo_pop;
    assign out_valid  = (fifo_count != '0);
    assign out_data   = fifo_mem[rd_ptr];

    always_ff @(posedge clk) begin
      if (fifo_push) begin
        fifo_mem[wr_ptr] <= in_data;
      end
    end
  end else begin : g_ram
    logic [ CntW-1:0] ram_count;  // entries in the RAM not yet read
    logic             rd_pending;  // a RAM read was issued last cycle
    logic             ram_rd;
    logic [Width-1:0] ram_rd_data;

    assign rd_advance = ram_rd;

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
      .rd_data(ram_rd_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count  <= '0;
        rd_pending <= 1'b0;
      end else begin
        rd_pending <= ram_rd;
        if (fifo_push && !ram_rd) begin
          ram_count <= ram_count + 1'b1;
        end else if (!fifo_push && ram_rd) begin
          ram_count <= ram_count - 1'b1;
        end
      end
    end

    if (OutDepth == 1) begin : g_ob1
      // One held word (ob) plus the RAM's read data of the previous cycle (rd_pending) as a
      // bypass; at most one of the two holds a word, so a read is issued only when neither
      // will hold one after this cycle.
      logic             ob_valid;
      logic [Width-1:0] ob_data;
      logic             held_after;  // a word is held after this cycle

      assign out_valid  = ob_valid || rd_pending;
      assign out_data   = ob_valid ? ob_data : ram_rd_data;
      assign held_after = out_valid && !fifo_pop;
      assign ram_rd     = (ram_count != '0) && !held_after;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ob_valid <= 1'b0;
        end else begin
          ob_valid <= held_after;
        end
      end

      // A bypassed word that does not pop is captured; a held word stays until it pops.
      always_ff @(posedge clk) begin
        if (rd_pending && !fifo_pop) begin
          ob_data <= ram_rd_data;
        end
      end
    end else begin : g_ob2
      localparam int unsigned ObDepth = 2;

      logic [      1:0] ob_count;  // entries in the output stage
      logic [Width-1:0] ob_data                                                  [ObDepth];
      logic             ob_head;  // output stage entry at the head
      logic [      1:0] ob_count_after;
      logic             ob_tail;  // output stage entry the arriving word goes to

      assign ob_count_after = ob_count + {1'b0, rd_pending} - {1'b0, fifo_pop};
      // Read when the word fits the output stage even if nothing pops next cycle.
      assign ram_rd         = (ram_count != '0) && (ob_count_after < 2'(ObDepth));
      assign out_valid      = (ob_count != '0);
      assign out_data       = ob_data[ob_head];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ob_count <= '0;
          ob_head  <= 1'b0;
        end else begin
          ob_count <= ob_count_after;
          if (fifo_pop) begin
            ob_head <= !ob_head;
          end
        end
      end

      // The word read last cycle enters the output stage behind the entries it holds:
      // (head after the pop) + (entries left after the pop) reduces to head ^ count[0].
      assign ob_tail = ob_head ^ ob_count[0];

      always_ff @(posedge clk) begin
        if (rd_pending) begin
          ob_data[ob_tail] <= ram_rd_data;
        end
      end
    end
  end

endmodule
