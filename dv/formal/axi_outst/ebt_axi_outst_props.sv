// ebt_axi_outst_props: properties of ebt_axi_outst (the per-function outstanding counts that
//           function-level reset waits on), proved by SymbiYosys and bound in simulation.
// Function: a reference count per function kept from the ports (up at each issue, down at
//           each last response, the function of a response being that of its ID's issue):
//           every count equals it two cycles later, so it never underflows, overflows or
//           drifts. One clocked expression per property.
// Latency:  checker only; the reference is delayed one cycle more to match the cell.
// Handshakes: observes iss_valid and done_valid.
module ebt_axi_outst_props
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned OutstW   = AXI_ID_W + 1,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned NumIds   = 2 ** AXI_ID_W
) (
  input logic                core_clk,
  input logic                core_rst_n,
  input logic                iss_valid,
  input logic [AXI_ID_W-1:0] iss_id,
  input logic [  FUNC_W-1:0] iss_func,
  input logic                done_valid,
  input logic [AXI_ID_W-1:0] done_id,
  input logic [  OutstW-1:0] outst_cnt [NumFunc]
);

  logic [FuncIdxW-1:0] ref_func  [NumIds];  // function of each ID's last issue
  logic [FuncIdxW-1:0] done_func;
  logic [  OutstW-1:0] ref_cnt   [NumFunc];
  logic [  OutstW-1:0] ref_cnt_d1[NumFunc];

  // A response in the cycle of its ID's reissue belongs to the earlier issue: read first.
  assign done_func = ref_func[done_id];

  always_ff @(posedge core_clk) begin
    if (iss_valid) begin
      ref_func[iss_id] <= iss_func[FuncIdxW-1:0];
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    logic              inc;
    logic              dec;
    logic [OutstW-1:0] cnt;
    logic [OutstW-1:0] exp_cnt;

    assign inc     = iss_valid && (iss_func[FuncIdxW-1:0] == FuncIdxW'(f));
    assign dec     = done_valid && (done_func == FuncIdxW'(f));
    assign cnt     = outst_cnt[f];
    assign exp_cnt = ref_cnt_d1[f];

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        ref_cnt[f]    <= '0;
        ref_cnt_d1[f] <= '0;
      end else begin
        ref_cnt[f]    <= ref_cnt[f] + OutstW'(inc) - OutstW'(dec);
        ref_cnt_d1[f] <= ref_cnt[f];
      end
    end

    p_count :
    assert property (@(posedge core_clk) !core_rst_n || (cnt == exp_cnt));
  end

endmodule
