// tb_ram_1rw_chk: random test of one ebt_ram_1rw instance against a reference model.
// Function: drives random reads and writes (addresses biased to the bank edges) for Cycles
//           cycles and checks ram_rdata every cycle against a model written from the wrapper
//           specification: the word at the address one cycle after a read, held until the next
//           read, unchanged by writes. Words never written are not compared.
// Latency:  done rises after Cycles cycles; errors counts the mismatches. The result line
//           names the shape's mapping (flops, or the macro and its columns x banks).
// Handshakes: none.
module tb_ram_1rw_chk #(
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

  logic             ram_en;
  logic             ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [Width-1:0] ram_wdata;
  logic [Width-1:0] ram_rdata;

  ebt_ram_1rw #(
    .Width(Width),
    .Depth(Depth)
  ) u_dut (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
  );

  logic        [Width-1:0] ref_mem       [Depth];
  bit                      ref_known     [Depth];
  logic        [Width-1:0] exp_rdata;
  bit                      exp_known;
  int unsigned             cycle;
  int unsigned             reads_checked;

  // Mapping of this shape, printed with the result: flops, or the macro and its tile
  // (columns x banks).
  function automatic string mapping();
    ebt_asap7_ram_pkg::ebt_asap7_macro_e m;
    ebt_asap7_ram_pkg::ebt_asap7_macro_t info;
    int unsigned                         cols;
    int unsigned                         banks;
    if (ebt_asap7_ram_pkg::sp_flops(Width, Depth)) return "flops";
    m     = ebt_asap7_ram_pkg::best_sp(Width, Depth);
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
    ram_en        = 1'b0;
    ram_we        = 1'b0;
    ram_addr      = '0;
    ram_wdata     = '0;
    exp_known     = 1'b0;
    exp_rdata     = '0;
    done          = 1'b0;
    errors        = 0;
    cycle         = 0;
    reads_checked = 0;
    for (int unsigned i = 0; i < Depth; i++) ref_known[i] = 1'b0;
  end

  // Reference model: the read of this edge sees the words before this edge's write.
  always @(posedge clk) begin
    if (!done) begin
      if (ram_en && !ram_we) begin
        exp_known = ref_known[ram_addr];
        exp_rdata = ref_mem[ram_addr];
      end
      if (ram_en && ram_we) begin
        ref_mem[ram_addr]   = ram_wdata;
        ref_known[ram_addr] = 1'b1;
      end
    end
  end

  // Check the output, then drive the next access, away from the rising edge.
  always @(negedge clk) begin
    if (!done) begin
      if (exp_known) begin
        reads_checked++;
        if (ram_rdata !== exp_rdata) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR 1rw %0dx%0d cycle %0d: rdata %h expected %h", Width, Depth, cycle,
                     ram_rdata, exp_rdata);
          end
        end
      end
      cycle++;
      if (cycle >= Cycles) begin
        done = 1'b1;
        $display("1rw %0dx%0d (%s): %0d cycles, %0d checked", Width, Depth, mapping(), cycle,
                 reads_checked);
        ram_en = 1'b0;
        if (reads_checked < Cycles / 8) begin
          errors++;
          $display("ERROR 1rw %0dx%0d: only %0d checked cycles", Width, Depth, reads_checked);
        end
      end else begin
        ram_en    = ($urandom_range(0, 3) != 0);
        ram_we    = (cycle < Cycles / 4) ? ($urandom_range(0, 3) != 0) : 1'($urandom_range(0, 1));
        ram_addr  = rand_addr();
        ram_wdata = rand_word();
      end
    end
  end

endmodule
