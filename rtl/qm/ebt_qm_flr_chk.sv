// ebt_qm_flr_chk: concurrent assertions of the qm FLR walk, bound to ebt_qm_flr.
// Function: every scrub issued names a queue inside the function's TX or RX range (as the
//           function table had it when the walk began) and below the configuration's queue
//           count; the latched ranges are the table's; scrubs are applied only during a walk
//           and never more than were issued; the done pulse ends a walk.
// Latency:  checker only.
// Handshakes: observes internal signals of ebt_qm_flr.
module ebt_qm_flr_chk
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           IssW    = QID_W + 2
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       take,
  input logic                       flr_op_valid,
  input logic                       flr_op_ready,
  /* verilator lint_off UNUSEDSIGNAL */  // only the key is checked
  input ebt_qm_op_t                 flr_op,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                       scrub_applied,
  input logic                       walk_active,
  input logic          [FUNC_W-1:0] walk_func,
  input logic          [ QID_W-1:0] walk_txq_base,
  input logic          [   QID_W:0] walk_txq_count,
  input logic          [ QID_W-1:0] walk_rxq_base,
  input logic          [   QID_W:0] walk_rxq_count,
  input logic          [  IssW-1:0] issued,
  input logic          [  IssW-1:0] applied,
  input logic                       qm_fm_flr_done,
  input ebt_func_cfg_t              fm_all_func_cfg[NumFunc]
);
  localparam int unsigned FW = ebt_cfg_pkg::idx_w(NumFunc);

  logic             op_rx;
  logic [QID_W+1:0] op_q;
  logic             in_tx;
  logic             in_rx;

  assign op_rx = flr_op.key[QM_KEY_W-1];
  assign op_q = (QID_W + 2)'(flr_op.key[QID_W-1:0]);
  assign in_tx = (op_q >= (QID_W + 2)'(walk_txq_base))
              && (op_q < (QID_W + 2)'(walk_txq_base) + (QID_W + 2)'(walk_txq_count));
  assign in_rx = (op_q >= (QID_W + 2)'(walk_rxq_base))
              && (op_q < (QID_W + 2)'(walk_rxq_base) + (QID_W + 2)'(walk_rxq_count));

  a_walk_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    flr_op_valid |-> walk_active && (op_rx ? in_rx : in_tx)
    && (op_q < (QID_W + 2)'(Cfg.num_txq)) && (flr_op.func == walk_func));
  a_walk_ranges_latched :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    take
  ) |-> (walk_txq_base == fm_all_func_cfg[walk_func[FW-1:0]].txq_base) &&
    (walk_txq_count == fm_all_func_cfg[walk_func[FW-1:0]].txq_count) &&
    (walk_rxq_base == fm_all_func_cfg[walk_func[FW-1:0]].rxq_base) &&
    (walk_rxq_count == fm_all_func_cfg[walk_func[FW-1:0]].rxq_count));
  a_apply_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_applied |-> walk_active && (applied != issued));
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    flr_op_valid && !flr_op_ready |=> flr_op_valid && $stable(
    flr_op.key
  ));
  a_done_ends_walk :
  assert property (@(posedge clk) disable iff (!rst_n) qm_fm_flr_done |-> !walk_active && $past(
    walk_active
  ));
endmodule
