// ebt_cmpl_wc_chk: concurrent assertions of ebt_cmpl_wc, bound to every instance.
// Function: the hit vector registered at wl and corrected at w0 (live mask, forwarding of
//           the line opened by the previous operation) equals a direct compare of the w0
//           key with every live tag; it is one-hot or zero; the w0 register is loaded only
//           when it is empty or popping.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_cmpl_wc_chk
  import ebt_cmpl_pkg::*;
#(
  parameter int unsigned NL = 64
) (
  input logic                clk,
  input logic                rst_n,
  input logic                head_valid,
  input logic                head_pop,
  input logic                skid_pop,
  input logic [CM_KEY_W-1:0] head_key,
  input logic [      NL-1:0] tag_live,
  input logic [CM_KEY_W-1:0] tag_key   [NL],
  input logic [      NL-1:0] hit_vec
);

  logic [NL-1:0] direct_vec;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      direct_vec[l] = tag_live[l] && (tag_key[l] == head_key);
    end
  end

  a_hit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> hit_vec == direct_vec);
  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> $onehot0(hit_vec));
  a_w0_load :
  assert property (@(posedge clk) disable iff (!rst_n) skid_pop |-> !head_valid || head_pop);
endmodule
