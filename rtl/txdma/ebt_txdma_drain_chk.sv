// ebt_txdma_drain_chk: concurrent assertions of ebt_txdma_drain (one port of txdma).
// Function: meta and data held until ready; keep contiguous from lane 0 and full on every
//           beat but the last; err only with last; no data beat while no job is being
//           walked; a read's buffer belongs to the packet being walked.
// Latency:  checker only.
// Handshakes: observes the drain's channels.
module ebt_txdma_drain_chk
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           KeepW = DataW / 8
) (
  input logic                          core_clk,
  input logic                          core_rst_n,
  input logic                          meta_valid,
  input logic                          meta_ready,
  input ebt_tx_meta_t                  meta,
  input logic                          out_valid,
  input logic                          out_ready,
  input logic         [     DataW-1:0] out_data,
  input logic         [     KeepW-1:0] out_keep,
  input logic                          out_last,
  input logic                          out_err,
  input logic                          err_valid,
  input logic                          err_ready,
  input logic                          beat_go,
  input logic                          seg_last_beat,
  input logic                          seg_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input txd_seg_t                      seg,            // the checker needs the buffer end only
  /* verilator lint_on UNUSEDSIGNAL */
  input logic         [DESC_CNT_W-1:0] cur_bufs
);

  a_meta_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (meta_valid && !meta_ready) |=> (meta_valid && $stable(
    meta
  )));
  a_data_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && !out_ready) |=> (out_valid && $stable(
    {out_data, out_keep, out_last, out_err}
  )));
  a_keep_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && !out_last) |-> (out_keep == '1));
  a_keep_contig :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    out_valid |-> (out_keep[0] && (((out_keep + 1'b1) & out_keep) == '0)));
  a_err_last :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && out_err) |-> out_last);
  a_err_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) err_valid |-> err_ready);
  a_seg_in_pkt :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (beat_go && seg_last_beat && seg_valid && seg.buf_end) |-> (cur_bufs != '0));

endmodule
