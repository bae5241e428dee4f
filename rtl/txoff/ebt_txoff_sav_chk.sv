// ebt_txoff_sav_chk: concurrent assertions of ebt_txoff_sav, bound to every instance.
// Function: register requests hold until accepted; one request open at a time, answered
//           exactly two cycles after acceptance, writes answered with zero data, never an
//           error; a lookup response changes only SAV_LAT cycles after a lookup of its port,
//           is known, reads zero for a function never written since reset, and two ports
//           looking up one function in one cycle get the same entry.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_txoff_sav_chk
  import ebt_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input logic                        core_clk,
  input logic                        core_rst_n,
  input logic                        regs_sav_req_valid,
  input logic                        regs_sav_req_ready,
  input ebt_reg_req_t                regs_sav_req,
  input logic                        sav_regs_rsp_valid,
  input ebt_reg_rsp_t                sav_regs_rsp,
  input logic                        txoff_sav_req_valid[NumPorts],
  input logic           [FUNC_W-1:0] txoff_sav_req_func [NumPorts],
  input ebt_sav_entry_t              sav_txoff_rsp      [NumPorts]
);
  // Checks start the cycle after reset release.
  logic chk_on;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_on <= 1'b0;
    end else begin
      chk_on <= 1'b1;
    end
  end

  logic reg_take;
  assign reg_take = regs_sav_req_valid && regs_sav_req_ready;

  // Requests accepted minus answers given.
  logic [1:0] reg_open;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reg_open <= '0;
    end else begin
      reg_open <= reg_open + 2'(reg_take) - 2'(sav_regs_rsp_valid);
    end
  end

  // Functions written since reset (any write counts: the check below only uses the others).
  logic [NumFunc-1:0] chk_written;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chk_written <= '0;
    end else if (reg_take && regs_sav_req.wr) begin
      chk_written[regs_sav_req.func[FuncIdxW-1:0]] <= 1'b1;
    end
  end

  a_req_stable :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    regs_sav_req_valid && !regs_sav_req_ready |=> regs_sav_req_valid && $stable(
    regs_sav_req
  ));
  a_rsp_open :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    sav_regs_rsp_valid |-> (reg_open == 2'd1));
  a_one_open :
  assert property (@(posedge core_clk) disable iff (!chk_on) reg_take |-> (reg_open == 2'd0));
  a_rsp_lat :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    reg_take |-> !sav_regs_rsp_valid ##1 !sav_regs_rsp_valid ##1 sav_regs_rsp_valid);
  a_rsp_no_err :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    sav_regs_rsp_valid |-> !sav_regs_rsp.err);
  a_wr_rsp_zero :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    reg_take && regs_sav_req.wr |-> ##2 (sav_regs_rsp.rdata == '0));
  a_rd_unwritten_zero :
  assert property (@(posedge core_clk) disable iff (!chk_on)
    reg_take && !regs_sav_req.wr && !chk_written[regs_sav_req.func[FuncIdxW-1:0]]
    |-> ##2 (sav_regs_rsp.rdata == '0));

  // Per-port copies of the responses and functions as plain vectors for the sampled-value
  // functions.
  ebt_sav_entry_t                rsp_chk [NumPorts];
  logic           [FuncIdxW-1:0] func_chk[NumPorts];
  for (genvar p = 0; p < NumPorts; p++) begin : g_copy
    assign rsp_chk[p]  = sav_txoff_rsp[p];
    assign func_chk[p] = txoff_sav_req_func[p][FuncIdxW-1:0];
  end

  // Lookup requests delayed by SAV_LAT cycles: the cycle in which their answer is due. The
  // delay line is explicit so that every property below compares values of one cycle.
  logic [SAV_LAT-1:0] lk_valid_d[NumPorts];
  logic [SAV_LAT-1:0] lk_zero_d [NumPorts];
  logic [SAV_LAT-1:0] lk_same_d [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    ebt_sav_entry_t rsp_p;
    logic           same_p;
    assign rsp_p = rsp_chk[p];
    // Another port looks up the same function in the same cycle (the next port's copy).
    if (p + 1 < NumPorts) begin : g_pair
      assign same_p = txoff_sav_req_valid[p] && txoff_sav_req_valid[p+1] &&
          (func_chk[p] == func_chk[p+1]);
    end else begin : g_last
      assign same_p = 1'b0;
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        lk_valid_d[p] <= '0;
        lk_zero_d[p]  <= '0;
        lk_same_d[p]  <= '0;
      end else begin
        lk_valid_d[p] <= {lk_valid_d[p][SAV_LAT-2:0], txoff_sav_req_valid[p]};
        lk_zero_d[p] <= {
          lk_zero_d[p][SAV_LAT-2:0], txoff_sav_req_valid[p] && !chk_written[func_chk[p]]
        };
        lk_same_d[p] <= {lk_same_d[p][SAV_LAT-2:0], same_p};
      end
    end

    // The answer of the previous cycle, as a flop (sampled like every other operand).
    ebt_sav_entry_t rsp_prev;
    always_ff @(posedge core_clk) begin
      rsp_prev <= rsp_p;
    end

    a_rsp_hold :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      !lk_valid_d[p][SAV_LAT-1] |-> (rsp_p == rsp_prev));
    a_rsp_known :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      lk_valid_d[p][SAV_LAT-1] |-> !$isunknown(
      rsp_p
    ));
    a_rsp_unwritten_zero :
    assert property (@(posedge core_clk) disable iff (!chk_on)
      lk_zero_d[p][SAV_LAT-1] |-> (rsp_p == '0));
    if (p + 1 < NumPorts) begin : g_agree
      a_ports_agree :
      assert property (@(posedge core_clk) disable iff (!chk_on)
        lk_same_d[p][SAV_LAT-1] |-> (rsp_p == rsp_chk[p+1]));
    end
  end

  // The upper function bits of a smaller configuration are not checked.
  logic unused_bits;
  always_comb begin
    unused_bits = ^regs_sav_req;
    for (int p = 0; p < NumPorts; p++) begin
      unused_bits ^= ^txoff_sav_req_func[p];
    end
  end
endmodule
