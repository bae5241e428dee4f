// ebt_rxbuf_adm_chk: concurrent assertions of the receive buffer's admission and accounting,
//                    bound to every ebt_rxbuf_adm instance.
// Function: per function and bucket, and for the pool bucket of all functions and the
//           uncommitted cells: no count underflows or wraps in the cycle's charges and
//           releases; releases never exceed charges (a ledger of every charge and release,
//           wider than the count, never goes negative and equals the count); a count just
//           charged does not exceed the limit the decision was made against, however the
//           limit changes later; the uncommitted cells never exceed the buffer.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_rxbuf_adm_chk
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc = Cfg.num_func,
  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned           MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                               Cfg.rx_cell_bytes,
  localparam int unsigned NcW = $clog2(MaxCells + 1),
  localparam int unsigned CntW = $clog2(NumCells + 1),
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned UseW = RXB_CELLS_W
) (
  input logic                clk,
  input logic                rst_n,
  // decisions being applied
  input logic                rsp_valid   [NumPorts],
  input logic                a_admit     [NumPorts],
  input logic                a_bucket    [NumPorts],
  input logic                a_phys      [NumPorts],
  input logic [FuncIdxW-1:0] a_func      [NumPorts],
  // releases and physical returns
  input logic                rel_a_valid,
  input logic [  FUNC_W-1:0] rel_a_func,
  input logic                rel_a_bucket,
  input logic [     NcW-1:0] rel_a_cells,
  input logic                rel_b_valid,
  input logic [  FUNC_W-1:0] rel_b_func,
  input logic                rel_b_bucket,
  input logic [     NcW-1:0] rel_b_cells,
  input logic                rel_c_valid,
  input logic [  FUNC_W-1:0] rel_c_func,
  input logic                rel_c_bucket,
  input logic [     NcW-1:0] rel_c_cells,
  input logic                trim_valid  [NumPorts],
  input logic [     NcW-1:0] trim_cells  [NumPorts],
  input logic                cell_freed,
  // counts and limits
  input logic [    UseW-1:0] used_q      [ NumFunc],
  input logic [    UseW-1:0] used_p      [ NumFunc],
  input logic [    UseW-1:0] pool_used,
  input logic [    CntW-1:0] uncom,
  input logic [    UseW-1:0] quota       [ NumFunc],
  input logic [    UseW-1:0] plimit      [ NumFunc],
  input logic [    UseW-1:0] pool_size
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Ledgers are this wide: far more charges than a simulation makes.
  localparam int unsigned LedW = 40;
  localparam int unsigned WideW = UseW + 2;

  function automatic logic [WideW-1:0] rel_of(logic v, logic [FUNC_W-1:0] rf, logic rb,
                                              logic [NcW-1:0] rc, int unsigned f, logic b,
                                              logic any_func);
    return (v && (any_func || (int'(rf) == f)) && (rb == b)) ? WideW'(rc) : '0;
  endfunction

  // ---------------------------------------------------------------- per function and bucket
  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    logic [WideW-1:0] chg_q;
    logic [WideW-1:0] chg_p;
    logic [WideW-1:0] rel_q;
    logic [WideW-1:0] rel_p;
    always_comb begin
      chg_q = '0;
      chg_p = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (rsp_valid[p] && a_admit[p] && (int'(a_func[p]) == f)) begin
          if (a_bucket[p]) chg_p = chg_p + WideW'(MaxCells);
          else chg_q = chg_q + WideW'(MaxCells);
        end
      end
      rel_q = rel_of(rel_a_valid, rel_a_func, rel_a_bucket, rel_a_cells, f, 1'b0, 1'b0) +
        rel_of(rel_b_valid, rel_b_func, rel_b_bucket, rel_b_cells, f, 1'b0, 1'b0) +
        rel_of(rel_c_valid, rel_c_func, rel_c_bucket, rel_c_cells, f, 1'b0, 1'b0);
      rel_p = rel_of(rel_a_valid, rel_a_func, rel_a_bucket, rel_a_cells, f, 1'b1, 1'b0) +
        rel_of(rel_b_valid, rel_b_func, rel_b_bucket, rel_b_cells, f, 1'b1, 1'b0) +
        rel_of(rel_c_valid, rel_c_func, rel_c_bucket, rel_c_cells, f, 1'b1, 1'b0);
    end

    // The cycle's releases never exceed the count plus the cycle's charges, and the result
    // fits the count.
    a_q_no_underflow :
    assert property (WideW'(used_q[f]) + chg_q >= rel_q);
    a_p_no_underflow :
    assert property (WideW'(used_p[f]) + chg_p >= rel_p);
    a_q_no_wrap :
    assert property (WideW'(used_q[f]) + chg_q - rel_q <= WideW'({UseW{1'b1}}));
    a_p_no_wrap :
    assert property (WideW'(used_p[f]) + chg_p - rel_p <= WideW'({UseW{1'b1}}));

    // Ledger of every charge and release of the bucket since reset.
    logic [LedW-1:0] led_q;
    logic [LedW-1:0] led_p;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        led_q <= '0;
        led_p <= '0;
      end else begin
        led_q <= led_q + LedW'(chg_q) - LedW'(rel_q);
        led_p <= led_p + LedW'(chg_p) - LedW'(rel_p);
      end
    end
    a_q_ledger :
    assert property (!led_q[LedW-1] && (led_q == LedW'(used_q[f])));
    a_p_ledger :
    assert property (!led_p[LedW-1] && (led_p == LedW'(used_p[f])));

    // A count just charged is within the limit of the decision (made the cycle before the
    // charge), even when the limit has been written since. Registered explicitly: a $past
    // of an array element inside a generate loop is not evaluated reliably by the simulator.
    logic            chg_q_d1;
    logic            chg_p_d1;
    logic [UseW-1:0] quota_d1;
    logic [UseW-1:0] quota_d2;
    logic [UseW-1:0] plimit_d1;
    logic [UseW-1:0] plimit_d2;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chg_q_d1 <= 1'b0;
        chg_p_d1 <= 1'b0;
      end else begin
        chg_q_d1 <= (chg_q != '0);
        chg_p_d1 <= (chg_p != '0);
      end
    end
    always_ff @(posedge clk) begin
      quota_d1  <= quota[f];
      quota_d2  <= quota_d1;
      plimit_d1 <= plimit[f];
      plimit_d2 <= plimit_d1;
    end
    a_q_within_limit :
    assert property (chg_q_d1 |-> used_q[f] <= quota_d2);
    a_p_within_limit :
    assert property (chg_p_d1 |-> used_p[f] <= plimit_d2);
  end

  // ---------------------------------------------------------------- pool and physical
  logic [WideW-1:0] pchg;
  logic [WideW-1:0] prel;
  logic [WideW-1:0] uchg;
  logic [WideW-1:0] uret;
  always_comb begin
    pchg = '0;
    uchg = '0;
    uret = WideW'(cell_freed);
    for (int p = 0; p < NumPorts; p++) begin
      if (rsp_valid[p] && a_admit[p]) begin
        if (a_bucket[p]) pchg = pchg + WideW'(MaxCells);
        if (a_phys[p]) uchg = uchg + WideW'(MaxCells);
      end
      if (trim_valid[p]) uret = uret + WideW'(trim_cells[p]);
    end
    prel = rel_of(rel_a_valid, rel_a_func, rel_a_bucket, rel_a_cells, 0, 1'b1, 1'b1) +
      rel_of(rel_b_valid, rel_b_func, rel_b_bucket, rel_b_cells, 0, 1'b1, 1'b1) +
      rel_of(rel_c_valid, rel_c_func, rel_c_bucket, rel_c_cells, 0, 1'b1, 1'b1);
  end

  a_pool_no_underflow :
  assert property (WideW'(pool_used) + pchg >= prel);
  a_pool_no_wrap :
  assert property (WideW'(pool_used) + pchg - prel <= WideW'({UseW{1'b1}}));
  a_uncom_no_underflow :
  assert property (WideW'(uncom) + uret >= uchg);
  a_uncom_bound :
  assert property (WideW'(uncom) + uret - uchg <= WideW'(NumCells));

  logic [LedW-1:0] led_pool;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_pool <= '0;
    end else begin
      led_pool <= led_pool + LedW'(pchg) - LedW'(prel);
    end
  end
  a_pool_ledger :
  assert property (!led_pool[LedW-1] && (led_pool == LedW'(pool_used)));

  logic            pchg_d1;
  logic [UseW-1:0] psize_d1;
  logic [UseW-1:0] psize_d2;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pchg_d1 <= 1'b0;
    end else begin
      pchg_d1 <= (pchg != '0);
    end
  end
  always_ff @(posedge clk) begin
    psize_d1 <= pool_size;
    psize_d2 <= psize_d1;
  end
  a_pool_within_limit :
  assert property (pchg_d1 |-> pool_used <= psize_d2);

endmodule
