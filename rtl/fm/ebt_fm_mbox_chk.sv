// ebt_fm_mbox_chk: concurrent assertions of the mailbox RAM of ebt_fm_mbox, bound to it.
// Function: the clear walk after reset lasts exactly NumFunc x 32 cycles and writes word k
//           in its k-th cycle; while it runs no register request is taken, no scrub pulse
//           comes and no scrub_done is given; a register read of a mailbox word returns zero
//           unless a register write reached that word since reset or its function's last
//           scrub walk.
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_fm_mbox_chk
  import ebt_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned Depth    = NumFunc * 32,
  localparam int unsigned AW       = $clog2(Depth)
) (
  input logic                        core_clk,
  input logic                        core_rst_n,
  input logic                        regs_fm_req_valid,
  input ebt_reg_req_t                regs_fm_req,
  input logic                        in_hit,
  input logic                        in_we,
  input logic         [      AW-1:0] ram_addr,
  input logic                        word_rd_s0,
  input logic         [        31:0] mbox_rdata_s0,
  input logic                        scrub_valid,
  input logic                        scrub_busy,
  input logic                        scrub_done,
  input logic                        init_run,
  input logic         [         4:0] scrub_idx,
  input logic         [FuncIdxW-1:0] scrub_fq
);

  // Cycles since reset, saturating at Depth.
  logic [AW:0] since_rst;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      since_rst <= '0;
    end else if (since_rst != (AW + 1)'(Depth)) begin
      since_rst <= since_rst + 1'b1;
    end
  end

  logic [AW-1:0] walk_addr;
  assign walk_addr = {scrub_fq, scrub_idx};

  a_walk_length :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    init_run == (since_rst < (AW + 1)'(Depth)));
  a_walk_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    init_run |-> scrub_busy && (walk_addr == since_rst[AW-1:0]));
  a_walk_holds :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    init_run |-> !regs_fm_req_valid && !scrub_valid && !scrub_done);

  // Reference: words a register write reached since reset or their last walk write.
  logic [Depth-1:0] written;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      written <= '0;
    end else begin
      if (scrub_busy) begin
        written[walk_addr] <= 1'b0;
      end
      if (in_we) begin
        written[ram_addr] <= 1'b1;
      end
    end
  end

  // Address of the word read by the request now in s0.
  logic [AW-1:0] rd_addr_s0;
  always_ff @(posedge core_clk) begin
    if (in_hit && !regs_fm_req.wr) begin
      rd_addr_s0 <= ram_addr;
    end
  end

  a_reset_value :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    word_rd_s0 && !written[rd_addr_s0] |-> mbox_rdata_s0 == '0);

  // Fields of the request not used by the rules.
  logic unused_req;
  assign unused_req = ^regs_fm_req;
endmodule
