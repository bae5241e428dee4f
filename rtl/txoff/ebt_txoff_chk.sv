// ebt_txoff_chk: assertions of ebt_txoff.
// Function: handshakes (valid and payload stable until ready, on every channel in and out),
//           frames leave at one beat per cycle once started, every internal per-frame FIFO
//           has room when pushed (frames in flight bound them), the four window checksum
//           engines answer together with the frame's delayed parse result (a shared outer
//           and inner IPv4 header engine sums each part in its own beats), a segment's
//           rewritten fields are there with its decision and sums, inner checksums
//           only in a frame parsed as a tunnel, a body row waits at most one write slot,
//           frames in flight and ring occupancy stay within their bounds; large sends: template
//           reads only of a live context, a continuation's lane right after its header,
//           one completion per send, at its last job (the end of a failed send completes it
//           with a failure status), a failure reported to txdma only by a first segment that
//           does not end its send, no completion for a job flushed after its meta (flush only
//           with the last beat, never with err), never more credits than jobs; source
//           address check: the answer is there when a frame's first beat needs it, its FIFO
//           has room.
// Latency:  checker only.
// Handshakes: observes.
module ebt_txoff_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg     = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW   = Cfg.data_w,
  localparam int unsigned           KeepW   = DataW / 8,
  localparam int unsigned           NumCtx  = Cfg.tso_ctx,
  localparam int unsigned           CtxIdxW = ebt_cfg_pkg::idx_w(NumCtx)
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 meta_valid,
  input logic                                 meta_ready,
  input ebt_pkg::ebt_tx_meta_t                meta,
  input logic                                 in_valid,
  input logic                                 in_ready,
  input logic                   [  DataW-1:0] in_data,
  input logic                                 in_last,
  input logic                   [  KeepW-1:0] in_keep,
  input logic                                 in_err,
  input logic                                 in_flush,
  input logic                                 in_vlan_ins,     // the beat's job inserts a tag
  input logic                                 port_valid,
  input logic                                 port_ready,
  input logic                   [  DataW-1:0] port_data,
  input logic                   [  KeepW-1:0] port_keep,
  input logic                                 port_last,
  input logic                                 cmpl_valid,
  input logic                                 cmpl_ready,
  input ebt_pkg::ebt_cmpl_req_t               cmpl,
  input logic                                 al_valid,
  input logic                                 bsum_push,
  input logic                                 bsum_in_ready,
  input logic                                 end_push,
  input logic                                 end_in_ready,
  input logic                                 res_push,
  input logic                                 res_in_ready,
  input logic                                 dec_push,
  input logic                                 dec_in_ready,
  input logic                                 sv_push,
  input logic                                 sv_in_ready,
  input logic                                 sv_head_valid,
  input logic                                 ip_out_valid,
  input logic                                 l4_out_valid,
  input logic                                 iip_out_valid,
  input logic                                 il4_out_valid,
  input logic                                 ip_split_bad,
  input logic                                 ip_part_bad,
  // window result to the finalize stage: tunnel and inner insertion flags
  input logic                                 wres_valid,
  input logic                                 wres_tun,
  input logic                                 wres_inner,
  input logic                                 body_pend,
  input logic                                 body_wr_done,
  input logic                   [        3:0] frames,
  input logic                                 fin_cmpl_valid,
  input logic                                 fin_cmpl_ready,
  input logic                                 rd_valid,
  input logic                                 rd_ready,
  // large sends
  input logic                                 meta_fire,
  input logic                                 credit,
  input logic                                 tpl_rd_en,
  input logic                                 in_busy,
  input logic                                 in_inj,
  input logic                                 meta_inj,
  input logic                   [CtxIdxW-1:0] meta_ctx,
  input logic                   [ NumCtx-1:0] ctx_live,
  input logic                                 c_adv,
  input logic                                 c_seg,
  input logic                                 c_first,
  input logic                   [CtxIdxW-1:0] c_ctx,
  input logic                                 c_cmpl,
  input logic                                 c_last,
  input logic                                 c_seg_end,
  input logic                                 c_flush,
  input logic                                 c_silent,
  input logic                                 c_ok,
  input logic                                 fail_valid,
  // source address check
  input logic                                 sav_push,
  input logic                                 sav_in_ready,
  input logic                                 sav_wait,
  input logic                                 sav_head_valid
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
  // A job that inserts a tag (a packet or a first segment) has keep contiguous from lane 0:
  // the input stage tells the extra beat from one keep bit.
  a_in_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_vlan_ins |-> ((in_keep & (in_keep + 1'b1)) == '0));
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
  // The parse result, delayed, meets its frame's sums.
  a_prs_meets_sums :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid == ip_out_valid);
  a_bsum_room :
  assert property (@(posedge clk) disable iff (!rst_n) bsum_push |-> bsum_in_ready);
  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> end_in_ready);
  a_res_room :
  assert property (@(posedge clk) disable iff (!rst_n) res_push |-> res_in_ready);
  a_dec_room :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push |-> dec_in_ready);
  a_sv_room :
  assert property (@(posedge clk) disable iff (!rst_n) sv_push |-> sv_in_ready);
  // A segment's rewritten fields are at their FIFO's output when its decision and sums are.
  a_sv_with_dec :
  assert property (@(posedge clk) disable iff (!rst_n) sv_head_valid);
  a_engines_together :
  assert property (@(posedge clk) disable iff (!rst_n) ip_out_valid == l4_out_valid);
  // A shared outer and inner IPv4 header engine: each part's bytes only in its own beats,
  // and a frame's first-part result taken before the next.
  a_ip_split :
  assert property (@(posedge clk) disable iff (!rst_n) !ip_split_bad && !ip_part_bad);
  a_inner_engines_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ip_out_valid == iip_out_valid) && (ip_out_valid == il4_out_valid));
  // An inner checksum or the outer zero is written only into a frame parsed as a tunnel.
  a_inner_only_tunnel :
  assert property (@(posedge clk) disable iff (!rst_n) wres_valid && wres_inner |-> wres_tun);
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

  // Large sends.
  localparam int unsigned BeatBytes = DataW / 8;

  logic [NumCtx-1:0] send_done;  // the context's send has had its completion
  logic [      31:0] jobs_in;
  logic [      31:0] credits_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_done   <= '0;
      jobs_in     <= '0;
      credits_out <= '0;
    end else begin
      if (c_adv && c_seg) begin
        if (c_first) send_done[c_ctx] <= c_cmpl;
        else if (c_cmpl) send_done[c_ctx] <= 1'b1;
      end
      jobs_in     <= jobs_in + 32'(meta_fire);
      credits_out <= credits_out + 32'(credit);
    end
  end

  // Template reads only for a continuation that found its context live at its meta.
  a_tpl_job :
  assert property (@(posedge clk) disable iff (!rst_n) tpl_rd_en |-> in_busy && in_inj);
  a_inj_live :
  assert property (@(posedge clk) disable iff (!rst_n) meta_inj |-> ctx_live[meta_ctx]);
  a_cont_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_fire && meta.seg && !meta.seg_first && !meta.flush && !meta.tso_bad
    |-> (32'(meta.lane) == (32'(meta.hdr_len) + (meta.vlan_ins ? 32'd4 : 32'd0)) % BeatBytes));
  a_in_flush_last :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_flush |-> in_last && !in_err);
  a_cmpl_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) c_adv && c_seg && c_cmpl |-> c_last);
  a_end_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_adv && c_seg_end && !c_silent |-> c_last && c_cmpl && !c_ok);
  a_flush_no_cmpl :
  assert property (@(posedge clk) disable iff (!rst_n) c_adv && c_flush |-> !c_cmpl);
  a_fail_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    fail_valid |-> c_adv && c_seg && c_first && !c_last && !c_silent && !c_ok);
  a_one_cmpl_per_send :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_adv && c_seg && !c_first && c_cmpl |-> !send_done[c_ctx]);
  a_credits_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out <= jobs_in);

  // Source address check.
  a_sav_room :
  assert property (@(posedge clk) disable iff (!rst_n) sav_push |-> sav_in_ready);
  a_sav_answer_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sav_wait |-> sav_head_valid);

endmodule
