// ebt_cmpl_wc_chk: concurrent assertions of ebt_cmpl_wc, bound to every instance.
// Function: the hit vector registered at wl and corrected at w0 (live mask, forwarding of
//           the line opened by the previous operation) equals a direct compare of the w0
//           key with every live tag; it is one-hot or zero; the w0 register is loaded only
//           when it is empty or popping; the function tags beside the skid FIFO follow it
//           (fill level and the head's function); w0 evicts a line only while no line is
//           leaving.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_cmpl_wc_chk
  import ebt_cmpl_pkg::*;
#(
  parameter  int unsigned NL     = 64,
  parameter  int unsigned FW     = 6,
  localparam int unsigned SkPtrW = $clog2(CM_SKID_DEPTH),
  localparam int unsigned CntW   = $clog2(CM_SKID_DEPTH + 1)
) (
  input logic                clk,
  input logic                rst_n,
  input logic                head_valid,
  input logic                head_pop,
  input logic                skid_pop,
  input logic [CM_KEY_W-1:0] head_key,
  input logic [      NL-1:0] tag_live,
  input logic [CM_KEY_W-1:0] tag_key       [           NL],
  input logic [      NL-1:0] hit_vec,
  input logic                in_valid,
  input logic [    CntW-1:0] skid_count,
  input logic [      FW-1:0] skid_head_func,
  input logic [      FW-1:0] sk_func       [CM_SKID_DEPTH],
  input logic [  SkPtrW-1:0] sk_wr,
  input logic [  SkPtrW-1:0] sk_rd,
  input logic                w0_evict,
  input logic                line_leaving
);

  // The tags' fill level: pushes minus pops, modulo the depth, full when the FIFO is.
  a_skid_tag_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (skid_count == CntW'(CM_SKID_DEPTH)) ? (sk_wr == sk_rd)
                                         : (CntW'(SkPtrW'(sk_wr - sk_rd)) == skid_count));
  a_skid_tag_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    skid_pop |-> sk_func[sk_rd] == skid_head_func);
  a_skid_tag_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> skid_count < CntW'(CM_SKID_DEPTH));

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
  a_evict_one :
  assert property (@(posedge clk) disable iff (!rst_n) w0_evict |-> !line_leaving);
endmodule
