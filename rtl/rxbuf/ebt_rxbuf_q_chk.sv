// ebt_rxbuf_q_chk: concurrent assertions of the receive buffer's list engine, bound to
//                  ebt_rxbuf_q.
// Function: one list operation per cycle; the same-queue interlock (an issued operation's
//           queue is in neither later stage, except an enqueue behind enqueues of its
//           queue, which takes their head and tail by forwarding);
//           no destination lost or duplicated between the ports and the list issue (a
//           ledger of destinations taken minus destinations issued, zero whenever the
//           selection stages are empty); no reference lost or duplicated in the lists (a
//           ledger of references enqueued minus dequeued, zero whenever every list is
//           empty, never negative).
// Latency:  none (checker).
// Handshakes: none (observes only).
module ebt_rxbuf_q_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           NumQ     = Cfg.num_rxq,
  localparam int unsigned           QIdxW    = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           LedgerW  = 20
) (
  input logic               clk,
  input logic               rst_n,
  input logic               fin_valid    [NumPorts],
  input logic               fin_ready    [NumPorts],
  input logic               fin_rep      [NumPorts],
  input logic [NumFunc-1:0] fin_rep_admit[NumPorts],
  input logic               sel_valid,                // a frame in the selection FIFO
  input logic               e_valid,                  // a destination in stage C
  input logic               e_go,
  input logic               deq_can,
  input logic               enq_can,
  input logic               fdeq_can,
  input logic               s0_valid,
  input logic [  QIdxW-1:0] s0_q,
  input logic               s0_enq,                   // the issued operation is an enqueue
  input logic               s1_valid,
  input logic [  QIdxW-1:0] s1_q,
  input logic               s1_enq,
  input logic               s2_valid,
  input logic [  QIdxW-1:0] s2_q,
  input logic               s2_enq,                   // a reference appended in s2
  input logic               s2_deq,                   // a reference taken in s2
  input logic [   NumQ-1:0] nonempty
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one list operation per cycle
  a_one_op :
  assert property ($onehot0({deq_can, enq_can, fdeq_can}));
  a_op_kind :
  assert property (s0_valid == (deq_can || enq_can || fdeq_can));

  // same-queue interlock: the issued operation reads head and tail that no operation in
  // flight is still to write, or it is an enqueue behind enqueues only (forwarded)
  a_interlock :
  assert property (s0_valid |-> !(s1_valid && (s1_q == s0_q) && !(s0_enq && s1_enq)) &&
                               !(s2_valid && (s2_q == s0_q) && !(s0_enq && s2_enq)));

  // destination ledger
  logic [LedgerW-1:0] dst_in;
  logic [LedgerW-1:0] dst_held;
  always_comb begin
    dst_in = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (fin_valid[p] && fin_ready[p]) begin
        if (fin_rep[p]) begin
          for (int f = 0; f < NumFunc; f++) begin
            dst_in = dst_in + LedgerW'(fin_rep_admit[p][f]);
          end
        end else begin
          dst_in = dst_in + 1'b1;
        end
      end
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dst_held <= '0;
    end else begin
      dst_held <= dst_held + dst_in - LedgerW'(e_go);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_fin
    a_fin_hs :
    assert property (fin_ready[p] |-> fin_valid[p]);
    a_rep_dest :
    assert property (fin_valid[p] && fin_ready[p] && fin_rep[p] |-> fin_rep_admit[p] != '0);
  end
  a_dst_issue :
  assert property (e_go |-> e_valid && (dst_held != '0));
  a_dst_none_lost :
  assert property (!sel_valid && !e_valid |-> dst_held == '0);
  a_dst_bound :
  assert property (dst_held <= LedgerW'(2 * NumFunc + 1));

  // reference ledger of the lists
  logic [LedgerW-1:0] refs_listed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refs_listed <= '0;
    end else begin
      refs_listed <= refs_listed + LedgerW'(s2_enq) - LedgerW'(s2_deq);
    end
  end
  a_ref_take :
  assert property (s2_deq |-> refs_listed != '0);
  a_ref_none_lost :
  assert property (nonempty == '0 |-> refs_listed == '0);
  a_ref_listed :
  assert property (refs_listed != '0 |-> nonempty != '0);

endmodule
