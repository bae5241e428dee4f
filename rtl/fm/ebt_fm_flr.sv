// ebt_fm_flr: function-level reset (FLR) sequencer of the function manager, every function
//           at once.
// Function: a request (FN_FLR by the PF, FN_CTRL by the function) of an idle function starts
//           its reset (flr_active at once); one of a function in reset is absorbed. Each
//           function steps on its own through: waiting for qm (round robin), qm's queue
//           scrub walk (one function at a time, in order), drain (its AXI reads and writes
//           outstanding zero, its RX buffer idle, no transmit job of it in flight; or
//           FLR_DRAIN_CYCLES from its stamp on a shared time base, found by a scan of one
//           function per cycle), the function scrub slot (round robin; stats and fm's own
//           walk, one function at a time), cmpl's answer for it (any order) and rxclass'
//           walk, then done (one function per cycle): FN_FLR.done, the timeout flag, the
//           PF's event MSI. flr_walked is high from the end of a function's queue walk to
//           its done (txdma drops that function's buffers not yet read).
// Latency:  request to flr_active: 1 cycle; drain expiry FLR_DRAIN_CYCLES to
//           FLR_DRAIN_CYCLES + NumFunc + 3 cycles after the drain start.
// Handshakes: fm_qm_flr valid/ready (valid only for a function the table shows in reset);
//           qm_fm_flr_done, stats_fm_scrub_done and own_scrub_done are pulses for the walk
//           or slot in progress; cmpl_fm_scrub_done is a pulse naming its function.
module ebt_fm_flr
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned OutstW   = AXI_ID_W + 1
) (
  input  logic                core_clk,
  input  logic                core_rst_n,
  // reset requests from the register decode (at most one per cycle)
  input  logic                flr_req_valid,
  input  logic [FuncIdxW-1:0] flr_req_func,
  // function table as broadcast: flr_active of every function
  input  logic [ NumFunc-1:0] tbl_flr_active,
  // queue scrub (qm)
  output logic                fm_qm_flr_valid,
  input  logic                fm_qm_flr_ready,
  output logic [  FUNC_W-1:0] fm_qm_flr_func,
  input  logic                qm_fm_flr_done,
  // drain conditions
  input  logic [  OutstW-1:0] axi_fm_rd_outst        [NumFunc],
  input  logic [  OutstW-1:0] axi_fm_wr_outst        [NumFunc],
  input  logic [ NumFunc-1:0] rxbuf_fm_idle,
  // a transmit job of the function, granted before its reset, is in flight (any port)
  input  logic [ NumFunc-1:0] tx_busy,
  // rxclass' RSS key and table walk of the function is pending or running
  input  logic [ NumFunc-1:0] rxclass_busy,
  // function scrub
  output logic                fm_all_flr_scrub_valid,
  output logic [  FUNC_W-1:0] fm_all_flr_scrub_func,
  output logic                fm_all_flr_scrub_tmo,
  input  logic                cmpl_fm_scrub_done,
  input  logic [  FUNC_W-1:0] cmpl_fm_scrub_done_func,
  input  logic                stats_fm_scrub_done,
  input  logic                own_scrub_done,
  // state per function
  output logic [ NumFunc-1:0] flr_active,
  output logic [ NumFunc-1:0] flr_busy,
  output logic [ NumFunc-1:0] flr_done,
  output logic [ NumFunc-1:0] flr_timeout,
  output logic [ NumFunc-1:0] flr_walked,
  // end of a reset: event MSI to the PF
  output logic                flr_end_valid,
  output logic [FuncIdxW-1:0] flr_end_func
);

  // Time base: the elapsed time of a drain is the difference of two stamps, exact as long
  // as the expiry is found before the base wraps past the stamp.
  localparam int unsigned TimeW = $clog2(FLR_DRAIN_CYCLES) + 1;

  if (NumFunc < 2) begin : g_bad_func
    $error("ebt_fm_flr: at least two functions");
  end
  if (FLR_DRAIN_CYCLES < 16) begin : g_bad_drain
    $error("ebt_fm_flr: FLR_DRAIN_CYCLES too short");
  end
  if (FLR_DRAIN_CYCLES + NumFunc + 4 >= 2 ** TimeW) begin : g_bad_time
    $error("ebt_fm_flr: time base too narrow for the drain expiry scan");
  end

  // qm hand-over: idle, offering one function, walk of that function in progress.
  typedef enum logic [1:0] {
    QS_IDLE  = 2'd0,
    QS_OFFER = 2'd1,
    QS_WALK  = 2'd2
  } ebt_fm_flr_qstate_e;

  // Per-function steps, one bit per function each (one of them set while in reset).
  logic               [ NumFunc-1:0] act;  // in reset (flr_active)
  logic               [ NumFunc-1:0] qpend;  // waiting for qm
  logic               [ NumFunc-1:0] drn;  // drain wait
  logic               [ NumFunc-1:0] spend;  // drained, waiting for the scrub slot
  logic               [ NumFunc-1:0] slot_ok;  // its scrub slot has ended
  logic               [ NumFunc-1:0] cmpl_ok;  // cmpl has answered its scrub
  logic               [ NumFunc-1:0] tmo;  // its drain has expired
  logic               [   TimeW-1:0] stamp                                                [NumFunc];
  logic               [   TimeW-1:0] now;

  ebt_fm_flr_qstate_e                q_state;
  logic               [FuncIdxW-1:0] q_func;
  logic                              q_grant_valid;
  logic               [FuncIdxW-1:0] q_grant_idx;
  logic                              q_take;  // hand the granted function to the offer
  logic                              q_end;  // qm's walk of q_func has ended

  logic                              slot_busy;
  logic               [FuncIdxW-1:0] slot_func;
  logic                              ack_stats;
  logic                              ack_own;
  logic                              slot_end;
  logic                              s_grant_valid;
  logic               [FuncIdxW-1:0] s_grant_idx;
  logic                              s_take;

  logic               [ NumFunc-1:0] drain_ok;  // registered drain condition per function
  logic               [ NumFunc-1:0] fin_rdy;  // registered: every answer in
  logic                              fin_found;
  logic               [FuncIdxW-1:0] fin_idx;
  logic               [ NumFunc-1:0] fin_hot;

  // Drain expiry scan: p1 reads one function's stamp, p2 compares, p3 applies.
  logic               [FuncIdxW-1:0] scan_ptr;
  logic                              sc1_valid;
  logic               [FuncIdxW-1:0] sc1_func;
  logic               [   TimeW-1:0] sc1_stamp;
  logic                              sc2_valid;
  logic               [FuncIdxW-1:0] sc2_func;
  logic               [   TimeW-1:0] sc_elapsed;
  logic                              expire;  // apply the expiry of sc2_func now

  logic                              req_start;

  assign flr_active = act;
  assign flr_busy   = act;
  assign req_start  = flr_req_valid && !act[flr_req_func];

  // ---------------------------------------------------------------------------------------
  // Time base and expiry scan
  // ---------------------------------------------------------------------------------------
  assign sc_elapsed = now - sc1_stamp;
  assign expire     = sc2_valid && drn[sc2_func];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      now       <= '0;
      scan_ptr  <= '0;
      sc1_valid <= 1'b0;
      sc2_valid <= 1'b0;
    end else begin
      now       <= now + 1'b1;
      scan_ptr  <= (scan_ptr == FuncIdxW'(NumFunc - 1)) ? '0 : scan_ptr + 1'b1;
      sc1_valid <= drn[scan_ptr];
      sc2_valid <= sc1_valid && (sc_elapsed >= TimeW'(FLR_DRAIN_CYCLES));
    end
  end

  always_ff @(posedge core_clk) begin
    sc1_func  <= scan_ptr;
    sc1_stamp <= stamp[scan_ptr];
    sc2_func  <= sc1_func;
  end

  // ---------------------------------------------------------------------------------------
  // qm hand-over: round robin over the functions waiting for qm that the table shows in
  // reset; the grant is registered into the offer.
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumFunc-1:0] q_grant;
  logic [NumFunc-1:0] s_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_rr_arb #(
    .N(NumFunc)
  ) u_qarb (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (qpend & tbl_flr_active),
    .grant_accept(q_take),
    .grant       (q_grant),
    .grant_idx   (q_grant_idx),
    .grant_valid (q_grant_valid)
  );

  assign q_take          = (q_state == QS_IDLE) && q_grant_valid;
  assign q_end           = (q_state == QS_WALK) && qm_fm_flr_done;
  assign fm_qm_flr_valid = (q_state == QS_OFFER);
  assign fm_qm_flr_func  = FUNC_W'(q_func);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      q_state <= QS_IDLE;
    end else begin
      case (q_state)
        QS_IDLE:  if (q_grant_valid) q_state <= QS_OFFER;
        QS_OFFER: if (fm_qm_flr_ready) q_state <= QS_WALK;
        QS_WALK:  if (qm_fm_flr_done) q_state <= QS_IDLE;
        default:  q_state <= QS_IDLE;
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      q_func <= '0;
    end else if (q_take) begin
      q_func <= q_grant_idx;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Drain condition of every function, registered while it drains
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drain_ok <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        drain_ok[f] <= drn[f] && (axi_fm_rd_outst[f] == '0) && (axi_fm_wr_outst[f] == '0)
                    && rxbuf_fm_idle[f] && !tx_busy[f];
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (q_end) begin
      stamp[q_func] <= now;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Function scrub slot: round robin over the drained functions; one pulse per slot; the
  // slot ends with stats' and fm's own acknowledgements.
  // ---------------------------------------------------------------------------------------
  ebt_rr_arb #(
    .N(NumFunc)
  ) u_sarb (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (spend),
    .grant_accept(s_take),
    .grant       (s_grant),
    .grant_idx   (s_grant_idx),
    .grant_valid (s_grant_valid)
  );

  assign s_take   = !slot_busy && s_grant_valid;
  assign slot_end = slot_busy && (ack_stats || stats_fm_scrub_done) && (ack_own || own_scrub_done);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_busy              <= 1'b0;
      ack_stats              <= 1'b0;
      ack_own                <= 1'b0;
      fm_all_flr_scrub_valid <= 1'b0;
    end else begin
      fm_all_flr_scrub_valid <= s_take;
      if (s_take) begin
        slot_busy <= 1'b1;
      end else if (slot_end) begin
        slot_busy <= 1'b0;
      end
      if (!slot_busy || slot_end) begin
        ack_stats <= 1'b0;
        ack_own   <= 1'b0;
      end else begin
        ack_stats <= ack_stats || stats_fm_scrub_done;
        ack_own   <= ack_own || own_scrub_done;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_func            <= '0;
      fm_all_flr_scrub_tmo <= 1'b0;
    end else if (s_take) begin
      slot_func            <= s_grant_idx;
      fm_all_flr_scrub_tmo <= tmo[s_grant_idx];
    end
  end

  assign fm_all_flr_scrub_func = FUNC_W'(slot_func);

  // ---------------------------------------------------------------------------------------
  // Done: one function per cycle among those with every answer in (registered)
  // ---------------------------------------------------------------------------------------
  ebt_prio_enc #(
    .N(NumFunc)
  ) u_fin (
    .req  (fin_rdy),
    .found(fin_found),
    .idx  (fin_idx)
  );

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      fin_hot[f] = fin_found && (fin_idx == FuncIdxW'(f));
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fin_rdy       <= '0;
      flr_end_valid <= 1'b0;
      flr_end_func  <= '0;
    end else begin
      fin_rdy       <= act & slot_ok & cmpl_ok & ~rxclass_busy & ~fin_hot;
      flr_end_valid <= fin_found;
      if (fin_found) begin
        flr_end_func <= fin_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per-function steps
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      act         <= '0;
      qpend       <= '0;
      drn         <= '0;
      spend       <= '0;
      slot_ok     <= '0;
      cmpl_ok     <= '0;
      tmo         <= '0;
      flr_done    <= '0;
      flr_timeout <= '0;
      flr_walked  <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        // Start: a request of an idle function (one in reset absorbs it).
        if (req_start && (flr_req_func == FuncIdxW'(f))) begin
          act[f]   <= 1'b1;
          qpend[f] <= 1'b1;
          tmo[f]   <= 1'b0;
        end
        if (flr_req_valid && (flr_req_func == FuncIdxW'(f))) begin
          flr_done[f] <= 1'b0;
        end
        if (q_take && (q_grant_idx == FuncIdxW'(f))) begin
          qpend[f] <= 1'b0;
        end
        if (q_end && (q_func == FuncIdxW'(f))) begin
          drn[f]        <= 1'b1;
          flr_walked[f] <= 1'b1;
        end
        // Drain end: condition met, or expired (the timeout flag).
        if (drn[f] && drain_ok[f]) begin
          drn[f]   <= 1'b0;
          spend[f] <= 1'b1;
        end else if (expire && (sc2_func == FuncIdxW'(f))) begin
          drn[f]   <= 1'b0;
          spend[f] <= 1'b1;
          tmo[f]   <= 1'b1;
        end
        if (s_take && (s_grant_idx == FuncIdxW'(f))) begin
          spend[f] <= 1'b0;
        end
        if (slot_end && (slot_func == FuncIdxW'(f))) begin
          slot_ok[f] <= 1'b1;
        end
        if (cmpl_fm_scrub_done && (cmpl_fm_scrub_done_func[FuncIdxW-1:0] == FuncIdxW'(f))) begin
          cmpl_ok[f] <= 1'b1;
        end
        if (fin_hot[f]) begin
          act[f]         <= 1'b0;
          slot_ok[f]     <= 1'b0;
          cmpl_ok[f]     <= 1'b0;
          flr_done[f]    <= 1'b1;
          flr_timeout[f] <= tmo[f];
          flr_walked[f]  <= 1'b0;
        end
      end
    end
  end

  // Function bits above the configuration's function count are zero.
  logic unused_func;
  assign unused_func = ^cmpl_fm_scrub_done_func;

endmodule
