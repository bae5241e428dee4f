// ebt_reg_slice_props: properties of ebt_reg_slice, proved by SymbiYosys and bound in
//           simulation.
// Function: a two-entry reference queue kept from the ports: the slice holds exactly the
//           words accepted and not yet delivered, delivers them in order (out_data is the
//           oldest), shows out_valid whenever it holds a word, takes input whenever it holds
//           fewer than two, and keeps its output stable while stalled. One clocked
//           expression per property, the form the SymbiYosys front end reads.
// Latency:  checker only.
// Handshakes: observes both valid/ready sides.
module ebt_reg_slice_props #(
  parameter int unsigned Width = 32
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             in_ready,
  input logic [Width-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [Width-1:0] out_data
);

  logic             in_push;
  logic             out_pop;
  logic [      1:0] ref_count;  // words accepted and not yet delivered
  logic [Width-1:0] ref_head;  // oldest word held
  logic [Width-1:0] ref_next;  // second word held
  logic             stall_d1;  // output stalled in the previous cycle
  logic [Width-1:0] out_data_d1;

  assign in_push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count <= '0;
      stall_d1  <= 1'b0;
    end else begin
      ref_count <= ref_count + {1'b0, in_push} - {1'b0, out_pop};
      stall_d1  <= out_valid && !out_ready;
    end
  end

  // Reference words: datapath, no reset (compared only while ref_count says they are held).
  always_ff @(posedge clk) begin
    out_data_d1 <= out_data;
    if (out_pop) begin
      ref_head <= (ref_count == 2'd2) ? ref_next : in_data;
      ref_next <= in_data;
    end else if (in_push && (ref_count == 2'd0)) begin
      ref_head <= in_data;
    end else if (in_push) begin
      ref_next <= in_data;
    end
  end

  p_count_max :
  assert property (@(posedge clk) !rst_n || (ref_count <= 2'd2));
  p_valid :
  assert property (@(posedge clk) !rst_n || (out_valid == (ref_count != 2'd0)));
  p_ready :
  assert property (@(posedge clk) !rst_n || (in_ready == (ref_count != 2'd2)));
  p_order :
  assert property (@(posedge clk) !rst_n || !out_valid || (out_data == ref_head));
  p_stable :
  assert property (@(posedge clk) !rst_n || !stall_d1 || (out_valid && out_data == out_data_d1));

endmodule
