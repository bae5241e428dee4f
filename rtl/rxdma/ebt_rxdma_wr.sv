// ebt_rxdma_wr: receive DMA writer: issue, payload writes, retirement, completions.
// Function: frame issue (ebt_rxdma_wr_iss): each selected frame is asked of rxbuf and its
//           descriptors of dfetch, with a frame credit, descriptor room, ring entries and
//           write slots (ebt_rxdma_resv) taken first. Here: the payload is written into
//           consecutive buffers of the queue's buffer size, one AW per piece split at buffer
//           ends and 4 KB boundaries, each with its own ring entry (AXI tag = entry, or a
//           free tag mapped to it where the ring is wider; at most Outst writes without
//           response), and rows stream onto W (ebt_rxdma_w), each released to rxbuf once its
//           last beat has left. A frame whose queue was disabled or re-enabled since issue
//           (epoch), stopped before issue or by a write error, or that rxbuf found flushed,
//           is consumed without writes under an entry that is done at once, so retirement
//           stays in selection order. Retirement (ebt_rxdma_wr_ret): a frame retires when
//           every entry up to its last has its response, and only then is its completion
//           requested; a write error stops the queue and is reported once; frames without an
//           ordinary completion give a drop event.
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
  // to ebt_rxdma: queue stopped by a write error, frame retired (in ring order, or a stale
  // selection dropped before issue), head selection popped (issued or dropped as stale)
  output logic                           stop_valid,
  output logic             [  QIdxW-1:0] stop_q,
  output logic                           retire_valid,
  output logic                           retire_skip,
  output logic                           sel_popped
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

  // ------------------------------------------------------------------ issue
  // The reservation reads the head's queue, function, pieces and drop; the issue the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  sel_t                sel_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                sel_pop;
  logic                sel_skip;
  logic                iss_take;
  logic  [FrmCntW-1:0] frm_inflight;  // frames asked of rxbuf and not yet done on W
  meta_t               iss;
  logic                iss_finish;
  logic                frm_done_rel;  // a frame's last row was released
  logic                frm_done_empty;  // an empty frame was consumed
  logic                desc_pop;
  logic                meta_in_ready;
  logic                ret_now;
  logic                resv_ok;  // ring entries and write slots for the head selection
  logic  [        3:0] resv_slots;
  logic                resv_part;

  ebt_rxdma_wr_iss #(
    .Cfg       (Cfg),
    .FrmCredits(FrmCredits),
    .DescDepth (DescDepth),
    .sel_t     (sel_t),
    .meta_t    (meta_t)
  ) u_iss (
    .clk           (clk),
    .rst_n         (rst_n),
    .sel_valid     (sel_valid),
    .sel_q         (sel_q),
    .sel_func      (sel_func),
    .sel_buf_log2  (sel_buf_log2),
    .sel_bufs      (sel_bufs),
    .sel_pieces    (sel_pieces),
    .sel_drop      (sel_drop),
    .sel_room      (sel_room),
    .q_on          (q_on),
    .q_epoch       (q_epoch),
    .sel_head      (sel_head),
    .sel_pop       (sel_pop),
    .sel_skip      (sel_skip),
    .iss_take      (iss_take),
    .resv_ok       (resv_ok),
    .resv_slots    (resv_slots),
    .resv_part     (resv_part),
    .ret_now       (ret_now),
    .frm_done_rel  (frm_done_rel),
    .frm_done_empty(frm_done_empty),
    .desc_pop      (desc_pop),
    .frm_inflight  (frm_inflight),
    .deq_valid     (deq_valid),
    .deq_ready     (deq_ready),
    .deq           (deq),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req      (desc_req),
    .iss_finish    (iss_finish),
    .iss           (iss),
    .meta_in_ready (meta_in_ready)
  );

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
  logic              tag_room;
  logic [OutstW-1:0] wr_outst;  // AXI writes loaded into the AW register, no response yet
  logic              wr_room;
  logic [    TagW:0] ring_used;
  logic              tag_alloc;
  logic              tag_alloc_last;
  logic              tag_alloc_dummy;
  logic              tag_alloc_done;
  logic [   IdW-1:0] load_id;  // AXI tag of the AW loaded
  logic [   IdW-1:0] b_id;  // AXI tag of the write response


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
  // Mapped to ring entries in ebt_rxdma_wr_ret.
  assign b_id            = b.tag[IdW-1:0];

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
  ebt_rxdma_wr_ret #(
    .Cfg     (Cfg),
    .RetDepth(RetDepth),
    .cinfo_t (cinfo_t)
  ) u_ret (
    .clk            (clk),
    .rst_n          (rst_n),
    .q_live         (q_live),
    .q_epoch        (q_epoch),
    .tag_alloc      (tag_alloc),
    .tag_alloc_last (tag_alloc_last),
    .tag_alloc_done (tag_alloc_done),
    .tag_alloc_dummy(tag_alloc_dummy),
    .tag_room       (tag_room),
    .ring_used      (ring_used),
    .b_valid        (b_valid),
    .b_id           (b_id),
    .aw_load        (aw_load),
    .load_id        (load_id),
    .b_err          (axi_resp_err(b.resp)),
    .ci_push        (ci_push),
    .ci_in          (ci_in),
    .ci_in_ready    (ci_in_ready),
    .cmpl_valid     (cmpl_valid),
    .cmpl_ready     (cmpl_ready),
    .cmpl           (cmpl),
    .qerr_valid     (qerr_valid),
    .qerr_ready     (qerr_ready),
    .qerr           (qerr),
    .drop_valid     (drop_valid),
    .drop           (drop),
    .drop_gen       (drop_gen),
    .stop_valid     (stop_valid),
    .stop_q         (stop_q),
    .ret_now        (ret_now)
  );

  assign retire_valid = ret_now || sel_skip;
  assign retire_skip  = sel_skip;
  assign sel_popped   = sel_pop;

  // Room in these FIFOs is guaranteed by the credits and checks above.
  logic unused_ready;
  assign unused_ready = frmq_in_ready ^ desc_in_ready;

endmodule
