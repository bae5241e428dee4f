// ebt_txdma_drain_chk: concurrent assertions of ebt_txdma_drain (one port of txdma).
// Function: meta and data held until ready; a continuation's meta lane is the header length
//           (with the VLAN tag) modulo the beat, every other meta's lane zero; keep is one
//           contiguous run, full on every beat but the first of a continuation and the
//           last; a job's first data beat starts exactly at its meta's lane (keep clear
//           below it); err and flush only with last, never both; a buffer end belongs to
//           the job being walked. A record without ring beats (a dropped buffer) is a buffer
//           end, frees no ring position, is never reported, and its job's last beat carries
//           flush. The end of a failed large send is a last continuation without data; a
//           payload error deferred to a send's end is not reported where it is seen; the end
//           without data reports it only after txoff has taken the end's meta, a disable or
//           scrub of its queue before the end at once. Every report is a push with room.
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
  input logic                          out_flush,
  input logic                          fail_valid,
  input logic                          err_push,
  input logic                          err_room,
  input logic                          qrep_push,
  input logic                          beat_go,
  input logic                          seg_last_beat,
  input logic                          seg_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input txd_seg_t                      seg,            // buffer end and no_beats only
  input txd_beat_t                     pk_beat,        // last, err and flush only
  /* verilator lint_on UNUSEDSIGNAL */
  input logic         [DESC_CNT_W-1:0] cur_bufs,
  input logic                          cur_drop,
  input logic                          cur_rep_due,
  input logic                          rob_free_beat,
  input logic                          pk_valid
);

  localparam int unsigned LaneW = $clog2(KeepW);
  localparam int unsigned Depth = 8;

  logic [KeepW-1:0] keep_low;  // lowest set lane of keep
  logic [LaneW-1:0] exp_lane;  // lane the meta asks for
  logic             meta_data;  // the meta announces data beats

  assign keep_low = out_keep & (~out_keep + 1'b1);
  assign exp_lane  = (meta.seg && !meta.seg_first) ?
                     LaneW'(meta.hdr_len + (meta.vlan_ins ? 9'd4 : 9'd0)) : '0;
  assign meta_data = !meta.flush && !meta.tso_bad && (meta.len != '0);

  // Lanes of the metas whose data has not started, in job order.
  logic [LaneW-1:0] lane_q                                                  [Depth];
  logic [      3:0] lane_wr;
  logic [      3:0] lane_rd;
  logic             in_job;  // a data beat of the current job has been seen

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lane_wr <= '0;
      lane_rd <= '0;
      in_job  <= 1'b0;
    end else begin
      if (meta_valid && meta_ready && meta_data) begin
        lane_q[lane_wr[2:0]] <= exp_lane;
        lane_wr              <= lane_wr + 1'b1;
      end
      if (out_valid && out_ready) begin
        if (!in_job) begin
          lane_rd <= lane_rd + 1'b1;
        end
        in_job <= !out_last;
      end
    end
  end

  a_meta_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (meta_valid && !meta_ready) |=> (meta_valid && $stable(
    meta
  )));
  a_meta_lane :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (meta_valid && !meta.flush) |-> (meta.lane == TXD_LANE_W'(exp_lane)));
  a_data_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && !out_ready) |=> (out_valid && $stable(
    {out_data, out_keep, out_last, out_err, out_flush}
  )));
  a_keep_contig :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    out_valid |-> ((out_keep != '0) && (((out_keep + keep_low) & out_keep) == '0)));
  a_keep_full :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && !out_last) |-> out_keep[KeepW-1]);
  a_keep_mid :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && in_job && !out_last) |-> (out_keep == '1));
  a_first_data_meta :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && !in_job) |-> (lane_wr != lane_rd));
  // The first beat starts at the meta's lane: clear below it, set at it.
  a_first_lane :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && !in_job) |-> (keep_low == (KeepW'(1) << lane_q[lane_rd[2:0]])));
  a_later_lane0 :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && in_job) |-> out_keep[0]);
  a_lane_depth :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    32'(4'(lane_wr - lane_rd)) <= Depth);
  a_err_last :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && out_err) |-> out_last);
  a_flush_last :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && out_flush) |-> (out_last && !out_err));
  a_end_meta :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (meta_valid && meta.seg_end) |->
    (meta.seg && !meta.seg_first && meta.seg_last && (meta.len == '0) && !meta.flush &&
     !meta.tso_bad));
  a_fail_not_reported :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    fail_valid |-> !(err_push && !qrep_push));
  a_err_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) err_push |-> err_room);
  // Outside a beat walk only the end of a failed send reports, and only after txoff has
  // taken its meta (the report, and qm's stop after it, follow the send's end into txoff),
  // or a failed send's pending report made due by its queue's disable or scrub.
  a_end_rep_due :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (err_push && !beat_go) |-> (cur_rep_due || qrep_push));
  a_qrep_one :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) qrep_push |-> !cur_rep_due);
  a_end_rep_after_meta :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $rose(
    cur_rep_due
  ) |-> $past(
    meta_valid && meta_ready && meta.seg_end
  ));
  // A discarded job (flush, refused large send, no bytes) sends nothing to txoff: every last
  // beat closes a job whose meta announced data, so the data jobs announced never fall
  // behind the last beats sent (a flushed job of a reset function queued behind another
  // function's job included).
  logic [5:0] data_owed;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      data_owed <= '0;
    end else begin
      data_owed <= data_owed + 6'(meta_valid && meta_ready && meta_data) -
                   6'(out_valid && out_ready && out_last);
    end
  end

  a_discard_no_data :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (out_valid && out_last) |-> (data_owed != '0));
  a_seg_in_pkt :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (beat_go && seg_last_beat && seg_valid && seg.buf_end) |-> (cur_bufs != '0));

  a_nobeat_buf_end :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (seg_valid && seg.no_beats) |-> seg.buf_end);
  a_nobeat_no_ring :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (beat_go && seg_valid && seg.no_beats) |-> (seg_last_beat && !rob_free_beat));
  a_nobeat_no_report :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (err_push && !cur_rep_due && !qrep_push) |-> !(cur_drop || (seg_valid && seg.no_beats)));
  a_nobeat_last_flush :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (pk_valid && pk_beat.last && (cur_drop || (seg_valid && seg.no_beats))) |->
    (pk_beat.flush && !pk_beat.err));
  a_nobeat_out_last :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (pk_valid && seg_valid && seg.no_beats) |-> pk_beat.last);

  logic unused_data;
  assign unused_data = ^out_data;

endmodule
