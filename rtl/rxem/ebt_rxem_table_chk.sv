// ebt_rxem_table_chk: concurrent assertions of ebt_rxem_table, bound to every instance.
// Function: a lookup's result comes two cycles after it; a command is taken only while
//           ready and answered by one done pulse; no command is answered while a walk runs;
//           no function holds more entries than the table has.
// Latency:  checker only.
// Handshakes: observes the lookup, command and walk signals.
module ebt_rxem_table_chk #(
  parameter int unsigned NumPorts = 2,
  parameter int unsigned NumFunc  = 64,
  parameter int unsigned Slots    = 2056,
  parameter int unsigned UsedW    = 12
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [NumPorts-1:0]            lk_valid,
  input logic [NumPorts-1:0]            res_valid,
  input logic                           cmd_valid,
  input logic                           cmd_ready,
  input logic                           cmd_done,
  input logic [ NumFunc-1:0]            walk_set_q,
  input logic [ NumFunc-1:0][UsedW-1:0] used
);

  // Assertions sample the asynchronous reset as their disable condition, which is not a
  // synchronous use of the reset in the design.
  /* verilator lint_off SYNCASYNCNET */

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 (res_valid == $past(lk_valid, 2)));

  a_cmd_taken_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |=> !cmd_ready);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |=> !cmd_done);

  a_walk_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) !((walk_set_q != '0) && (cmd_done ||
                                                                                cmd_ready)));

  for (genvar f = 0; f < NumFunc; f++) begin : g_used
    a_used_max :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(used[f]) <= Slots);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
