// ebt_fm_flr: function-level reset (FLR) sequencer of the function manager, one at a time.
// Function: requests (FN_FLR by the PF, FN_CTRL by the function) set a pending bit; a request
//           of a function already pending or in reset is absorbed. A priority encoder picks
//           the lowest pending function; the sequence is quiesce (flr_active), queue scrub
//           through qm, drain wait (the function's AXI reads and writes outstanding zero, no
//           transmit job of it in flight, its RX buffer idle, at most FLR_DRAIN_CYCLES),
//           function scrub (pulse to cmpl, stats and fm itself; wait for the three
//           acknowledgements), done. Done sets
//           FN_FLR.done, records the timeout and raises the PF's event MSI.
// Latency:  request to flr_active: 2 cycles when idle; the rest is set by the answers.
// Handshakes: fm_qm_flr valid/ready (valid only once the function table shows flr_active);
//           qm_fm_flr_done, cmpl_fm_scrub_done, stats_fm_scrub_done and own_scrub_done are
//           pulses, each expected once per reset.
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
  // function table as broadcast (flr_active of the function in reset)
  input  logic                tbl_flr_active,
  // queue scrub (qm)
  output logic                fm_qm_flr_valid,
  input  logic                fm_qm_flr_ready,
  output logic [  FUNC_W-1:0] fm_qm_flr_func,
  input  logic                qm_fm_flr_done,
  // drain conditions
  input  logic [  OutstW-1:0] axi_fm_rd_outst       [NumFunc],
  input  logic [  OutstW-1:0] axi_fm_wr_outst       [NumFunc],
  input  logic [ NumFunc-1:0] rxbuf_fm_idle,
  // a transmit job of the function in reset is in flight (txsched, every port)
  input  logic                tx_busy,
  // function scrub
  output logic                fm_all_flr_scrub_valid,
  output logic [  FUNC_W-1:0] fm_all_flr_scrub_func,
  input  logic                cmpl_fm_scrub_done,
  input  logic                stats_fm_scrub_done,
  input  logic                own_scrub_done,
  // state per function
  output logic [ NumFunc-1:0] flr_active,
  output logic [ NumFunc-1:0] flr_busy,
  output logic [ NumFunc-1:0] flr_done,
  output logic [ NumFunc-1:0] flr_timeout,
  // end of a reset: event MSI to the PF
  output logic                flr_end_valid,
  output logic [FuncIdxW-1:0] flr_cur
);

  localparam int unsigned DrainW = $clog2(FLR_DRAIN_CYCLES + 1);

  if (NumFunc < 2) begin : g_bad_func
    $error("ebt_fm_flr: at least two functions");
  end
  if (FLR_DRAIN_CYCLES < 16) begin : g_bad_drain
    $error("ebt_fm_flr: FLR_DRAIN_CYCLES too short");
  end

  // One-hot sequence state (bit index = step).
  typedef enum logic [5:0] {
    FS_IDLE  = 6'b000001,  // no reset in progress
    FS_QREQ  = 6'b000010,  // ask qm to scrub the function's queues
    FS_QWAIT = 6'b000100,  // wait for qm's last scrub push
    FS_DRAIN = 6'b001000,  // wait for the AXI and RX buffer drain, bounded
    FS_SCRUB = 6'b010000,  // function scrub pulse sent; collect the acknowledgements
    FS_DONE  = 6'b100000   // set done, end flr_active, event MSI to the PF
  } ebt_fm_flr_state_e;

  ebt_fm_flr_state_e                state;
  ebt_fm_flr_state_e                state_next;
  logic              [ NumFunc-1:0] pend;
  logic                             pick_found;
  logic              [FuncIdxW-1:0] pick_idx;
  logic                             start;
  logic              [  DrainW-1:0] drain_cnt;
  logic                             drain_ok_s0;
  logic                             drain_expired;
  logic                             ack_cmpl;
  logic                             ack_stats;
  logic                             ack_own;
  logic                             acks_all;
  logic                             req_absorb;

  ebt_prio_enc #(
    .N(NumFunc)
  ) u_pick (
    .req  (pend),
    .found(pick_found),
    .idx  (pick_idx)
  );

  assign start = (state == FS_IDLE) && pick_found;
  // A request of the function in reset is absorbed like one already pending.
  assign req_absorb = (state != FS_IDLE) && (flr_cur == flr_req_func);

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  assign acks_all      = (ack_cmpl || cmpl_fm_scrub_done) && (ack_stats || stats_fm_scrub_done)
                      && (ack_own || own_scrub_done);
  assign drain_expired = (drain_cnt == DrainW'(FLR_DRAIN_CYCLES));

  always_comb begin
    state_next = state;
    case (state)
      FS_IDLE:  if (pick_found) state_next = FS_QREQ;
      FS_QREQ:  if (fm_qm_flr_valid && fm_qm_flr_ready) state_next = FS_QWAIT;
      FS_QWAIT: if (qm_fm_flr_done) state_next = FS_DRAIN;
      FS_DRAIN: if (drain_ok_s0 || drain_expired) state_next = FS_SCRUB;
      FS_SCRUB: if (acks_all) state_next = FS_DONE;
      FS_DONE:  state_next = FS_IDLE;
      default:  state_next = FS_IDLE;
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state <= FS_IDLE;
    end else begin
      state <= state_next;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flr_cur <= '0;
    end else if (start) begin
      flr_cur <= pick_idx;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pending, done and timeout bits per function
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pend        <= '0;
      flr_done    <= '0;
      flr_timeout <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        // A request in the cycle its function is picked is absorbed by that reset.
        if (start && (pick_idx == FuncIdxW'(f))) begin
          pend[f] <= 1'b0;
        end else if (flr_req_valid && (flr_req_func == FuncIdxW'(f)) && !req_absorb) begin
          pend[f] <= 1'b1;
        end
        if (flr_req_valid && (flr_req_func == FuncIdxW'(f))) begin
          flr_done[f] <= 1'b0;
        end
        if ((state == FS_DONE) && (flr_cur == FuncIdxW'(f))) begin
          flr_done[f]    <= 1'b1;
          flr_timeout[f] <= drain_expired;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      flr_active[f] = (state != FS_IDLE) && (flr_cur == FuncIdxW'(f));
    end
  end

  assign flr_busy        = pend | flr_active;
  assign flr_end_valid   = (state == FS_DONE);

  // ---------------------------------------------------------------------------------------
  // Queue scrub request: only once the broadcast table shows the function in reset, so
  // that qm drops the function's doorbells before its walk begins.
  // ---------------------------------------------------------------------------------------
  assign fm_qm_flr_valid = (state == FS_QREQ) && tbl_flr_active;
  assign fm_qm_flr_func  = FUNC_W'(flr_cur);

  // ---------------------------------------------------------------------------------------
  // Drain wait: the counts are read through one register stage (a 64-way mux)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drain_ok_s0 <= 1'b0;
    end else begin
      drain_ok_s0 <= (state == FS_DRAIN) && (axi_fm_rd_outst[flr_cur] == '0)
                  && (axi_fm_wr_outst[flr_cur] == '0) && rxbuf_fm_idle[flr_cur] && !tx_busy;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      drain_cnt <= '0;
    end else if (state == FS_QWAIT) begin
      drain_cnt <= '0;
    end else if ((state == FS_DRAIN) && !drain_expired) begin
      drain_cnt <= drain_cnt + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Function scrub: one pulse on entry, acknowledgements collected
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fm_all_flr_scrub_valid <= 1'b0;
    end else begin
      fm_all_flr_scrub_valid <= (state == FS_DRAIN) && (state_next == FS_SCRUB);
    end
  end

  assign fm_all_flr_scrub_func = FUNC_W'(flr_cur);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ack_cmpl  <= 1'b0;
      ack_stats <= 1'b0;
      ack_own   <= 1'b0;
    end else if (state != FS_SCRUB) begin
      ack_cmpl  <= 1'b0;
      ack_stats <= 1'b0;
      ack_own   <= 1'b0;
    end else begin
      ack_cmpl  <= ack_cmpl || cmpl_fm_scrub_done;
      ack_stats <= ack_stats || stats_fm_scrub_done;
      ack_own   <= ack_own || own_scrub_done;
    end
  end

endmodule
