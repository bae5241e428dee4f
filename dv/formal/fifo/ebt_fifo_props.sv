// ebt_fifo_props: properties of ebt_fifo, proved by SymbiYosys and bound in simulation.
// Function: a reference queue kept from the ports (Depth words in a circular buffer): the
//           FIFO's count equals the words accepted and not yet delivered, in_ready is low
//           exactly when full, out_valid only when a word is held and out_data is the oldest
//           one, the output holds while stalled, and a held word reaches the output within
//           the stated latency (flops: at once; RAM: 2 cycles with OutDepth 2, 1 with 1).
//           One clocked expression per property, the form the SymbiYosys front end reads.
// Latency:  checker only.
// Handshakes: observes in_valid/in_ready and out_valid/out_ready.
module ebt_fifo_props #(
  parameter  int unsigned Width    = 32,
  parameter  int unsigned Depth    = 8,
  parameter  bit          RamBased = 1'b0,
  parameter  int unsigned OutDepth = 2,
  localparam int unsigned CntW     = $clog2(Depth + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             in_ready,
  input logic [Width-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [Width-1:0] out_data,
  input logic [ CntW-1:0] fifo_count
);

  localparam int unsigned PtrW = (Depth <= 2) ? 1 : $clog2(Depth);
  // Cycles a held word may wait for the output: the RAM read and the output stage.
  localparam int unsigned MaxWait = !RamBased ? 0 : (OutDepth == 1) ? 1 : 2;

  logic             in_push;
  logic             out_pop;
  logic [ CntW-1:0] ref_count;
  logic [ PtrW-1:0] ref_wr;
  logic [ PtrW-1:0] ref_rd;
  logic [Width-1:0] ref_mem                                                               [Depth];
  logic [Width-1:0] ref_head;  // oldest word held
  logic             stall_d1;
  logic [Width-1:0] out_data_d1;
  logic [      1:0] wait_cycles;  // cycles with a word held and nothing shown, saturating

  assign in_push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;

  function automatic logic [PtrW-1:0] ref_inc(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count   <= '0;
      ref_wr      <= '0;
      ref_rd      <= '0;
      stall_d1    <= 1'b0;
      wait_cycles <= '0;
    end else begin
      ref_count <= ref_count + CntW'(in_push) - CntW'(out_pop);
      if (in_push) begin
        ref_wr <= ref_inc(ref_wr);
      end
      if (out_pop) begin
        ref_rd <= ref_inc(ref_rd);
      end
      stall_d1 <= out_valid && !out_ready;
      if ((ref_count == '0) || out_valid) begin
        wait_cycles <= '0;
      end else if (wait_cycles != '1) begin
        wait_cycles <= wait_cycles + 1'b1;
      end
    end
  end

  // Reference words and the previous output: no reset, compared only while held.
  always_ff @(posedge clk) begin
    out_data_d1 <= out_data;
    if (in_push) begin
      ref_mem[ref_wr] <= in_data;
    end
  end

  assign ref_head = ref_mem[ref_rd];

  p_count :
  assert property (@(posedge clk) !rst_n || (fifo_count == ref_count));
  p_count_max :
  assert property (@(posedge clk) !rst_n || (ref_count <= CntW'(Depth)));
  p_ready :
  assert property (@(posedge clk) !rst_n || (in_ready == (ref_count != CntW'(Depth))));
  p_valid_held :
  assert property (@(posedge clk) !rst_n || !out_valid || (ref_count != '0));
  p_order :
  assert property (@(posedge clk) !rst_n || !out_valid || (out_data == ref_head));
  p_stable :
  assert property (@(posedge clk) !rst_n || !stall_d1 || (out_valid && out_data == out_data_d1));
  p_latency :
  assert property (@(posedge clk) !rst_n || (wait_cycles <= 2'(MaxWait)));

endmodule
