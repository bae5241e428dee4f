// ebt_txdma_rd: payload read walker, AXI read issue and read-data placement of txdma.
// Function: splits each buffer into reads that end at 1 KB address boundaries (so none
//           crosses 4 KB), takes a free tag from a flop bitmap (priority encoder), reserves
//           the read's beats in its port's reorder ring at issue (in order), and records
//           tag -> {port, ring position} in a flop table. Returning beats (any tag order,
//           interleaved) are written at their reserved position one per cycle.
//           Reads are paced to the R channel's one beat per cycle. A buffer at w0 of a
//           function whose reset walk has ended (fm_txdma_flr_walked), or pushed before its
//           function's last done (generation), makes no read: the rest of it passes as one
//           segment record with no_beats set (no tag, reorder space, pacing or AR), which
//           the drain consumes without reading the ring.
// Latency:  buffer at the input to AR valid: 3 cycles (chunk, beats, issue); R beat to
//           reorder-buffer write: 2 cycles.
// Handshakes: buf valid/ready; AR valid/ready (registered, held until accepted); R has no
//           ready; seg push into each port's segment queue (pushed only when it has room);
//           rob_free_beat is one pulse per beat the drain has released.
module ebt_txdma_rd
  import ebt_pkg::*;
  import ebt_txdma_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func,
  localparam int unsigned           DataW    = Cfg.data_w,
  localparam int unsigned           BeatB    = DataW / 8,
  localparam int unsigned           RobBeats = Cfg.txrob_bytes / BeatB,
  localparam int unsigned           RobAddrW = ebt_cfg_pkg::idx_w(RobBeats),
  localparam int unsigned           SegDepth = txd_seg_depth(Cfg.tx_rd_outst),
  localparam int unsigned           SegCntW  = $clog2(SegDepth + 1)
) (
  input  logic                          core_clk,
  input  logic                          core_rst_n,
  // Buffers from the descriptor collector, per port
  input  logic                          buf_valid          [NumPorts],
  output logic                          buf_ready          [NumPorts],
  input  txd_buf_t                      buf_data           [NumPorts],
  input  logic                          buf_gen            [NumPorts],
  input  logic           [ SegCntW-1:0] seg_count          [NumPorts],
  // Per function: its reset walk has ended, its buffers make no more reads (level)
  input  logic           [ NumFunc-1:0] fm_txdma_flr_walked,
  // Per function: its reset generation; a buffer pushed with another one makes no read
  input  logic           [ NumFunc-1:0] fn_gen,
  // AXI read address to the axi unit
  output logic                          txdma_axi_ar_valid,
  input  logic                          txdma_axi_ar_ready,
  output ebt_axi_req_t                  txdma_axi_ar,
  // AXI read data from the axi unit (no ready)
  input  logic                          axi_txdma_r_valid,
  input  logic           [   DataW-1:0] axi_txdma_r_data,
  input  ebt_axi_rinfo_t                axi_txdma_r,
  // Segment records to each port's drain, in issue order
  output logic                          seg_valid          [NumPorts],
  input  logic                          seg_ready          [NumPorts],
  output txd_seg_t                      seg_data,
  // Reorder-buffer writes (address, data and error shared by the ports)
  output logic                          rob_wr_en          [NumPorts],
  output logic           [RobAddrW-1:0] rob_wr_addr,
  output logic           [   DataW-1:0] rob_wr_data,
  output logic                          rob_wr_err,
  // Reorder-buffer beats released by each port's drain
  input  logic                          rob_free_beat      [NumPorts],
  // Per-function work events for the reset drain: a read cut from a buffer; a buffer's
  // last read cut or its rest dropped (the buffer leaves w0); a read's last beat returned
  output logic                          fb_read_valid,
  output logic           [  FUNC_W-1:0] fb_read_func,
  output logic                          fb_buf_done_valid,
  output logic           [  FUNC_W-1:0] fb_buf_done_func,
  output logic                          fb_buf_done_gen,
  output logic                          fb_done_valid,
  output logic           [  FUNC_W-1:0] fb_done_func
);

  localparam int unsigned NumTags = Cfg.tx_rd_outst;
  localparam int unsigned TagIdxW = ebt_cfg_pkg::idx_w(NumTags);
  localparam int unsigned LaneW = $clog2(BeatB);
  localparam int unsigned FreeW = RobAddrW + 1;
  localparam int unsigned PageW = $clog2(TXD_READ_BYTES);
  localparam int unsigned PortIdxW = ebt_cfg_pkg::idx_w(NumPorts);
  localparam int unsigned MaxReadBeats = TXD_READ_BYTES / BeatB;
  localparam int unsigned PaceW = $clog2(TXD_PACE_SLACK + MaxReadBeats + 1);
  localparam int unsigned FIdxW = ebt_cfg_pkg::idx_w(NumFunc);

  if (NumTags < 2 || NumTags > (1 << AXI_TAG_W)) begin : g_bad_tags
    $error("ebt_txdma_rd: tx_rd_outst must be 2..128");
  end
  if ((1 << RobAddrW) != RobBeats) begin : g_bad_rob
    $error("ebt_txdma_rd: reorder buffer beats must be a power of two");
  end
  if (BeatB < 16 || BeatB > 64) begin : g_bad_beat
    $error("ebt_txdma_rd: beat must be 16 to 64 bytes");
  end

  // ---------------------------------------------------------------------------- walker
  // Stage w0, per port: the port's current buffer; one read per cycle over the ports (round
  // robin), each up to the next 1 KB boundary. A port is eligible only while its reorder
  // space and segment queue can take every read in w1 and w2 plus this one, so a port whose
  // drain is stalled never blocks the other port's reads in the shared stages.
  logic w0_valid[NumPorts];
  logic [NumPorts-1:0] w0_drop;  // the port's buffer makes no read (reset, older generation)
  logic [FUNC_W-1:0] w0_func[NumPorts];
  logic w0_gen[NumPorts];
  logic [ADDR_W-1:0] w0_addr[NumPorts];
  logic [BUF_LEN_W-1:0] w0_rem[NumPorts];
  logic [NumPorts-1:0] w0_elig;
  logic [NumPorts-1:0] w0_grant;
  logic [PortIdxW-1:0] w0_sel;
  logic w0_sel_valid;
  logic w0_take;
  logic [FUNC_W-1:0] w0s_func;
  logic [ADDR_W-1:0] w0s_addr;
  logic [BUF_LEN_W-1:0] w0s_rem;
  logic [PageW:0] w0_to_bound;
  logic w0_done;
  logic w0s_drop;
  logic w0s_gen;
  logic [TXD_CHUNK_W-1:0] w0_chunk;
  // Stage w1: one read, its beats and the bytes of its first and last beat.
  logic w1_valid;
  logic [PORT_W-1:0] w1_port;
  logic [FUNC_W-1:0] w1_func;
  logic [ADDR_W-1:0] w1_addr;
  logic [TXD_CHUNK_W-1:0] w1_chunk;
  logic w1_buf_end;
  logic w1_drop;
  logic w1_adv;
  logic [LaneW-1:0] w1_lane;
  logic [TXD_CHUNK_W:0] w1_span;
  logic [LaneW-1:0] w1_end_lane;
  logic [TXD_BEATS_W-1:0] w1_beats;
  logic [TXD_NB_W-1:0] w1_head_room;
  logic [TXD_NB_W-1:0] w1_first_n;
  logic [TXD_NB_W-1:0] w1_last_n;
  // Stage w2: issue when a tag, reorder space, a segment slot and the AR register are free.
  logic w2_valid;
  logic [PORT_W-1:0] w2_port;
  logic [FUNC_W-1:0] w2_func;
  logic [ADDR_W-1:0] w2_addr;
  txd_seg_t w2_seg;
  logic w2_fire;
  logic w2_read;  // w2_fire of a read (not a dropped buffer)
  logic w2_rob_ok;
  logic w2_ar_free;
  logic w2_issue_ok;
  // Reorder space per port
  logic [FreeW-1:0] rob_free[NumPorts];
  logic [RobAddrW-1:0] rob_alloc_ptr[NumPorts];

  // A buffer makes no read from the end of its function's reset walk until done, nor once
  // done has changed the function's generation (it was pushed before done: its job belongs
  // to the old incarnation). The walk level registered once covers done's own cycle, before
  // the new generation shows.
  logic [NumFunc-1:0] walked_s1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      walked_s1 <= '0;
    end else begin
      walked_s1 <= fm_txdma_flr_walked;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_elig
    logic [FIdxW-1:0] fi;
    assign fi         = w0_func[p][FIdxW-1:0];
    assign w0_drop[p] = fm_txdma_flr_walked[fi] || walked_s1[fi] || (w0_gen[p] != fn_gen[fi]);
    if (NumPorts > 1) begin : g_room
      // A dropped buffer needs a segment slot but no reorder space.
      assign w0_elig[p] = w0_valid[p] &&
                          (w0_drop[p] || (rob_free[p] >= FreeW'(3 * MaxReadBeats))) &&
                          (32'(seg_count[p]) + 3 <= SegDepth);
    end else begin : g_one
      // One port: nothing to isolate, the segment count is not needed.
      logic unused_seg_count;
      assign unused_seg_count = ^seg_count[p];
      assign w0_elig[p]       = w0_valid[p];
    end
  end

  if (NumPorts > 1) begin : g_w0_arb
    ebt_rr_arb #(
      .N(NumPorts)
    ) u_w0_arb (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .req         (w0_elig),
      .grant_accept(w0_take),
      .grant       (w0_grant),
      .grant_idx   (w0_sel),
      .grant_valid (w0_sel_valid)
    );
  end else begin : g_w0_one
    assign w0_grant     = w0_elig;
    assign w0_sel       = '0;
    assign w0_sel_valid = w0_elig[0];
  end

  assign w0s_func = w0_func[w0_sel];
  assign w0s_addr = w0_addr[w0_sel];
  assign w0s_rem = w0_rem[w0_sel];
  assign w0s_drop = w0_drop[w0_sel];
  assign w0s_gen = w0_gen[w0_sel];
  assign w0_to_bound = (PageW + 1)'(TXD_READ_BYTES) - {1'b0, w0s_addr[PageW-1:0]};
  assign w0_done = w0s_drop || ({{(BUF_LEN_W - PageW - 1) {1'b0}}, w0_to_bound} >= w0s_rem);
  assign w0_chunk = (w0_done && !w0s_drop) ? w0s_rem[TXD_CHUNK_W-1:0] : w0_to_bound;
  assign w0_take = w0_sel_valid && (!w1_valid || w1_adv);
  assign fb_read_valid = w0_take && !w0s_drop;
  assign fb_read_func = w0s_func;
  assign fb_buf_done_valid = w0_take && w0_done;
  assign fb_buf_done_func = w0s_func;
  assign fb_buf_done_gen = w0s_gen;

  for (genvar p = 0; p < NumPorts; p++) begin : g_w0
    logic w0_adv;
    assign w0_adv       = w0_take && w0_grant[p];
    assign buf_ready[p] = !w0_valid[p] || (w0_adv && w0_done);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        w0_valid[p] <= 1'b0;
      end else if (buf_ready[p]) begin
        w0_valid[p] <= buf_valid[p];
      end
    end

    always_ff @(posedge core_clk) begin
      if (buf_ready[p] && buf_valid[p]) begin
        w0_func[p] <= buf_data[p].func;
        w0_gen[p]  <= buf_gen[p];
        w0_addr[p] <= buf_data[p].addr;
        w0_rem[p]  <= buf_data[p].len;
      end else if (w0_adv) begin
        // Not done: the read ended at the 1 KB boundary and the buffer continues there.
        w0_addr[p] <= {w0_addr[p][ADDR_W-1:PageW] + 1'b1, {PageW{1'b0}}};
        w0_rem[p]  <= w0_rem[p] - BUF_LEN_W'(w0_to_bound);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      w1_valid <= 1'b0;
    end else if (!w1_valid || w1_adv) begin
      w1_valid <= w0_take;
    end
  end

  always_ff @(posedge core_clk) begin
    if (w0_take) begin
      w1_port    <= PORT_W'(w0_sel);
      w1_func    <= w0s_func;
      w1_addr    <= w0s_addr;
      w1_chunk   <= w0_chunk;
      w1_buf_end <= w0_done;
      w1_drop    <= w0s_drop;
    end
  end

  // Beats of the read: the read starts at lane w1_lane of its first beat.
  assign w1_lane = w1_addr[LaneW-1:0];
  assign w1_span = {1'b0, w1_chunk} + (TXD_CHUNK_W + 1)'(w1_lane);
  assign w1_end_lane = LaneW'(w1_span - 1'b1);
  assign w1_beats = TXD_BEATS_W'((w1_span + (TXD_CHUNK_W + 1)'(BeatB - 1)) >> LaneW);
  assign w1_head_room = TXD_NB_W'(BeatB) - TXD_NB_W'(w1_lane);
  assign w1_first_n   = ({1'b0, w1_chunk} < (TXD_CHUNK_W + 1)'(w1_head_room)) ?
                        TXD_NB_W'(w1_chunk) : w1_head_room;
  assign w1_last_n = TXD_NB_W'(w1_end_lane) + 1'b1;
  assign w1_adv = w1_valid && (!w2_valid || w2_fire);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      w2_valid <= 1'b0;
    end else if (!w2_valid || w2_fire) begin
      w2_valid <= w1_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (w1_adv) begin
      w2_port         <= w1_port;
      w2_func         <= w1_func;
      w2_addr         <= w1_addr;
      w2_seg.lane     <= TXD_LANE_W'(w1_lane);
      w2_seg.beats    <= w1_beats;
      w2_seg.first_n  <= w1_first_n;
      w2_seg.last_n   <= w1_last_n;
      w2_seg.buf_end  <= w1_buf_end;
      w2_seg.no_beats <= w1_drop;
    end
  end

  // ---------------------------------------------------------------------------- tags
  logic [ NumTags-1:0] tag_busy;
  logic                tag_found;
  logic [ TagIdxW-1:0] tag_free_idx;
  logic [  PORT_W-1:0] tag_port     [NumTags];
  logic [RobAddrW-1:0] tag_pos      [NumTags];
  logic [  FUNC_W-1:0] tag_func     [NumTags];

  ebt_prio_enc #(
    .N(NumTags)
  ) u_tag_enc (
    .req  (~tag_busy),
    .found(tag_found),
    .idx  (tag_free_idx)
  );

  // ---------------------------------------------------------------------------- read pacing
  // R returns at most one beat per cycle, so reads are issued no faster than that (plus
  // TXD_PACE_SLACK beats ahead). A read is then ready at the memory only about when the
  // beats of the reads before it are through: a memory that interleaves the beats of every
  // ready read cannot spread a job's beats over the reads of the jobs granted after it,
  // which would delay every job by the reads behind it. Throughput is unchanged, since R
  // carries no more than one beat per cycle anyway. pace_owed counts the beats issued that
  // the cycles since have not yet covered.
  logic [PaceW-1:0] pace_owed;
  logic             pace_ok;

  assign pace_ok = (pace_owed <= PaceW'(TXD_PACE_SLACK));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pace_owed <= '0;
    end else begin
      pace_owed <= pace_owed - PaceW'(pace_owed != '0) + (w2_read ? PaceW'(w2_seg.beats) : '0);
    end
  end

  // ---------------------------------------------------------------------------- reorder space
  assign w2_rob_ok = (rob_free[w2_port] >= FreeW'(w2_seg.beats));
  assign w2_ar_free = !txdma_axi_ar_valid || txdma_axi_ar_ready;
  // The AR register is free and the pacing allows a read.
  assign w2_issue_ok = w2_ar_free && pace_ok;
  // A dropped buffer's record needs only its segment slot.
  assign w2_fire     = w2_valid && seg_ready[w2_port] &&
                       (w2_seg.no_beats || (tag_found && w2_rob_ok && w2_issue_ok));
  assign w2_read = w2_fire && !w2_seg.no_beats;
  assign seg_data = w2_seg;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [FreeW-1:0] rob_take;
    assign seg_valid[p] = w2_fire && (w2_port == PORT_W'(p));
    assign rob_take     = (seg_valid[p] && w2_read) ? FreeW'(w2_seg.beats) : '0;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        rob_free[p]      <= FreeW'(RobBeats);
        rob_alloc_ptr[p] <= '0;
      end else begin
        rob_free[p] <= rob_free[p] - rob_take + FreeW'(rob_free_beat[p]);
        if (seg_valid[p] && w2_read) begin
          rob_alloc_ptr[p] <= rob_alloc_ptr[p] + RobAddrW'(w2_seg.beats);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------- AR
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      txdma_axi_ar_valid <= 1'b0;
    end else if (w2_ar_free) begin
      txdma_axi_ar_valid <= w2_read;
    end
  end

  always_ff @(posedge core_clk) begin
    if (w2_read) begin
      txdma_axi_ar.tag  <= AXI_TAG_W'(tag_free_idx);
      txdma_axi_ar.addr <= w2_addr;
      txdma_axi_ar.len  <= AXI_LEN_W'(w2_seg.beats - 1'b1);
      txdma_axi_ar.func <= w2_func;
    end
  end

  // ---------------------------------------------------------------------------- R path
  // r_s0: registered beat; table lookup and position advance. r_s1: reorder-buffer write.
  logic                r_s0_valid;
  logic [ TagIdxW-1:0] r_s0_tag;
  logic                r_s0_err;
  logic                r_s0_last;
  logic [   DataW-1:0] r_s0_data;
  logic                r_s1_valid;
  logic [  PORT_W-1:0] r_s1_port;
  logic [RobAddrW-1:0] r_s1_pos;
  logic                r_s1_err;
  logic [   DataW-1:0] r_s1_data;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      r_s0_valid <= 1'b0;
      r_s1_valid <= 1'b0;
    end else begin
      r_s0_valid <= axi_txdma_r_valid;
      r_s1_valid <= r_s0_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (axi_txdma_r_valid) begin
      r_s0_tag  <= TagIdxW'(axi_txdma_r.tag);
      r_s0_err  <= axi_resp_err(axi_txdma_r.resp);
      r_s0_last <= axi_txdma_r.last;
      r_s0_data <= axi_txdma_r_data;
    end
  end

  always_ff @(posedge core_clk) begin
    if (r_s0_valid) begin
      r_s1_port <= tag_port[r_s0_tag];
      r_s1_pos  <= tag_pos[r_s0_tag];
      r_s1_err  <= r_s0_err;
      r_s1_data <= r_s0_data;
    end
  end

  // Tag table: written at issue; the position advances with every returning beat. A tag
  // is issued only while free and returns only while busy, so the two never collide.
  always_ff @(posedge core_clk) begin
    for (int t = 0; t < NumTags; t++) begin
      if (w2_read && (tag_free_idx == TagIdxW'(t))) begin
        tag_port[t] <= w2_port;
        tag_pos[t]  <= rob_alloc_ptr[w2_port];
        tag_func[t] <= w2_func;
      end else if (r_s0_valid && (r_s0_tag == TagIdxW'(t))) begin
        tag_pos[t] <= tag_pos[t] + 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tag_busy <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (w2_read && (tag_free_idx == TagIdxW'(t))) begin
          tag_busy[t] <= 1'b1;
        end else if (r_s0_valid && r_s0_last && (r_s0_tag == TagIdxW'(t))) begin
          tag_busy[t] <= 1'b0;
        end
      end
    end
  end

  // A read's last beat: its function's work count goes down (the tag is freed with it).
  assign fb_done_valid = r_s0_valid && r_s0_last;
  assign fb_done_func  = tag_func[r_s0_tag];

  for (genvar p = 0; p < NumPorts; p++) begin : g_wr
    assign rob_wr_en[p] = r_s1_valid && (r_s1_port == PORT_W'(p));
  end
  assign rob_wr_addr = r_s1_pos;
  assign rob_wr_data = r_s1_data;
  assign rob_wr_err  = r_s1_err;

endmodule
