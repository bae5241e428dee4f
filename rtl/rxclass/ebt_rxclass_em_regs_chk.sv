// ebt_rxclass_em_regs_chk: concurrent assertions of ebt_rxclass_em_regs, bound to every
//           instance.
// Function: a command handed to the table stays valid and unchanged until it is taken;
//           the table answers only a command in progress; an exact-match request is taken
//           only while ready.
// Latency:  checker only.
// Handshakes: observes the command and register-request signals.
module ebt_rxclass_em_regs_chk #(
  parameter int unsigned CmdW = 8
) (
  input logic            clk,
  input logic            rst_n,
  input logic            cmd_valid,
  input logic            cmd_ready,
  input logic [CmdW-1:0] cmd,
  input logic            cmd_done,
  input logic            in_prog,
  input logic            em_accept,
  input logic            em_ready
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
  assert property (@(posedge clk) disable iff (!rst_n) em_accept |-> em_ready);

  /* verilator lint_on SYNCASYNCNET */

endmodule
