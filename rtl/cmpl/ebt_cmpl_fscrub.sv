// ebt_cmpl_fscrub: function scrub of a function-level reset in cmpl (one at a time).
// Function: on fm's scrub pulse, waits until cmpl holds no work of the function: no
//           combining line with its entries (they flush on their own timer; new ones are
//           dropped at w0 while the function is in reset), every interrupt queued up to then
//           has left the MSI engine, and every burst issued up to then has its write
//           response. Then it has the MSI unit clear the function's 16 vectors and answers
//           cmpl_fm_scrub_done.
// Latency:  the flush timer (at most 256 cycles) and the write responses in flight, plus
//           the 16-cycle vector walk.
// Handshakes: fm_all_flr_scrub_valid and cmpl_fm_scrub_done are pulses; vscrub_valid is a
//           pulse answered by the vscrub_done pulse.
module ebt_cmpl_fscrub
  import ebt_pkg::*;
  import ebt_cmpl_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  // request and answer
  input  logic                fm_all_flr_scrub_valid,
  input  logic [  FUNC_W-1:0] fm_all_flr_scrub_func,
  output logic                cmpl_fm_scrub_done,
  // progress of the function's work
  output logic [  FUNC_W-1:0] f_key,
  input  logic                f_open,
  input  logic [CM_SEQ_W-1:0] msia_pushed,
  input  logic [CM_SEQ_W-1:0] msib_pushed,
  input  logic [CM_SEQ_W-1:0] msia_popped,
  input  logic [CM_SEQ_W-1:0] msib_popped,
  input  logic                engine_idle,
  input  logic [CM_SEQ_W-1:0] issue_seq,
  input  logic [CM_SEQ_W-1:0] retire_seq,
  // vector walk in the MSI unit
  output logic                vscrub_valid,
  input  logic                vscrub_done
);

  typedef enum logic [2:0] {
    FX_IDLE = 3'd0,  // no scrub
    FX_LINE = 3'd1,  // wait until no line holds the function's entries
    FX_SNAP = 3'd2,  // note the interrupts queued so far
    FX_MSI  = 3'd3,  // wait until they have left the engine
    FX_RET  = 3'd4,  // wait for the write responses of every burst issued
    FX_VEC  = 3'd5   // vector walk
  } ebt_cmpl_fscrub_state_e;

  ebt_cmpl_fscrub_state_e                fx_state;
  logic                   [CM_SEQ_W-1:0] snap_a;
  logic                   [CM_SEQ_W-1:0] snap_b;
  logic                   [CM_SEQ_W-1:0] snap_seq;
  logic                                  msi_done;
  logic                                  ret_done;
  logic                   [CM_SEQ_W-1:0] ret_dist;

  assign msi_done = (msia_popped == snap_a) && (msib_popped == snap_b) && engine_idle;
  // Every burst up to snap_seq - 1 answered (as in ebt_cmpl_drain).
  assign ret_dist = issue_seq - retire_seq;
  assign ret_done = ((snap_seq - retire_seq) == '0) || ((snap_seq - retire_seq) > ret_dist);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_state <= FX_IDLE;
    end else begin
      case (fx_state)
        FX_IDLE: fx_state <= fm_all_flr_scrub_valid ? FX_LINE : FX_IDLE;
        FX_LINE: fx_state <= f_open ? FX_LINE : FX_SNAP;
        FX_SNAP: fx_state <= FX_MSI;
        FX_MSI:  fx_state <= msi_done ? FX_RET : FX_MSI;
        FX_RET:  fx_state <= ret_done ? FX_VEC : FX_RET;
        FX_VEC:  fx_state <= vscrub_done ? FX_IDLE : FX_VEC;
        default: fx_state <= FX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fm_all_flr_scrub_valid && (fx_state == FX_IDLE)) begin
      f_key <= fm_all_flr_scrub_func;
    end
    if (fx_state == FX_SNAP) begin
      snap_a <= msia_pushed;
      snap_b <= msib_pushed;
    end
    if (fx_state == FX_MSI) begin
      snap_seq <= issue_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vscrub_valid       <= 1'b0;
      cmpl_fm_scrub_done <= 1'b0;
    end else begin
      vscrub_valid       <= (fx_state == FX_RET) && ret_done;
      cmpl_fm_scrub_done <= (fx_state == FX_VEC) && vscrub_done;
    end
  end

endmodule
