// ebt_bitmap_rr_chk: concurrent assertions for ebt_bitmap_rr, bound to every instance.
// Function: the registered grant holds while stalled, and a granted index was set in the
//           bitmap when it was chosen (no grant of a requester that was never set).
// Latency:  checker only.
// Handshakes: observes grant_valid/grant_ready.
module ebt_bitmap_rr_chk #(
  parameter  int unsigned N    = 1024,
  parameter  int unsigned Ways = 32,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input logic            clk,
  input logic            rst_n,
  input logic            set_valid,
  input logic [IdxW-1:0] set_idx,
  input logic            clr_valid,
  input logic [IdxW-1:0] clr_idx,
  input logic            grant_valid,
  input logic            grant_ready,
  input logic [IdxW-1:0] grant_idx
);

  // Shadow of the bitmap, kept from the ports only, and its value one cycle earlier.
  logic [N-1:0] shadow;
  logic [N-1:0] shadow_d1;
  logic         stalled_d1;
  logic         new_grant;

  assign new_grant = grant_valid && !stalled_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_d1  <= '0;
      stalled_d1 <= 1'b0;
    end else begin
      shadow_d1  <= shadow;
      stalled_d1 <= grant_valid && !grant_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (set_valid && (int'(set_idx) == i)) begin
          shadow[i] <= 1'b1;
        end else if (clr_valid && (int'(clr_idx) == i)) begin
          shadow[i] <= 1'b0;
        end
      end
    end
  end

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_valid && !grant_ready) |=> (grant_valid && $stable(
    grant_idx
  )));
  a_granted_was_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    new_grant |-> (shadow[grant_idx] || shadow_d1[grant_idx]));

  logic unused_chk;
  assign unused_chk = ^{Ways};

endmodule
