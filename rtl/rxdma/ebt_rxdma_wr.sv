// ebt_rxdma_wr: receive DMA writer: issue, payload writes, retirement, completions.
// Function: for each selected frame it asks rxbuf for the frame and dfetch for the frame's
//           descriptors (frame and descriptor credits are taken first); it then writes the
//           payload into consecutive buffers of the queue's buffer size, one AW per piece
//           split at buffer ends and 4 KB boundaries, each with its own ring entry (RetDepth,
//           in order; AXI tag = entry, or a free tag mapped to it where the ring is wider; at
//           most Outst AXI writes without response, slot freed at it), streams rows onto W,
//           with ring entries and write slots reserved at issue (ebt_rxdma_resv) so that a
//           frame taken from rxbuf never waits for an earlier frame's write response,
//           releasing each row to rxbuf once its last beat has left on W. A frame whose
//           queue was disabled or re-enabled since issue (epoch), stopped before issue, or
//           stopped by a write error, or that rxbuf found flushed, is consumed without
//           writes under a tag that is done at once, so that retirement stays in selection
//           order. A frame retires when every tag up to its last has its write response;
//           only then is its completion requested (unless its epoch is stale or a write
//           error stopped its queue earlier). A write error stops the queue: the frame's
//           completion carries dma_err and the error is reported once. A selection whose
//           queue was enabled again since it was made is dropped before issue. Every frame
//           taken from rxbuf (not empty) that gets no ordinary completion gives one drop
//           event at its retirement; the head frame dropped after a descriptor-read error
//           also gets a completion with no_buf.
// Latency:  selection to frame and descriptor requests 1 cycle; frame in to first AW 2 cycles
//           after the first descriptor; last write response to completion request 1 cycle.
// Handshakes: as in the interface specification; frames, rows and descriptor responses
//           have no ready (credits), write responses have no ready (tags are reserved).
module ebt_rxdma_wr
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg        = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           FrmCredits = 8,
  parameter  int unsigned           RowCredits = 4,
  parameter  int unsigned           RetDepth   = 16,
  localparam int unsigned           NumQ       = Cfg.num_rxq,
  localparam int unsigned           QIdxW      = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned           NumFunc    = Cfg.num_func,
  localparam int unsigned           FIdxW      = ebt_cfg_pkg::idx_w(NumFunc),
  localparam int unsigned           DataW      = Cfg.data_w,
  localparam int unsigned           StrbW      = DataW / 8,
  localparam int unsigned           RowW       = RXB_ROW_BEATS * DataW
) (
  input  logic                           clk,
  input  logic                           rst_n,
  // selections (ebt_rxdma_sel)
  input  logic                           sel_valid,
  input  logic             [  QIdxW-1:0] sel_q,
  input  logic             [ FUNC_W-1:0] sel_func,
  input  logic             [        3:0] sel_buf_log2,
  input  logic             [        2:0] sel_bufs,
  input  logic             [        3:0] sel_pieces,
  input  logic                           sel_drop,
  output logic                           sel_room,
  // live queue state (ebt_rxdma): q_on enabled and not stopped (new work), q_live no
  // write error (issued work goes on), q_epoch
  input  logic             [   NumQ-1:0] q_on,
  input  logic             [   NumQ-1:0] q_live,
  input  logic             [EPOCH_W-1:0] q_epoch       [NumQ],
  // rxbuf
  output logic                           deq_valid,
  input  logic                           deq_ready,
  output ebt_rxbuf_deq_t                 deq,
  input  logic                           frm_valid,
  input  ebt_rxbuf_frm_t                 frm,
  input  logic                           row_valid,
  input  ebt_rxbuf_row_t                 row,
  input  logic             [   RowW-1:0] row_data,
  output logic                           row_credit,
  output logic                           rel_valid,
  output ebt_rxbuf_rel_t                 rel,
  // dfetch
  output logic                           desc_req_valid,
  input  logic                           desc_req_ready,
  output ebt_rx_desc_req_t               desc_req,
  input  logic                           desc_rsp_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // last is implied by the count; address bits [5:0]
  input  ebt_rx_desc_rsp_t               desc_rsp,
  /* verilator lint_on UNUSEDSIGNAL */
  // AXI write client
  output logic                           aw_valid,
  input  logic                           aw_ready,
  output ebt_axi_req_t                   aw,
  output logic                           w_valid,
  input  logic                           w_ready,
  output logic             [  DataW-1:0] w_data,
  output logic             [  StrbW-1:0] w_strb,
  output logic                           w_last,
  input  logic                           b_valid,
  input  ebt_axi_binfo_t                 b,
  // completion requests (cmpl) and error reports (qm)
  output logic                           cmpl_valid,
  input  logic                           cmpl_ready,
  output ebt_cmpl_req_t                  cmpl,
  output logic                           qerr_valid,
  input  logic                           qerr_ready,
  output ebt_qerr_t                      qerr,
  // drop events (stats), one cycle each, no ready
  output logic                           drop_valid,
  output ebt_rxbuf_drop_t                drop,
  output logic                           drop_gen,
  // function generations (stats), sampled when a frame's completion information is pushed
  input  logic             [NumFunc-1:0] func_gen,
  // to ebt_rxdma: queue stopped by a write error, frame retired
  output logic                           stop_valid,
  output logic             [  QIdxW-1:0] stop_q,
  output logic                           retire_valid
);

  localparam int unsigned Outst = Cfg.rx_wr_outst;
  localparam int unsigned TagW = $clog2(RetDepth);  // ring entry number
  // AXI tags: the ring entry number where it fits the tag, else a tag from a bitmap of Outst
  localparam bit IdMap = (TagW > AXI_TAG_W);
  localparam int unsigned IdW = IdMap ? $clog2(Outst) : TagW;
  localparam int unsigned OutstW = $clog2(Outst + 1);
  localparam int unsigned BeatB = DataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatB);
  localparam int unsigned DescDepth = 32;
  localparam int unsigned SelDepth = 8;
  localparam int unsigned WiDepth = 16;
  localparam int unsigned BufW = 15;  // buffer bytes, up to 16 KB
  localparam int unsigned FrmCntW = $clog2(FrmCredits + 1);
  localparam int unsigned DescCntW = $clog2(DescDepth + 1);

  if (Outst < 1 || RetDepth < Outst || (RetDepth & (RetDepth - 1)) != 0 || RetDepth < 2 ||
      Outst > (1 << AXI_TAG_W) || (IdMap && (Outst & (Outst - 1)) != 0)) begin : g_bad_outst
    $error("ebt_rxdma_wr: RetDepth a power of two, at least rx_wr_outst; tags for the slots");
  end

  typedef struct packed {
    logic [QIdxW-1:0]   q;
    logic [FUNC_W-1:0]  func;
    logic [3:0]         buf_log2;
    logic [2:0]         bufs;
    logic [3:0]         pieces;    // piece bound: ring entries (and write slots) to reserve
    logic               drop;
    logic [EPOCH_W-1:0] epoch;     // the queue's epoch when the frame was selected
  } sel_t;

  typedef struct packed {
    logic [QIdxW-1:0]   q;
    logic [FUNC_W-1:0]  func;
    logic [3:0]         buf_log2;
    logic [2:0]         bufs;
    logic               drop;
    logic [EPOCH_W-1:0] epoch;
    logic               desc_sent;
    logic [3:0]         pieces;     // ring entries reserved
    logic [3:0]         slots;      // write slots reserved
    logic               part;       // the partial frame (fewer slots than pieces reserved)
  } meta_t;

  typedef struct packed {
    logic [ADDR_W-7:0]     addr;  // address bits [63:6]
    logic [RING_IDX_W-1:0] idx;
  } desc_t;

  typedef struct packed {
    logic               disc;        // consume the frame's rows without writes
    logic [8:0]         beats;       // beats of the burst
    logic               frame_last;  // last burst of the frame
    logic [BeatShift:0] last_bytes;  // bytes of the burst's last beat when frame_last
  } winfo_t;

  typedef struct packed {
    logic [QIdxW-1:0]   q;
    logic [FUNC_W-1:0]  func;
    logic [EPOCH_W-1:0] epoch;
    logic               gen;    // its function's generation when rxbuf handed it over
    logic               drop;   // consumed without writes: a drop event, and no ordinary
                                // completion (entry.flags.no_buf: the no-buffer one)
    ebt_rx_cmpl_t       entry;
  } cinfo_t;

  // ------------------------------------------------------------------ selection FIFO
  sel_t sel_head;
  logic sel_head_valid;
  logic sel_pop;
  logic [$clog2(SelDepth+1)-1:0] sel_count;
  logic sel_in_ready;

  // At most three searches are in flight between the room check and the push.
  assign sel_room = (sel_count <= ($clog2(SelDepth + 1))'(SelDepth - 4));

  ebt_fifo #(
    .Width   ($bits(sel_t)),
    .Depth   (SelDepth),
    .RamBased(1'b0)
  ) u_sel (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (sel_valid),
    .in_ready  (sel_in_ready),
    .in_data   ({sel_q, sel_func, sel_buf_log2, sel_bufs, sel_pieces, sel_drop, q_epoch[sel_q]}),
    .out_valid (sel_head_valid),
    .out_ready (sel_pop),
    .out_data  (sel_head),
    .fifo_count(sel_count)
  );

  // ------------------------------------------------------------------ issue
  logic  [ FrmCntW-1:0] frm_inflight;  // frames asked of rxbuf and not yet done on W
  logic  [DescCntW-1:0] desc_resv;  // descriptors asked for and not yet used
  logic                 iss_busy;
  meta_t                iss;
  logic                 iss_deq_done;
  logic                 iss_desc_done;
  logic                 iss_finish;
  logic                 iss_take;
  logic                 frm_done_rel;  // a frame's last row was released
  logic                 frm_done_empty;  // an empty frame was consumed
  logic                 desc_pop;
  logic                 meta_in_ready;

  assign iss_finish = iss_busy && (iss_deq_done || deq_ready) &&
                      (!iss.desc_sent || iss_desc_done || desc_req_ready) && meta_in_ready;
  // A selection made before its queue was disabled (or scrubbed) and enabled again belongs
  // to a frame that is gone: issued, it would dequeue the new head frame of the queue with
  // the old frame's buffer count and take another frame's descriptors. It is dropped
  // without a request and retires at once, in a cycle without another retirement.
  logic sel_stale;
  logic sel_skip;
  logic ret_now;
  logic resv_ok;  // ring entries and write slots for the head selection (ebt_rxdma_resv)
  logic [3:0] resv_slots;
  logic resv_part;
  assign sel_stale = sel_head_valid && q_on[sel_head.q] && (q_epoch[sel_head.q] != sel_head.epoch);
  assign sel_skip = sel_stale && !ret_now;
  assign iss_take   = sel_head_valid && !sel_stale && (!iss_busy || iss_finish) &&
                      (frm_inflight < FrmCntW'(FrmCredits)) &&
                      ((desc_resv + DescCntW'(sel_head.bufs)) <= DescCntW'(DescDepth)) &&
                      resv_ok;
  assign sel_pop = iss_take || sel_skip;

  assign deq_valid = iss_busy && !iss_deq_done;
  assign deq.qid = QID_W'(iss.q);
  assign desc_req_valid = iss_busy && iss.desc_sent && !iss_desc_done;
  assign desc_req.qid = QID_W'(iss.q);
  assign desc_req.count = DESC_CNT_W'(iss.bufs);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_busy      <= 1'b0;
      iss_deq_done  <= 1'b0;
      iss_desc_done <= 1'b0;
      frm_inflight  <= '0;
      desc_resv     <= '0;
    end else begin
      if (iss_take) begin
        iss_busy      <= 1'b1;
        iss_deq_done  <= 1'b0;
        iss_desc_done <= 1'b0;
      end else begin
        if (iss_finish) begin
          iss_busy <= 1'b0;
        end
        if (deq_valid && deq_ready) begin
          iss_deq_done <= 1'b1;
        end
        if (desc_req_valid && desc_req_ready) begin
          iss_desc_done <= 1'b1;
        end
      end
      frm_inflight <= frm_inflight + FrmCntW'(iss_take) - FrmCntW'(frm_done_rel) -
                      FrmCntW'(frm_done_empty);
      desc_resv    <= desc_resv + ((iss_take && q_on[sel_head.q]) ?
                                   DescCntW'(sel_head.bufs) : '0) - DescCntW'(desc_pop);
    end
  end

  // The epoch and the enable are sampled when the frame is taken for issue.
  always_ff @(posedge clk) begin
    if (iss_take) begin
      iss.q         <= sel_head.q;
      iss.func      <= sel_head.func;
      iss.buf_log2  <= sel_head.buf_log2;
      iss.bufs      <= sel_head.bufs;
      iss.drop      <= sel_head.drop;
      iss.epoch     <= q_epoch[sel_head.q];
      iss.desc_sent <= q_on[sel_head.q];
      iss.pieces    <= sel_head.pieces;
      iss.slots     <= resv_slots;
      iss.part      <= resv_part;
    end
  end

  // ------------------------------------------------------------------ frame, meta, descriptors
  meta_t                         meta_head;
  logic                          meta_valid;
  logic                          meta_pop;
  ebt_rxbuf_frm_t                frmq_head;
  logic                          frmq_valid;
  logic                          frmq_in_ready;
  desc_t                         desc_head;
  logic                          desc_valid;
  logic                          desc_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // fill levels not needed: credits bound them
  logic           [ FrmCntW-1:0] meta_count;
  logic           [ FrmCntW-1:0] frmq_count;
  logic           [DescCntW-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_fifo #(
    .Width   ($bits(meta_t)),
    .Depth   (FrmCredits),
    .RamBased(1'b0)
  ) u_meta (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (iss_finish),
    .in_ready  (meta_in_ready),
    .in_data   (iss),
    .out_valid (meta_valid),
    .out_ready (meta_pop),
    .out_data  (meta_head),
    .fifo_count(meta_count)
  );

  ebt_fifo #(
    .Width   ($bits(ebt_rxbuf_frm_t)),
    .Depth   (FrmCredits),
    .RamBased(1'b0)
  ) u_frmq (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (frm_valid),
    .in_ready  (frmq_in_ready),
    .in_data   (frm),
    .out_valid (frmq_valid),
    .out_ready (meta_pop),
    .out_data  (frmq_head),
    .fifo_count(frmq_count)
  );

  ebt_fifo #(
    .Width   ($bits(desc_t)),
    .Depth   (DescDepth),
    .RamBased(1'b0)
  ) u_desc (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (desc_rsp_valid),
    .in_ready  (desc_in_ready),
    .in_data   ({desc_rsp.desc.addr[ADDR_W-1:6], desc_rsp.idx}),
    .out_valid (desc_valid),
    .out_ready (desc_pop),
    .out_data  (desc_head),
    .fifo_count(desc_count)
  );

  // ------------------------------------------------------------------ tags
  logic [RetDepth-1:0] tag_done;
  logic [RetDepth-1:0] tag_err;
  logic [RetDepth-1:0] tag_last;
  logic [RetDepth-1:0] tag_dummy;
  logic [      TagW:0] alloc_ptr;
  logic [      TagW:0] ret_ptr;
  logic                tag_room;
  logic [  OutstW-1:0] wr_outst;  // AXI writes loaded into the AW register, no response yet
  logic                wr_room;
  logic [      TagW:0] ring_used;
  logic                tag_alloc;
  logic                tag_alloc_last;
  logic                tag_alloc_dummy;
  logic                tag_alloc_done;
  logic                ret_step;
  logic [    TagW-1:0] alloc_tag;
  logic [    TagW-1:0] ret_tag;
  logic [     IdW-1:0] load_id;  // AXI tag of the AW loaded
  logic [     IdW-1:0] b_id;  // AXI tag of the write response
  logic [    TagW-1:0] b_tag;  // ring entry of the write response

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
        tag_err[b_tag]  <= axi_resp_err(b.resp);
      end
      if (ret_step) begin
        ret_ptr <= ret_ptr + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ AW generation
  typedef enum logic [1:0] {
    AG_IDLE = 2'd0,  // waiting for a frame
    AG_RUN  = 2'd1,  // writing the frame's bursts
    AG_DISC = 2'd2   // consuming a discarded frame's descriptors
  } ag_state_e;

  ag_state_e                              ag_state;
  /* verilator lint_off UNUSEDSIGNAL */  // desc_sent and empty are used at frame start only
  meta_t                                  cur;
  ebt_rxbuf_frm_t                         cur_frm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   cur_first;  // no buffer of the frame taken yet
  logic           [       RING_IDX_W-1:0] cur_idx0;  // ring index of the first descriptor
  logic                                   buf_valid;
  logic           [           ADDR_W-1:0] buf_addr;
  logic           [             BufW-1:0] buf_rem;
  logic           [        FRM_LEN_W-1:0] frem;  // frame bytes not yet covered by a burst
  logic           [                  2:0] d_left;  // descriptors of a discarded frame to drop
  logic                                   d_rows;  // the discarded frame has rows to consume
  logic                                   d_no_buf;  // discarded only for want of buffers
  logic                                   d_pop;  // a discarded frame's descriptor is dropped
  logic                                   disc_now;
  logic                                   ag_start;
  logic                                   aw_load;
  logic                                   aw_free;
  logic                                   wi_in_valid;
  winfo_t                                 wi_in;
  logic           [$clog2(WiDepth+1)-1:0] wi_count;
  logic                                   wi_room;
  logic                                   disc_finish;
  logic                                   ci_push;
  cinfo_t                                 ci_in;
  logic                                   ci_in_ready;

  assign disc_now = frmq_head.empty || !meta_head.desc_sent || meta_head.drop ||
                    (q_epoch[meta_head.q] != meta_head.epoch) || !q_live[meta_head.q];
  assign ag_start = (ag_state == AG_IDLE) && meta_valid && frmq_valid;
  assign meta_pop = ag_start;
  assign frm_done_empty = ag_start && frmq_head.empty;

  // burst arithmetic
  logic [       12:0] to_4k;
  logic [   BufW-1:0] chunk;
  logic [   BufW-1:0] chunk_a;
  logic [        8:0] chunk_beats;
  logic               chunk_frame_last;
  logic               chunk_buf_last;
  logic [BeatShift:0] chunk_last_bytes;

  assign to_4k = 13'h1000 - {1'b0, buf_addr[11:0]};
  assign chunk_a = (BufW'(frem) < buf_rem) ? BufW'(frem) : buf_rem;
  assign chunk = (BufW'(to_4k) < chunk_a) ? BufW'(to_4k) : chunk_a;
  assign chunk_beats = 9'((chunk + BufW'(BeatB - 1)) >> BeatShift);
  assign chunk_frame_last = (BufW'(frem) == chunk);
  assign chunk_buf_last = (buf_rem == chunk);
  assign chunk_last_bytes = (chunk[BeatShift-1:0] == '0) ? (BeatShift+1)'(BeatB) :
                                                           (BeatShift+1)'(chunk[BeatShift-1:0]);

  assign aw_free = !aw_valid || aw_ready;
  assign wi_room = (wi_count < ($clog2(WiDepth + 1))'(WiDepth - 1));
  assign aw_load  = (ag_state == AG_RUN) && buf_valid && aw_free && tag_room && wr_room &&
                    wi_room && (!chunk_frame_last || ci_in_ready);
  // A discarded frame takes a ring entry that is done at once, and no write slot; one that
  // rxbuf handed over also pushes its completion information (marked drop) for its count.
  assign disc_finish = (ag_state == AG_DISC) && (d_left == '0) && !aw_valid && tag_room &&
                       wi_room && (!d_rows || ci_in_ready);

  // The write limit counts from the AW register load to the response. A frame's AWs load
  // from the slots reserved at its issue; only the partial frame, past its reservation,
  // waits for a free slot, which a response in this cycle may give (b_valid is a register
  // output of the AXI unit). A frame that waits in the ring for its completion to be taken
  // holds no slot.
  logic [                   3:0] cur_slots;  // write slots of the frame's reservation not yet used
  logic [                   3:0] cur_ring;  // ring entries of the frame's reservation not yet used
  logic                          slot_use;
  logic                          slot_load;
  logic                          slot_free;
  logic                          resv_rel;
  logic [                   3:0] rel_slots;
  logic [                   3:0] rel_ring;
  /* verilator lint_off UNUSEDSIGNAL */  // counts for the checker
  logic [            OutstW-1:0] wr_pend;
  logic [$clog2(RetDepth+1)-1:0] ring_pend;
  logic                          part_busy;
  logic                          resv_own;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_room   = (cur_slots != '0) || (cur.part && slot_free);
  assign slot_use  = aw_load && (cur_slots != '0);
  assign slot_load = aw_load && (cur_slots == '0);
  // At a frame's last AW, or when it is consumed without writes (one ring entry), the rest
  // of its reservation returns.
  assign resv_rel  = (aw_load && chunk_frame_last) || disc_finish;
  assign rel_slots = cur_slots - 4'(slot_use);
  assign rel_ring  = cur_ring - 4'd1;

  ebt_rxdma_resv #(
    .Outst   (Outst),
    .RetDepth(RetDepth),
    .NumFunc (NumFunc),
    .NumTags (1 << IdW)
  ) u_resv (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_pieces(sel_head.pieces),
    .head_wr    (q_on[sel_head.q] && !sel_head.drop),
    .head_func  (sel_head.func[FIdxW-1:0]),
    .take_ok    (resv_ok),
    .take_slots (resv_slots),
    .take_part  (resv_part),
    .take       (iss_take),
    .ring_used  (($clog2(RetDepth + 1))'(ring_used)),
    .slot_use   (slot_use),
    .slot_load  (slot_load),
    .load_func  (cur.func[FIdxW-1:0]),
    .load_tag   (load_id),
    .slot_free  (slot_free),
    .b_valid    (b_valid),
    .b_tag      (b_id),
    .ring_use   (tag_alloc),
    .rel_valid  (resv_rel),
    .rel_slots  (rel_slots),
    .rel_ring   (rel_ring),
    .rel_part   (cur.part),
    .wr_outst   (wr_outst),
    .wr_pend    (wr_pend),
    .ring_pend  (ring_pend),
    .part_busy  (part_busy),
    .head_own   (resv_own)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_slots <= '0;
      cur_ring  <= '0;
    end else if (ag_start) begin
      cur_slots <= meta_head.slots;
      cur_ring  <= meta_head.pieces;
    end else begin
      if (slot_use) begin
        cur_slots <= cur_slots - 1'b1;
      end
      if (tag_alloc) begin
        cur_ring <= cur_ring - 1'b1;
      end
    end
  end

  // A buffer is loaded in the start cycle and whenever the previous one is used up.
  logic buf_load;
  assign buf_load = desc_valid && ((ag_start && !disc_now) || ((ag_state == AG_RUN) && !buf_valid));
  assign d_pop = (ag_state == AG_DISC) && (d_left != '0) && desc_valid;
  assign desc_pop = buf_load || d_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ag_state  <= AG_IDLE;
      buf_valid <= 1'b0;
      cur_first <= 1'b0;
    end else begin
      case (ag_state)
        AG_IDLE: if (ag_start) ag_state <= disc_now ? AG_DISC : AG_RUN;
        AG_RUN:  if (aw_load && chunk_frame_last) ag_state <= AG_IDLE;
        AG_DISC: if (disc_finish) ag_state <= AG_IDLE;
        default: ag_state <= AG_IDLE;
      endcase
      if (buf_load) begin
        buf_valid <= 1'b1;
      end else if (aw_load && (chunk_buf_last || chunk_frame_last)) begin
        buf_valid <= 1'b0;
      end
      if (ag_start) begin
        cur_first <= !buf_load;
      end else if (buf_load || d_pop) begin
        cur_first <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ag_start) begin
      cur <= meta_head;
      cur_frm <= frmq_head;
      frem <= frmq_head.len;
      d_left <= meta_head.desc_sent ? meta_head.bufs : '0;
      d_rows <= !frmq_head.empty;
      // The only reason to discard is the descriptor-read error's drop flag: the queue
      // still has its ring and gets the no-buffer completion.
      d_no_buf <= meta_head.drop && meta_head.desc_sent && !frmq_head.empty &&
                  (q_epoch[meta_head.q] == meta_head.epoch) && q_live[meta_head.q];
    end else begin
      if (aw_load) begin
        frem <= frem - FRM_LEN_W'(chunk);
      end
      if ((ag_state == AG_DISC) && (d_left != '0) && desc_valid) begin
        d_left <= d_left - 1'b1;
      end
    end
    if (buf_load) begin
      buf_addr <= {desc_head.addr, 6'd0};
      buf_rem  <= BufW'(1) << (ag_start ? meta_head.buf_log2 : cur.buf_log2);
      if (ag_start || cur_first) begin
        cur_idx0 <= desc_head.idx;
      end
    end else if (aw_load) begin
      buf_addr <= buf_addr + ADDR_W'(chunk);
      buf_rem  <= buf_rem - chunk;
    end
    if (d_pop && cur_first) begin
      cur_idx0 <= desc_head.idx;
    end
  end

  // AW register
  winfo_t aw_wi;  // W information of the burst in the AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (aw_load) begin
      aw_valid <= 1'b1;
    end else if (aw_ready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw.tag           <= AXI_TAG_W'(load_id);
      aw.addr          <= buf_addr;
      aw.len           <= AXI_LEN_W'(chunk_beats - 1'b1);
      aw.func          <= cur.func;
      aw_wi.disc       <= 1'b0;
      aw_wi.beats      <= chunk_beats;
      aw_wi.frame_last <= chunk_frame_last;
      aw_wi.last_bytes <= chunk_last_bytes;
    end
  end

  // ------------------------------------------------------------------ AXI tags
  assign b_id = b.tag[IdW-1:0];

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
  end

  // A discarded frame's tag is done at once; it is a dummy (no completion information) only
  // for a frame rxbuf found empty, which rxbuf's flush has counted.
  assign tag_alloc       = aw_load || disc_finish;
  assign tag_alloc_last  = disc_finish || chunk_frame_last;
  assign tag_alloc_done  = disc_finish;
  assign tag_alloc_dummy = disc_finish && !d_rows;

  // W information enters the FIFO when the burst's AW has been accepted, so that W never
  // runs ahead of its AW; a discarded frame's entry follows every earlier burst.
  always_comb begin
    wi_in_valid = 1'b0;
    wi_in       = aw_wi;
    if (aw_valid && aw_ready) begin
      wi_in_valid = 1'b1;
    end else if (disc_finish && d_rows) begin
      wi_in_valid = 1'b1;
      wi_in       = '{disc: 1'b1, beats: '0, frame_last: 1'b1, last_bytes: '0};
    end
  end

  // Completion information, pushed with the frame's last burst, or for a discarded frame
  // that rxbuf handed over when it finishes (the no-buffer completion: length zero, the
  // descriptors it took, every other field zero).
  assign ci_push = (aw_load && chunk_frame_last) || (disc_finish && d_rows);
  always_comb begin
    ci_in       = '0;
    ci_in.q     = cur.q;
    ci_in.func  = cur.func;
    ci_in.epoch = cur.epoch;
    ci_in.gen   = func_gen[cur.func[FIdxW-1:0]];
    if (ag_state == AG_DISC) begin
      ci_in.drop               = 1'b1;
      ci_in.entry.buf_count    = 8'(cur.bufs);
      ci_in.entry.desc_idx     = cur_idx0;
      ci_in.entry.flags.no_buf = d_no_buf;
    end else begin
      ci_in.entry.length    = 16'(cur_frm.len);
      ci_in.entry.buf_count = 8'(cur.bufs);
      ci_in.entry.desc_idx  = cur_idx0;
      ci_in.entry.l3_type   = cur_frm.l3_type;
      ci_in.entry.l4_type   = cur_frm.l4_type;
      ci_in.entry.vlan_tci  = cur_frm.vlan_tci;
      ci_in.entry.rss_hash  = cur_frm.rss_hash;
      ci_in.entry.hash_type = cur_frm.hash_type;
      ci_in.entry.flags     = cur_frm.flags;
    end
  end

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

  // ------------------------------------------------------------------ W
  ebt_rxdma_w #(
    .Cfg       (Cfg),
    .RowCredits(RowCredits),
    .WiDepth   (WiDepth)
  ) u_w (
    .clk             (clk),
    .rst_n           (rst_n),
    .wi_in_valid     (wi_in_valid),
    .wi_in_disc      (wi_in.disc),
    .wi_in_beats     (wi_in.beats),
    .wi_in_frame_last(wi_in.frame_last),
    .wi_in_last_bytes(wi_in.last_bytes),
    .wi_count        (wi_count),
    .row_valid       (row_valid),
    .row             (row),
    .row_data        (row_data),
    .row_credit      (row_credit),
    .rel_valid       (rel_valid),
    .rel             (rel),
    .w_valid         (w_valid),
    .w_ready         (w_ready),
    .w_data          (w_data),
    .w_strb          (w_strb),
    .w_last          (w_last),
    .frame_done      (frm_done_rel)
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

  assign ci_q = ci_head.q;
  assign cmpl_free = !cmpl_valid || cmpl_ready;
  assign ret_ok = (alloc_ptr != ret_ptr) && tag_done[ret_tag];
  assign ret_frame = tag_last[ret_tag];
  assign ret_err = frame_err || tag_err[ret_tag];
  assign ret_discard = (q_epoch[ci_q] != ci_head.epoch) || !q_live[ci_q];
  assign ret_step    = ret_ok && (!ret_frame || tag_dummy[ret_tag] ||
                                  (ci_valid && cmpl_free && qerr_in_ready));
  assign ci_pop = ret_step && ret_frame && !tag_dummy[ret_tag];
  assign ret_now = ret_step && ret_frame;
  assign retire_valid = ret_now || sel_skip;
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
  assign ret_cmpl = ci_pop && !ret_discard && (!ci_head.drop || ci_head.entry.flags.no_buf);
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

  // Room in these FIFOs is guaranteed by the credits and checks above.
  logic unused_ready;
  assign unused_ready = sel_in_ready ^ frmq_in_ready ^ desc_in_ready;

endmodule
