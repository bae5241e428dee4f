// ebt_axi_outst_fv: formal harness of ebt_axi_outst with the AXI protocol as assumptions.
// Function: two functions; IDs limited to FvIds (the other table entries are never written
//           or read); a response only for an ID with a request outstanding; a reused ID
//           keeps its function while outstanding (the cell's stated rule); at most MaxPerId
//           requests in flight per ID. Reset is low in the first cycle and free afterwards.
// Latency:  as the cell.
// Handshakes: iss and done events are free inputs under the assumptions.
module ebt_axi_outst_fv
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 2,
  parameter  int unsigned FvIds    = 4,
  parameter  int unsigned MaxPerId = 3,
  localparam int unsigned OutstW   = AXI_ID_W + 1,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input logic                core_clk,
  input logic                core_rst_n,
  input logic                iss_valid,
  input logic [AXI_ID_W-1:0] iss_id,
  input logic [  FUNC_W-1:0] iss_func,
  input logic                done_valid,
  input logic [AXI_ID_W-1:0] done_id
);

  logic              fv_first = 1'b1;  // formal harness only: the first cycle
  logic [OutstW-1:0] outst_cnt                                                [NumFunc];
  logic [       1:0] id_open                                                  [  FvIds];
  logic [FUNC_W-1:0] id_func                                                  [  FvIds];
  logic [       1:0] iss_open;
  logic [       1:0] done_open;
  logic [FUNC_W-1:0] iss_prev_func;

  always_ff @(posedge core_clk) begin
    fv_first <= 1'b0;
  end

  assign iss_open      = id_open[iss_id[1:0]];
  assign done_open     = id_open[done_id[1:0]];
  assign iss_prev_func = id_func[iss_id[1:0]];

  // Requests in flight per ID, from the events.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int i = 0; i < FvIds; i++) begin
        id_open[i] <= '0;
      end
    end else begin
      for (int i = 0; i < FvIds; i++) begin
        id_open[i] <= id_open[i] + 2'((iss_valid && (int'(iss_id) == i)))
                      - 2'((done_valid && (int'(done_id) == i)));
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (iss_valid) begin
      id_func[iss_id[1:0]] <= iss_func;
    end
  end

  m_reset_first :
  assume property (@(posedge core_clk) !fv_first || !core_rst_n);
  m_iss_id :
  assume property (@(posedge core_clk) !iss_valid || (int'(iss_id) < FvIds));
  m_done_id :
  assume property (@(posedge core_clk) !done_valid || (int'(done_id) < FvIds));
  m_iss_func :
  assume property (@(posedge core_clk) !iss_valid || (int'(iss_func) < NumFunc));
  m_done_open :
  assume property (@(posedge core_clk) !done_valid || (done_open != '0));
  m_iss_room :
  assume property (@(posedge core_clk) !iss_valid || (iss_open < 2'(MaxPerId)));
  m_iss_same_func :
  assume property (@(posedge core_clk) !iss_valid || (iss_open == '0)
    || (done_valid && (done_id == iss_id) && (iss_open == 2'd1)) || (iss_func == iss_prev_func));

  ebt_axi_outst #(
    .NumFunc(NumFunc)
  ) u_dut (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .iss_valid (iss_valid),
    .iss_id    (iss_id),
    .iss_func  (iss_func),
    .done_valid(done_valid),
    .done_id   (done_id),
    .outst_cnt (outst_cnt)
  );

  ebt_axi_outst_props #(
    .NumFunc(NumFunc)
  ) u_props (
    .core_clk  (core_clk),
    .core_rst_n(core_rst_n),
    .iss_valid (iss_valid),
    .iss_id    (iss_id),
    .iss_func  (iss_func),
    .done_valid(done_valid),
    .done_id   (done_id),
    .outst_cnt (outst_cnt)
  );

endmodule
