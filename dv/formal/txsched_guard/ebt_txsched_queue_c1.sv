// ebt_txsched_queue_c1: ebt_txsched_queue in the Single-25G Compact configuration (Port 0),
// as a top for the proofs of the scheduler's grant conditions and re-grant hold
// (dv/formal/txsched_guard/txsched_guard.sby); not part of the design.
// Function: passes every port through to ebt_txsched_queue with Cfg = CFG_COMPACT; the
//           function table comes in as one packed vector.
// Latency:  that of ebt_txsched_queue. Handshakes: those of ebt_txsched_queue.
module ebt_txsched_queue_c1
  import ebt_pkg::*;
#(
  localparam ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_COMPACT,
  localparam int unsigned           NumFunc = Cfg.num_func,
  localparam int unsigned           FcW     = $bits(ebt_func_cfg_t)
) (
  input  logic                             core_clk,
  input  logic                             core_rst_n,
  // configuration
  input  logic                             qc_valid,
  input  ebt_qcfg_t                        qc,
  // function table, function f in bits [f * FcW +: FcW]
  input  logic           [NumFunc*FcW-1:0] fm_all_func_cfg_flat,
  // availability
  input  logic                             avail_valid,
  output logic                             avail_ready,
  input  ebt_tx_avail_t                    avail,
  // charges and context-free pulses
  input  logic                             charge_valid,
  input  ebt_tx_charge_t                   charge,
  input  logic                             ctx_free,
  // selection
  input  logic                             sel_valid,
  input  logic           [     FUNC_W-1:0] sel_func,
  output logic           [    NumFunc-1:0] pk_ok,
  // grant
  output logic                             gr_valid,
  output logic           [      QID_W-1:0] gr_qid,
  output logic           [     FUNC_W-1:0] gr_func,
  output logic           [    EPOCH_W-1:0] gr_epoch,
  output logic                             gr_probe,
  output logic                             gr_cont,
  output logic                             miss,
  output logic           [            2:0] inflight
);

  ebt_func_cfg_t fm_all_func_cfg[NumFunc];

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      fm_all_func_cfg[f] = fm_all_func_cfg_flat[f*FcW+:FcW];
    end
  end

  ebt_txsched_queue #(
    .Cfg (Cfg),
    .Port(0)
  ) u_queue (
    .core_clk       (core_clk),
    .core_rst_n     (core_rst_n),
    .qc_valid       (qc_valid),
    .qc             (qc),
    .fm_all_func_cfg(fm_all_func_cfg),
    .avail_valid    (avail_valid),
    .avail_ready    (avail_ready),
    .avail          (avail),
    .charge_valid   (charge_valid),
    .charge         (charge),
    .ctx_free       (ctx_free),
    .sel_valid      (sel_valid),
    .sel_func       (sel_func),
    .pk_ok          (pk_ok),
    .gr_valid       (gr_valid),
    .gr_qid         (gr_qid),
    .gr_func        (gr_func),
    .gr_epoch       (gr_epoch),
    .gr_probe       (gr_probe),
    .gr_cont        (gr_cont),
    .miss           (miss),
    .inflight       (inflight)
  );

endmodule
