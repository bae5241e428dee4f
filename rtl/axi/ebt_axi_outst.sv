// ebt_axi_outst: per-function outstanding transaction counts of one AXI direction.
// Function: a 256-entry flop table records the function of every issued AXI ID; a count per
//           function goes up when a request is issued and down when its last response (RLAST
//           beat or B) returns. Same-ID requests in flight must belong to one function (a
//           reused ID overwrites its entry with the same value; the checker asserts it).
// Latency:  issue to count + 1: 2 cycles; response to count - 1: 2 cycles after the response
//           input. A count is therefore conservative (never below the true figure).
// Handshakes: iss_valid and done_valid are single-cycle events, no back-pressure.
module ebt_axi_outst
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned OutstW   = AXI_ID_W + 1,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned NumIds   = 2 ** AXI_ID_W
) (
  input  logic                core_clk,
  input  logic                core_rst_n,
  // request issued on the manager port
  input  logic                iss_valid,
  input  logic [AXI_ID_W-1:0] iss_id,
  input  logic [  FUNC_W-1:0] iss_func,
  // last response of a request returned
  input  logic                done_valid,
  input  logic [AXI_ID_W-1:0] done_id,
  // counts per function
  output logic [  OutstW-1:0] outst_cnt [NumFunc]
);

  if (NumFunc < 2) begin : g_bad_func
    $error("ebt_axi_outst: at least two functions");
  end

  // ID to function table. Written at issue; the response of an ID can only be looked up a
  // cycle or more after its issue, so the lookup never sees the entry being written.
  logic [FuncIdxW-1:0] id_func[NumIds];

  always_ff @(posedge core_clk) begin
    if (iss_valid) begin
      id_func[iss_id] <= iss_func[FuncIdxW-1:0];
    end
  end

  // Events registered once before the counters (table read and decode in the first stage).
  logic                inc_valid_s1;
  logic [FuncIdxW-1:0] inc_func_s1;
  logic                dec_valid_s1;
  logic [FuncIdxW-1:0] dec_func_s1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      inc_valid_s1 <= 1'b0;
      dec_valid_s1 <= 1'b0;
    end else begin
      inc_valid_s1 <= iss_valid;
      dec_valid_s1 <= done_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (iss_valid) begin
      inc_func_s1 <= iss_func[FuncIdxW-1:0];
    end
    if (done_valid) begin
      dec_func_s1 <= id_func[done_id];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int f = 0; f < NumFunc; f++) begin
        outst_cnt[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (inc_valid_s1 && (inc_func_s1 == FuncIdxW'(f))
            && !(dec_valid_s1 && (dec_func_s1 == FuncIdxW'(f)))) begin
          outst_cnt[f] <= outst_cnt[f] + 1'b1;
        end else if (dec_valid_s1 && (dec_func_s1 == FuncIdxW'(f))
                     && !(inc_valid_s1 && (inc_func_s1 == FuncIdxW'(f)))) begin
          outst_cnt[f] <= outst_cnt[f] - 1'b1;
        end
      end
    end
  end

  // Function numbers above the table width are not used (checked on the client requests).
  logic unused_func;
  assign unused_func = ^iss_func;

endmodule
