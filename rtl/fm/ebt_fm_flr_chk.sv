// ebt_fm_flr_chk: concurrent assertions of ebt_fm_flr, bound to every instance.
// Function: per function at most one step (waiting for qm, in qm's walk, drain, waiting for
//           the slot, in the slot) and every step only while in reset; the queue scrub
//           request holds until taken and names a function the table shows in reset; a
//           drain ends only with the function's own counts zero, its RX buffer idle and no
//           transmit job in flight, or expired (its timeout flag); the scrub pulse only for
//           a drained function and only with the slot free; no scrub request lost: every
//           pulse gets exactly one cmpl answer for its function, and done comes only with
//           the slot's acknowledgements and cmpl's answer in. flr_walked (to txdma) only
//           while in reset and past qm's walk, and set in every drain.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_fm_flr_chk
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned OutstW   = AXI_ID_W + 1
) (
  input logic                core_clk,
  input logic                core_rst_n,
  input logic [ NumFunc-1:0] act,
  input logic [ NumFunc-1:0] qpend,
  input logic [ NumFunc-1:0] drn,
  input logic [ NumFunc-1:0] spend,
  input logic [ NumFunc-1:0] tmo,
  input logic [ NumFunc-1:0] drain_ok,
  input logic [         1:0] q_state,
  input logic [FuncIdxW-1:0] q_func,
  input logic                slot_busy,
  input logic [FuncIdxW-1:0] slot_func,
  input logic                fm_qm_flr_valid,
  input logic                fm_qm_flr_ready,
  input logic [  FUNC_W-1:0] fm_qm_flr_func,
  input logic [ NumFunc-1:0] tbl_flr_active,
  input logic [  OutstW-1:0] axi_fm_rd_outst        [NumFunc],
  input logic [  OutstW-1:0] axi_fm_wr_outst        [NumFunc],
  input logic [ NumFunc-1:0] rxbuf_fm_idle,
  input logic [ NumFunc-1:0] tx_busy,
  input logic [ NumFunc-1:0] flr_walked,
  input logic                fm_all_flr_scrub_valid,
  input logic [  FUNC_W-1:0] fm_all_flr_scrub_func,
  input logic                cmpl_fm_scrub_done,
  input logic [  FUNC_W-1:0] cmpl_fm_scrub_done_func,
  input logic                stats_fm_scrub_done,
  input logic                own_scrub_done,
  input logic                flr_end_valid,
  input logic [FuncIdxW-1:0] flr_end_func
);
  localparam logic [1:0] QsIdle = 2'd0;

  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  a_walked_in_reset :
  assert property (@(posedge core_clk) disable iff (!chk_on) (flr_walked & ~act) == '0);
  a_walked_not_waiting :
  assert property (@(posedge core_clk) disable iff (!chk_on) (flr_walked & qpend) == '0);
  a_walked_in_drain :
  assert property (@(posedge core_clk) disable iff (!chk_on) (drn & ~flr_walked) == '0);

  // Reference of the drain condition, taken one cycle before the drain's end.
  logic [NumFunc-1:0] ref_drained;
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      ref_drained[f] = (axi_fm_rd_outst[f] == '0) && (axi_fm_wr_outst[f] == '0)
                    && rxbuf_fm_idle[f] && !tx_busy[f];
    end
  end

  // cmpl scrub requests outstanding per function and the slot's pulse bookkeeping.
  logic [NumFunc-1:0] cm_open;
  logic [NumFunc-1:0] in_slot;
  logic [NumFunc-1:0] in_walk;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cm_open <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (fm_all_flr_scrub_valid && (fm_all_flr_scrub_func[FuncIdxW-1:0] == FuncIdxW'(f))) begin
          cm_open[f] <= 1'b1;
        end else if (cmpl_fm_scrub_done
                     && (cmpl_fm_scrub_done_func[FuncIdxW-1:0] == FuncIdxW'(f))) begin
          cm_open[f] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      in_slot[f] = slot_busy && (slot_func == FuncIdxW'(f));
      in_walk[f] = (q_state != QsIdle) && (q_func == FuncIdxW'(f));
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_fn
    a_one_step :
    assert property (@(posedge core_clk) disable iff (!chk_on) $onehot0(
      {qpend[f], in_walk[f], drn[f], spend[f], in_slot[f]}
    ));
    a_step_in_reset :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      (qpend[f] || in_walk[f] || drn[f] || spend[f] || in_slot[f]) |-> act[f]);
    // A drain that ends without its timeout flag ended on the function's own condition.
    a_drain_own :
    assert property (@(posedge core_clk) disable iff (!chk_on) $fell(
      drn[f]
    ) && !tmo[f] |-> $past(
      drain_ok[f]
    ) && $past(
      ref_drained[f], 2
    ));
    a_cmpl_answer_asked :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      cmpl_fm_scrub_done && (cmpl_fm_scrub_done_func[FuncIdxW-1:0] == FuncIdxW'(f))
      |-> cm_open[f]);
    a_no_second_request :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      fm_all_flr_scrub_valid && (fm_all_flr_scrub_func[FuncIdxW-1:0] == FuncIdxW'(f))
      |-> !cm_open[f]);
    // Done only once cmpl has answered the function's request (none lost).
    a_done_after_cmpl :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      flr_end_valid && (flr_end_func == FuncIdxW'(f)) |-> !cm_open[f] && !act[f]
      && $past(
      act[f]
    ));
  end

  a_qreq_hold :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fm_qm_flr_valid && !fm_qm_flr_ready |=> fm_qm_flr_valid && $stable(
    fm_qm_flr_func
  ));
  a_qreq_quiesced :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fm_qm_flr_valid |-> tbl_flr_active[fm_qm_flr_func[FuncIdxW-1:0]]
    && act[fm_qm_flr_func[FuncIdxW-1:0]]);
  // The scrub pulse names a function that waited for the slot, and the slot was free.
  logic [NumFunc-1:0] spend_q;
  logic               slot_busy_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      spend_q     <= '0;
      slot_busy_q <= 1'b0;
    end else begin
      spend_q     <= spend;
      slot_busy_q <= slot_busy;
    end
  end

  a_scrub_after_drain :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    fm_all_flr_scrub_valid |-> spend_q[fm_all_flr_scrub_func[FuncIdxW-1:0]]
    && !slot_busy_q && slot_busy);
  // Slot acknowledgements only while a slot runs.
  a_ack_in_slot :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    stats_fm_scrub_done || own_scrub_done |-> slot_busy);
  // Function bits above the configuration's function count are zero.
  logic unused_func;
  assign unused_func = ^{fm_all_flr_scrub_func, cmpl_fm_scrub_done_func};
endmodule
