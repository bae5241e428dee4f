// ebt_rxem: exact-match five-tuple table unit: table (ebt_rxem_table) and its register target
//           (ebt_rxem_regs), beside the classifier.
// Function: rxclass sends each port's lookup key from its p2 register and takes the result
//           in p5; it forwards every exact-match register request (EM_* offsets) and passes
//           the answer back to the register bus. A function's walk busy (its entries being
//           deleted after its function-level reset) goes to rxclass, which reports it to fm.
// Latency:  lookup: key in L (rxclass p3), result valid in L + 2 from this unit's
//           registers (one lookup per cycle per port). Register request: taken from the
//           cycle after its pulse, answered 1 (flop registers, writes) or 2 (operand reads)
//           cycles after it is taken. Walk busy: one cycle after the table's own.
// Handshakes: lk_valid any cycle, no ready; req_valid pulse with one request outstanding,
//           rsp_valid pulse; every output of the unit comes from a register.
module ebt_rxem
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxem_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc  = Cfg.num_func
) (
  input  logic                        core_clk,
  input  logic                        core_rst_n,
  // lookups (rxclass -> rxem) and their results, per port
  input  logic                        rxclass_rxem_lk_valid [NumPorts],
  input  ebt_em_key_t                 rxclass_rxem_lk_key   [NumPorts],
  output logic                        rxem_rxclass_res_valid[NumPorts],
  output logic                        rxem_rxclass_res_hit  [NumPorts],
  output ebt_em_act_t                 rxem_rxclass_res_act  [NumPorts],
  // exact-match register requests forwarded by rxclass, and their answers
  input  logic                        rxclass_rxem_req_valid,
  input  ebt_reg_req_t                rxclass_rxem_req,
  output logic                        rxem_rxclass_rsp_valid,
  output ebt_reg_rsp_t                rxem_rxclass_rsp,
  // function table
  input  ebt_func_cfg_t               fm_all_func_cfg       [ NumFunc],
  // function-level reset: the function's entries are being deleted (walk pending or running)
  output logic          [NumFunc-1:0] rxem_rxclass_walk_busy
);

  if (!cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_rxem: inconsistent configuration");
  end

  logic [NumFunc-1:0] flr_active;

  for (genvar f = 0; f < NumFunc; f++) begin : g_flr
    assign flr_active[f] = fm_all_func_cfg[f].flr_active;
  end

  // ---------------------------------------------------------------------------------------
  // Register target and table
  // ---------------------------------------------------------------------------------------
  logic                                      cmd_valid;
  logic                                      cmd_ready;
  ebt_em_cmd_t                               cmd;
  logic                                      cmd_done;
  ebt_em_rsp_t                               cmd_rsp;
  logic        [ NumFunc-1:0][EM_USED_W-1:0] quota;
  logic        [ NumFunc-1:0][EM_USED_W-1:0] used;
  logic        [NumPorts-1:0]                lk_valid;
  ebt_em_key_t [NumPorts-1:0]                lk_key;
  logic        [NumPorts-1:0]                res_valid;
  logic        [NumPorts-1:0]                res_hit;
  logic        [NumPorts-1:0][EM_SLOT_W-1:0] res_slot;
  ebt_em_act_t [NumPorts-1:0]                res_act;
  logic        [ NumFunc-1:0]                walk_busy;

  ebt_rxem_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .req_valid (rxclass_rxem_req_valid),
    .req_in    (rxclass_rxem_req),
    .rsp_valid (rxem_rxclass_rsp_valid),
    .rsp       (rxem_rxclass_rsp),
    .cmd_valid (cmd_valid),
    .cmd_ready (cmd_ready),
    .cmd       (cmd),
    .cmd_done  (cmd_done),
    .cmd_rsp   (cmd_rsp),
    .quota     (quota),
    .used      (used),
    .flr_active(flr_active)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign lk_valid[p]               = rxclass_rxem_lk_valid[p];
    assign lk_key[p]                 = rxclass_rxem_lk_key[p];
    assign rxem_rxclass_res_valid[p] = res_valid[p];
    assign rxem_rxclass_res_hit[p]   = res_hit[p];
    assign rxem_rxclass_res_act[p]   = res_act[p];
  end

  ebt_rxem_table #(
    .Cfg(Cfg)
  ) u_table (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .lk_valid  (lk_valid),
    .lk_key    (lk_key),
    .res_valid (res_valid),
    .res_hit   (res_hit),
    .res_slot  (res_slot),
    .res_act   (res_act),
    .cmd_valid (cmd_valid),
    .cmd_ready (cmd_ready),
    .cmd       (cmd),
    .cmd_done  (cmd_done),
    .cmd_rsp   (cmd_rsp),
    .quota     (quota),
    .used      (used),
    .flr_active(flr_active),
    .walk_busy (walk_busy)
  );

  // The slot of a hit is counted inside the table; the classifier does not report it.
  logic unused_slot;
  assign unused_slot = ^res_slot;

  // The table's walk busy is high from the cycle flr_active rises; registered here it is
  // high from the next cycle. rxclass ORs it with its RSS scrub busy, which is high from
  // the cycle of the rise for at least the RSS walk, so the function's busy towards fm is
  // high without a gap from the rise until the cycle after the walk's last.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rxem_rxclass_walk_busy <= '0;
    end else begin
      rxem_rxclass_walk_busy <= walk_busy;
    end
  end

  // The function table's other fields belong to other units.
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int unsigned f = 0; f < NumFunc; f++) begin
      unused_cfg = unused_cfg ^ fm_all_func_cfg[f].enable ^ fm_all_func_cfg[f].rx_discard ^
                   (^fm_all_func_cfg[f].stream_id) ^ (^fm_all_func_cfg[f].txq_base) ^
                   (^fm_all_func_cfg[f].txq_count) ^ (^fm_all_func_cfg[f].rxq_base) ^
                   (^fm_all_func_cfg[f].rxq_count);
    end
  end

endmodule
