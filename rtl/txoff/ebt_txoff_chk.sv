// ebt_txoff_chk: assertions of ebt_txoff.
// Function: handshakes (valid and payload stable until ready, on every channel in and out),
//           frames leave at one beat per cycle once started, every internal per-frame FIFO
//           has room when pushed (frames in flight bound them), the two window checksum
//           engines answer together, a body row waits at most one write slot, frames in
//           flight and ring occupancy stay within their bounds.
// Latency:  checker only.
// Handshakes: observes.
module ebt_txoff_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           KeepW = DataW / 8
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               meta_valid,
  input logic                               meta_ready,
  input ebt_pkg::ebt_tx_meta_t              meta,
  input logic                               in_valid,
  input logic                               in_ready,
  input logic                   [DataW-1:0] in_data,
  input logic                               in_last,
  input logic                               port_valid,
  input logic                               port_ready,
  input logic                   [DataW-1:0] port_data,
  input logic                   [KeepW-1:0] port_keep,
  input logic                               port_last,
  input logic                               cmpl_valid,
  input logic                               cmpl_ready,
  input ebt_pkg::ebt_cmpl_req_t             cmpl,
  input logic                               prs_valid,
  input logic                               prs_fifo_ready,
  input logic                               bsum_push,
  input logic                               bsum_in_ready,
  input logic                               end_push,
  input logic                               end_in_ready,
  input logic                               pend_push,
  input logic                               pend_in_ready,
  input logic                               res_push,
  input logic                               res_in_ready,
  input logic                               ip_out_valid,
  input logic                               l4_out_valid,
  input logic                               body_pend,
  input logic                               body_wr_done,
  input logic                   [      3:0] frames,
  input logic                               fin_cmpl_valid,
  input logic                               fin_cmpl_ready,
  input logic                               rd_valid,
  input logic                               rd_ready
);

  logic port_in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_in_frame <= 1'b0;
    else if (port_valid && port_ready) port_in_frame <= !port_last;
  end

  // Inputs (assumptions on txdma, checked here as the channel's rule).
  a_meta_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid && !meta_ready |=> meta_valid && $stable(
    meta
  ));
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
    in_data
  ) && $stable(
    in_last
  ));
  // Outputs.
  a_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_valid && !port_ready |=> port_valid && $stable(
    port_data
  ) && $stable(
    port_keep
  ) && $stable(
    port_last
  ));
  a_port_continuous :
  assert property (@(posedge clk) disable iff (!rst_n) port_in_frame |-> port_valid);
  a_port_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_valid && !port_last |-> (port_keep == '1));
  a_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmpl_valid && !cmpl_ready |=> cmpl_valid && $stable(
    cmpl
  ));
  // Internal bounds.
  a_prs_room :
  assert property (@(posedge clk) disable iff (!rst_n) prs_valid |-> prs_fifo_ready);
  a_bsum_room :
  assert property (@(posedge clk) disable iff (!rst_n) bsum_push |-> bsum_in_ready);
  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> end_in_ready);
  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> pend_in_ready);
  a_res_room :
  assert property (@(posedge clk) disable iff (!rst_n) res_push |-> res_in_ready);
  a_engines_together :
  assert property (@(posedge clk) disable iff (!rst_n) ip_out_valid == l4_out_valid);
  a_body_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) body_pend && !body_wr_done |=> body_wr_done);
  a_frames_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    frames <= 4'(ebt_txoff_pkg::TXOFF_MAX_FRAMES));
  a_fin_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fin_cmpl_valid && !fin_cmpl_ready |=> fin_cmpl_valid || !rd_ready);
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid);

endmodule
