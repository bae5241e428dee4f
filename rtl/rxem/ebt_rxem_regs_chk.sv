// ebt_rxem_regs_chk: concurrent assertions of ebt_rxem_regs, bound to every instance.
// Function: a command handed to the table stays valid and unchanged until it is taken;
//           the table answers only a command in progress; a held request is taken only
//           while it may proceed, and no new request arrives while one is held; an operand
//           read is answered two cycles after it is taken, any other request one cycle after.
// Latency:  checker only.
// Handshakes: observes the command and register-request signals.
module ebt_rxem_regs_chk #(
  parameter int unsigned CmdW = 8
) (
  input logic            clk,
  input logic            rst_n,
  input logic            cmd_valid,
  input logic            cmd_ready,
  input logic [CmdW-1:0] cmd,
  input logic            cmd_done,
  input logic            in_prog,
  input logic            req_valid,
  input logic            req_pend,
  input logic            em_accept,
  input logic            em_ready,
  input logic            ram_rd_q,
  input logic            rsp_valid
);

  // Assertions sample the asynchronous reset as their disable condition, which is not a
  // synchronous use of the reset in the design.
  /* verilator lint_off SYNCASYNCNET */

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=>
                   cmd_valid && $stable(
    cmd
  ));

  a_done_in_prog :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> in_prog && !cmd_valid);

  a_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n) em_accept |-> req_pend && em_ready);

  a_req_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !req_pend && !ram_rd_q);

  a_rsp_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) em_accept |=> rsp_valid || ram_rd_q);

  a_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_q |-> rsp_valid == 1'b0 ##1
                   rsp_valid);

  a_rsp_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
    em_accept
  ) || $past(
    ram_rd_q
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
