// ebt_rxdma_wr_ret: retirement of the receive DMA writer.
// Function: the retirement ring, RetDepth entries in allocation order (one per AW piece, or
//           one for a frame consumed without writes, done at once), each with done, error,
//           frame-last and dummy flags set at allocation and by the write responses, and the
//           completion information of each frame in a FIFO. A frame retires when every entry
//           up to its last is done; only then is its completion requested (unless its epoch
//           is stale or a write error stopped its queue earlier). A write error stops the
//           queue: the frame's completion carries dma_err and the error is reported once.
//           Every frame taken from rxbuf that gets no ordinary completion gives one drop
//           event; the head frame dropped after a descriptor-read error also gets a
//           completion with no_buf. A frame counts as retired (ret_now) when cmpl takes its
//           completion request, or when it leaves without one, in ring order. Part of
//           ebt_rxdma_wr, which declares cinfo_t.
// Latency:  last write response to completion request 1 cycle.
// Handshakes: completion requests and error reports valid/ready; write responses and drop
//           events have no ready (entries are reserved; drops one cycle each).
module ebt_rxdma_wr_ret
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           RetDepth = 16,
  parameter  type                   cinfo_t  = logic,
  localparam int unsigned           NumQ     = Cfg.num_rxq,
  localparam int unsigned           QIdxW    = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           TagW     = $clog2(RetDepth),
  localparam int unsigned           Outst    = Cfg.rx_wr_outst,
  // AXI tags: the ring entry number where it fits the tag, else a tag from a bitmap of Outst
  localparam bit                    IdMap    = (TagW > AXI_TAG_W),
  localparam int unsigned           IdW      = IdMap ? $clog2(Outst) : TagW
) (
  input  logic                          clk,
  input  logic                          rst_n,
  // live queue state (ebt_rxdma)
  input  logic            [   NumQ-1:0] q_live,
  input  logic            [EPOCH_W-1:0] q_epoch        [NumQ],
  // ring entry allocation (AW generation)
  input  logic                          tag_alloc,
  input  logic                          tag_alloc_last,
  input  logic                          tag_alloc_done,
  input  logic                          tag_alloc_dummy,
  output logic                          tag_room,
  output logic            [     TagW:0] ring_used,
  // AXI tags: the AW loaded (AW generation) and the write responses
  input  logic                          aw_load,
  output logic            [    IdW-1:0] load_id,
  input  logic                          b_valid,
  input  logic            [    IdW-1:0] b_id,
  input  logic                          b_err,
  // completion information of a frame (AW generation)
  input  logic                          ci_push,
  input  cinfo_t                        ci_in,
  output logic                          ci_in_ready,
  // completion requests (cmpl) and error reports (qm)
  output logic                          cmpl_valid,
  input  logic                          cmpl_ready,
  output ebt_cmpl_req_t                 cmpl,
  output logic                          qerr_valid,
  input  logic                          qerr_ready,
  output ebt_qerr_t                     qerr,
  // drop events (stats), one cycle each, no ready
  output logic                          drop_valid,
  output ebt_rxbuf_drop_t               drop,
  output logic                          drop_gen,
  // queue stopped by a write error; frame retired (its completion taken by cmpl, or none)
  output logic                          stop_valid,
  output logic            [  QIdxW-1:0] stop_q,
  output logic                          ret_now
);

  if ((RetDepth & (RetDepth - 1)) != 0 || RetDepth < 2) begin : g_bad_depth
    $error("ebt_rxdma_wr_ret: RetDepth must be a power of two, at least 2");
  end

  // ------------------------------------------------------------------ ring
  logic [    TagW-1:0] alloc_tag;
  logic [    TagW-1:0] b_tag;  // ring entry of the write response
  logic [RetDepth-1:0] tag_done;
  logic [RetDepth-1:0] tag_err;
  logic [RetDepth-1:0] tag_last;
  logic [RetDepth-1:0] tag_dummy;
  logic [      TagW:0] alloc_ptr;
  logic [      TagW:0] ret_ptr;
  logic                ret_step;
  logic [    TagW-1:0] ret_tag;

  assign alloc_tag = alloc_ptr[TagW-1:0];
  assign ret_tag   = ret_ptr[TagW-1:0];
  assign ring_used = alloc_ptr - ret_ptr;
  assign tag_room  = (ring_used != (TagW + 1)'(RetDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      ret_ptr   <= '0;
      tag_done  <= '0;
      tag_err   <= '0;
      tag_last  <= '0;
      tag_dummy <= '0;
    end else begin
      if (tag_alloc) begin
        alloc_ptr            <= alloc_ptr + 1'b1;
        tag_done[alloc_tag]  <= tag_alloc_done;
        tag_err[alloc_tag]   <= 1'b0;
        tag_last[alloc_tag]  <= tag_alloc_last;
        tag_dummy[alloc_tag] <= tag_alloc_dummy;
      end
      if (b_valid) begin
        tag_done[b_tag] <= 1'b1;
        tag_err[b_tag]  <= b_err;
      end
      if (ret_step) begin
        ret_ptr <= ret_ptr + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ AXI tags
  if (IdMap) begin : g_id_map
    // A tag is busy from its AW load to its response; the tag a response frees in this
    // cycle may be loaded again at once (the partial frame's load on that response). At
    // most Outst writes are loaded and unanswered, so a load always finds a free tag.
    logic [Outst-1:0] id_busy;
    logic [Outst-1:0] id_free;
    logic [Outst-1:0] id_resp;
    logic [ TagW-1:0] id_entry [Outst];  // ring entry of each busy tag
    logic             id_found;

    assign id_resp = b_valid ? (Outst'(1) << b_id) : '0;
    assign id_free = ~id_busy | id_resp;
    assign b_tag   = id_entry[b_id];

    ebt_prio_enc #(
      .N(Outst)
    ) u_id_pick (
      .req  (id_free),
      .found(id_found),
      .idx  (load_id)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_busy <= '0;
      end else begin
        id_busy <= (id_busy & ~id_resp) | (aw_load ? (Outst'(1) << load_id) : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (aw_load) begin
        id_entry[load_id] <= alloc_tag;
      end
    end

    // A load without a free tag would reuse a busy one: it cannot happen (slots <= tags).
    logic unused_found;
    assign unused_found = id_found;
  end else begin : g_id_ring
    assign load_id = alloc_tag;
    assign b_tag   = b_id;
    // The ring entry is the tag: no tag is kept busy.
    logic unused_load;
    assign unused_load = aw_load;
  end

  // ------------------------------------------------------------------ completion information
  cinfo_t ci_head;
  logic ci_valid;
  logic ci_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // fill level not needed: tags bound it
  logic [$clog2(RetDepth+1)-1:0] ci_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_fifo #(
    .Width   ($bits(cinfo_t)),
    .Depth   (RetDepth),
    .RamBased(($bits(cinfo_t) * RetDepth) > 4096)
  ) u_ci (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (ci_push),
    .in_ready  (ci_in_ready),
    .in_data   (ci_in),
    .out_valid (ci_valid),
    .out_ready (ci_pop),
    .out_data  (ci_head),
    .fifo_count(ci_count)
  );

  // ------------------------------------------------------------------ retirement
  logic             frame_err;  // errors of the retiring frame's earlier tags
  logic             ret_ok;
  logic             ret_frame;
  logic             ret_err;
  logic             ret_discard;
  logic             qerr_in_ready;
  logic             cmpl_free;
  logic [QIdxW-1:0] ci_q;

  // A frame counts as retired (ret_now, for the disable's and the in-flight counts) when
  // cmpl takes its completion request, or, for a frame without one, when it leaves the ring;
  // the latter waits for an empty output register, so retirements stay in ring order (a
  // disable's count never ends while a frame's completion still waits for cmpl) and come
  // at most one per cycle.
  logic             cmpl_take;
  logic             head_cmpl;  // the head frame gets a completion request
  logic             quiet_ok;  // a frame without a completion request may retire

  assign ci_q = ci_head.q;
  assign cmpl_free = !cmpl_valid || cmpl_ready;
  assign cmpl_take = cmpl_valid && cmpl_ready;
  assign ret_ok = (alloc_ptr != ret_ptr) && tag_done[ret_tag];
  assign ret_frame = tag_last[ret_tag];
  assign ret_err = frame_err || tag_err[ret_tag];
  assign ret_discard = (q_epoch[ci_q] != ci_head.epoch) || !q_live[ci_q];
  assign head_cmpl = !ret_discard && (!ci_head.drop || ci_head.entry.flags.no_buf);
  assign quiet_ok = !cmpl_valid;
  assign ret_step = ret_ok && (!ret_frame || (tag_dummy[ret_tag] ? quiet_ok :
                               (ci_valid && qerr_in_ready && (head_cmpl ? cmpl_free : quiet_ok))));
  assign ci_pop = ret_step && ret_frame && !tag_dummy[ret_tag];
  assign ret_now = cmpl_take || (ret_step && ret_frame && !(ci_pop && head_cmpl));
  assign stop_valid = ci_pop && ret_err && !ret_discard;
  assign stop_q = ci_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_err <= 1'b0;
    end else if (ret_step) begin
      frame_err <= ret_frame ? 1'b0 : ret_err;
    end
  end

  // A retiring frame gets its completion (a written frame, or the no-buffer one), a drop
  // event (consumed without writes, or its completion dropped), or, for the no-buffer
  // frame, both.
  logic ret_cmpl;
  logic ret_drop;
  assign ret_cmpl = ci_pop && head_cmpl;
  assign ret_drop = ci_pop && (ret_discard || ci_head.drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmpl_valid <= 1'b0;
      drop_valid <= 1'b0;
    end else begin
      if (ret_cmpl) begin
        cmpl_valid <= 1'b1;
      end else if (cmpl_ready) begin
        cmpl_valid <= 1'b0;
      end
      drop_valid <= ret_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_drop) begin
      drop.func <= ci_head.func;
      drop.qid <= QID_W'(ci_q);
      drop.cause <= (ci_head.drop && ci_head.entry.flags.no_buf && !ret_discard) ?
                    RXB_DROP_DESC_ERR : RXB_DROP_QUEUE_OFF;
      drop.len <= '0;
      drop_gen <= ci_head.gen;
    end
  end

  ebt_rx_cmpl_t ret_entry;
  always_comb begin
    ret_entry               = ci_head.entry;
    ret_entry.flags.dma_err = ret_err;
  end

  always_ff @(posedge clk) begin
    if (ret_cmpl) begin
      cmpl.rx    <= 1'b1;
      cmpl.qid   <= QID_W'(ci_q);
      cmpl.func  <= ci_head.func;
      cmpl.epoch <= ci_head.epoch;
      cmpl.entry <= ret_entry;
    end
  end

  ebt_qerr_t qerr_in;
  assign qerr_in = '{
      rx: 1'b1,
      qid: QID_W'(ci_q),
      cause: QERR_PAY_WR,
      idx: ci_head.entry.desc_idx
    };

  /* verilator lint_off UNUSEDSIGNAL */  // fill level not needed
  logic [1:0] qerr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_fifo #(
    .Width   ($bits(ebt_qerr_t)),
    .Depth   (2),
    .RamBased(1'b0)
  ) u_qerr (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (stop_valid),
    .in_ready  (qerr_in_ready),
    .in_data   (qerr_in),
    .out_valid (qerr_valid),
    .out_ready (qerr_ready),
    .out_data  (qerr),
    .fifo_count(qerr_count)
  );


endmodule
