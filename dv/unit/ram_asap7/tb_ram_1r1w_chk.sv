// tb_ram_1r1w_chk: random test of one ebt_ram_1r1w instance against a reference model.
// Function: drives random reads and writes at once (addresses biased to the bank edges and
//           to reading the address being written) for Cycles cycles and checks rd_data every
//           cycle against a model written from the wrapper specification: the word one cycle
//           after a read, the old word when read and written together, held until the next
//           read. Words never written are not compared.
// Latency:  done rises after Cycles cycles; errors counts the mismatches. The result line
//           names the shape's mapping (flops, or the macro and its columns x banks).
// Handshakes: none.
module tb_ram_1r1w_chk #(
  parameter  int unsigned Width  = 32,
  parameter  int unsigned Depth  = 64,
  parameter  int unsigned Cycles = 4000,
  localparam int unsigned AddrW  = (Depth <= 2) ? 1 : $clog2(Depth)
) (
  input  logic        clk,
  input  int unsigned seed,
  output logic        done,
  output int unsigned errors
);

  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;

  ebt_ram_1r1w #(
    .Width(Width),
    .Depth(Depth)
  ) u_dut (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  logic        [Width-1:0] ref_mem       [Depth];
  bit                      ref_known     [Depth];
  logic        [Width-1:0] exp_rdata;
  bit                      exp_known;
  int unsigned             cycle;
  int unsigned             reads_checked;
  int unsigned             same_addr;

  // Mapping of this shape, printed with the result: flops, or the macro and its tile
  // (columns x banks).
  function automatic string mapping();
    ebt_asap7_ram_pkg::ebt_asap7_macro_e m;
    ebt_asap7_ram_pkg::ebt_asap7_macro_t info;
    int unsigned                         cols;
    int unsigned                         banks;
    if (ebt_asap7_ram_pkg::rf_flops(Width, Depth)) return "flops";
    m     = ebt_asap7_ram_pkg::best_rf(Width, Depth);
    info  = ebt_asap7_ram_pkg::macro_info(m);
    cols  = ebt_asap7_ram_pkg::ceil_div(Width, info.width);
    banks = ebt_asap7_ram_pkg::ceil_div(Depth, info.depth);
    return $sformatf("%s %0dx%0d", m.name(), cols, banks);
  endfunction

  function automatic logic [Width-1:0] rand_word();
    logic [Width-1:0] w;
    for (int unsigned i = 0; i < Width; i++) begin
      w[i] = 1'($urandom());
    end
    return w;
  endfunction

  function automatic logic [AddrW-1:0] rand_addr();
    int unsigned pick;
    pick = $urandom_range(0, 3);
    if (pick == 0) return AddrW'(Depth - 1);
    if (pick == 1) return AddrW'($urandom_range(0, 7) % Depth);
    return AddrW'($urandom_range(0, Depth - 1));
  endfunction

  initial begin
    void'($urandom(seed));
    wr_en         = 1'b0;
    wr_addr       = '0;
    wr_data       = '0;
    rd_en         = 1'b0;
    rd_addr       = '0;
    exp_known     = 1'b0;
    exp_rdata     = '0;
    done          = 1'b0;
    errors        = 0;
    cycle         = 0;
    reads_checked = 0;
    same_addr     = 0;
    for (int unsigned i = 0; i < Depth; i++) ref_known[i] = 1'b0;
  end

  // Reference model: the read of this edge sees the words before this edge's write.
  always @(posedge clk) begin
    if (!done) begin
      if (rd_en) begin
        exp_known = ref_known[rd_addr];
        exp_rdata = ref_mem[rd_addr];
        if (wr_en && (wr_addr == rd_addr) && ref_known[rd_addr]) same_addr++;
      end
      if (wr_en) begin
        ref_mem[wr_addr]   = wr_data;
        ref_known[wr_addr] = 1'b1;
      end
    end
  end

  // Check the output, then drive the next accesses, away from the rising edge.
  always @(negedge clk) begin
    if (!done) begin
      if (exp_known) begin
        reads_checked++;
        if (rd_data !== exp_rdata) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR 1r1w %0dx%0d cycle %0d: rd_data %h expected %h", Width, Depth, cycle,
                     rd_data, exp_rdata);
          end
        end
      end
      cycle++;
      if (cycle >= Cycles) begin
        done = 1'b1;
        $display("1r1w %0dx%0d (%s): %0d cycles, %0d checked, %0d same-address", Width, Depth,
                 mapping(), cycle, reads_checked, same_addr);
        wr_en = 1'b0;
        rd_en = 1'b0;
        if ((reads_checked < Cycles / 8) || (same_addr == 0)) begin
          errors++;
          $display("ERROR 1r1w %0dx%0d: %0d checked cycles, %0d same-address reads", Width, Depth,
                   reads_checked, same_addr);
        end
      end else begin
        wr_en   = (cycle < Cycles / 4) ? 1'b1 : 1'($urandom_range(0, 1));
        wr_addr = rand_addr();
        wr_data = rand_word();
        rd_en   = ($urandom_range(0, 3) != 0);
        rd_addr = ($urandom_range(0, 7) == 0) ? wr_addr : rand_addr();
      end
    end
  end

endmodule
