// ebt_rxbuf_wr: receive buffer port writer (one per Ethernet port).
// Function: takes the port's classification records and asks the admission unit for each
//           frame, once per subscribed function for a replicated one (decisions run ahead
//           of the data, up to two frames); holds the frame's beats in a staging FIFO
//           until its decision; stores an admitted frame's beats in rows of four beats (one
//           cell each) taken from the free-cell list, linking each cell to the next;
//           discards a refused frame's beats. At frame end it returns the
//           unused part of the frame's reservation and hands the frame, joined with its
//           end-of-frame status, to the enqueue engine. The next frame's decision is taken
//           with the current frame's last beat, so a frame costs one cycle per beat.
// Latency:  classification to decision 3..5 cycles (one in the input slice); a completed
//           row waits in the row register until its write grant (wr_gnt); the writer asks
//           for an odd cycle (wr_hold) when the next row completes while one still waits;
//           the status is registered (one cycle) before the frame is handed on.
// Handshakes: rxparse data, status and rxclass records are valid/ready (the record's and
//           the status's ready are flops of their register slices); the admission response,
//           the cell grant and the write grant have no ready; fin is valid/ready.
module ebt_rxbuf_wr
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned DataW = Cfg.data_w,
  localparam int unsigned KeepW = DataW / 8,
  localparam int unsigned BeatB = DataW / 8,
  localparam int unsigned BeatBW = $clog2(BeatB) + 1,
  localparam int unsigned RowW = RXB_ROW_BEATS * DataW,
  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned CellW = $clog2(NumCells),
  localparam int unsigned MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                     Cfg.rx_cell_bytes,
  localparam int unsigned NcW = $clog2(MaxCells + 1),
  localparam int unsigned NumFunc = Cfg.num_func
) (
  input  logic                           clk,
  input  logic                           rst_n,
  // classification record (rxclass)
  input  logic                           cls_valid,
  output logic                           cls_ready,
  input  ebt_rx_cls_t                    cls,
  // frame beats (rxparse)
  input  logic                           beat_valid,
  output logic                           beat_ready,
  input  logic           [    DataW-1:0] beat_data,
  input  logic           [    KeepW-1:0] beat_keep,
  input  logic                           beat_last,
  // end-of-frame status (rxparse)
  input  logic                           status_valid,
  output logic                           status_ready,
  input  ebt_rx_status_t                 status,
  // admission request and response (admission unit)
  output logic                           adm_req_valid,
  output ebt_rx_cls_t                    adm_req,
  output logic                           adm_req_shared,              // for a replicated frame
  output logic                           adm_req_phys_held,           // frame already reserved
  output logic                           adm_req_qbad,                // no valid default queue
  // default RX queue of every function, absolute, and whether it is in range
  input  logic           [    QID_W-1:0] defq_abs         [NumFunc],
  input  logic                           defq_ok          [NumFunc],
  input  logic                           adm_rsp_valid,
  input  logic                           adm_rsp_admit,
  input  logic                           adm_rsp_bucket,
  // free-cell grant (free list)
  output logic                           alloc_req,
  input  logic                           alloc_gnt,
  input  logic           [    CellW-1:0] alloc_cell,
  // row write when granted (cell RAM and next-cell RAM)
  output logic                           wr_want,                     // a row waits
  output logic                           wr_hold,                     // and holds the writer
  input  logic                           wr_gnt,
  output logic                           wr_en,
  output logic           [    CellW-1:0] wr_cell,
  output logic           [     RowW-1:0] wr_data,
  output logic                           link_en,
  output logic           [    CellW-1:0] link_cell,
  output logic           [    CellW-1:0] link_next,
  // unused reservation returned at frame end (admission unit)
  output logic                           trim_valid,
  output logic           [      NcW-1:0] trim_cells,
  // stored frame with its status (enqueue engine)
  output logic                           fin_valid,
  input  logic                           fin_ready,
  output logic           [    CellW-1:0] fin_first_cell,
  output logic           [      NcW-1:0] fin_ncells,
  output logic           [FRM_LEN_W-1:0] fin_len,
  output logic                           fin_trunc,
  output logic                           fin_bucket,
  output ebt_rx_cls_t                    fin_cls,
  output logic                           fin_rep,
  output logic           [  NumFunc-1:0] fin_rep_admit,
  output logic           [  NumFunc-1:0] fin_rep_bucket,
  output ebt_rx_status_t                 fin_status
);

  localparam int unsigned StageDepth = 32;  // >= RX_HDR_BEATS + RX_CLS_LAT (Dual 19, Compact 26)
  localparam int unsigned MaxBeats = MaxCells * RXB_ROW_BEATS;
  localparam int unsigned BeatCntW = $clog2(MaxBeats + 1);
  localparam int unsigned StageW = DataW + 1 + BeatBW;

  typedef struct packed {
    logic               admit;
    logic               bucket;
    logic               rep;         // replicated: destinations in rep_admit
    logic [NumFunc-1:0] rep_admit;
    logic [NumFunc-1:0] rep_bucket;
    ebt_rx_cls_t        cls;
  } dec_t;

  typedef struct packed {
    logic                 admit;
    logic [CellW-1:0]     first_cell;
    logic [NcW-1:0]       ncells;
    logic [FRM_LEN_W-1:0] len;
    logic                 trunc;
    logic                 bucket;
    logic                 rep;
    logic [NumFunc-1:0]   rep_admit;
    logic [NumFunc-1:0]   rep_bucket;
    ebt_rx_cls_t          cls;
  } fin_t;

  typedef enum logic [1:0] {
    WR_IDLE    = 2'd0,  // waiting for the next decision
    WR_STORE   = 2'd1,  // storing an admitted frame
    WR_DISCARD = 2'd2   // dropping a refused frame's beats
  } wr_state_e;

  // ------------------------------------------------------------------ staging FIFO
  logic [BeatBW-1:0] in_bytes;
  logic              stg_in_ready;
  logic              stg_valid;
  logic              stg_pop;
  logic [StageW-1:0] stg_out;
  logic [ DataW-1:0] stg_data;
  logic              stg_last;
  logic [BeatBW-1:0] stg_bytes;

  always_comb begin
    in_bytes = '0;
    for (int i = 0; i < KeepW; i++) begin
      in_bytes = in_bytes + BeatBW'(beat_keep[i]);
    end
  end

  assign beat_ready = stg_in_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // not used: in_ready gives room
  logic [$clog2(StageDepth+1)-1:0] stg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  ebt_fifo #(
    .Width   (StageW),
    .Depth   (StageDepth),
    .RamBased(1'b1)
  ) u_stage (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (beat_valid),
    .in_ready  (stg_in_ready),
    .in_data   ({beat_data, beat_last, in_bytes}),
    .out_valid (stg_valid),
    .out_ready (stg_pop),
    .out_data  (stg_out),
    .fifo_count(stg_count)
  );

  assign {stg_data, stg_last, stg_bytes} = stg_out;

  // ------------------------------------------------------------------ status register
  // The status is registered before it meets the enqueue engine's arbitration, so neither
  // status_ready nor any enqueue decision is combinational from rxparse's status_valid.
  logic           st_valid;
  logic           st_ready;
  ebt_rx_status_t st;

  ebt_reg_slice #(
    .Width($bits(ebt_rx_status_t))
  ) u_st (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (status_valid),
    .in_ready (status_ready),
    .in_data  (status),
    .out_valid(st_valid),
    .out_ready(st_ready),
    .out_data (st)
  );

  // ------------------------------------------------------------------ classification slice
  // The classification record enters through a register slice, so cls_ready is a flop (the
  // slice's free skid entry) and not a function of the admission responses of both ports,
  // which the decision FIFO's room and the replication state depend on.
  logic        cr_valid;  // record out of the slice
  ebt_rx_cls_t cr;
  logic        cls_take;

  ebt_reg_slice #(
    .Width($bits(ebt_rx_cls_t))
  ) u_cls (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cls_valid),
    .in_ready (cls_ready),
    .in_data  (cls),
    .out_valid(cr_valid),
    .out_ready(cls_take),
    .out_data (cr)
  );

  // ------------------------------------------------------------------ admission (runs ahead)
  // A unicast frame needs one decision; a replicated frame one per subscribed function,
  // lowest function first, the first admitted one taking the frame's physical reservation.
  logic adm_busy;
  logic dec_in_ready;
  logic dec_valid;
  logic dec_pop;
  dec_t dec_head;
  logic [1:0] dec_count;
  ebt_rx_cls_t a_cls;  // record being decided
  logic a_rep;  // it is replicated
  logic a_phys;  // a destination has been admitted
  logic [NumFunc-1:0] rep_left;  // functions still to decide
  logic [NumFunc-1:0] rep_admit;
  logic [NumFunc-1:0] rep_bucket;
  logic rep_found;
  logic [ebt_cfg_pkg::idx_w(NumFunc)-1:0] rep_f;
  logic [NumFunc-1:0] rep_bit;
  logic a_final;  // this response ends the frame's decisions
  logic dec_push;
  dec_t dec_in;
  logic [NumFunc-1:0] cls_map;

  ebt_prio_enc #(
    .N(NumFunc)
  ) u_rep (
    .req  (rep_left),
    .found(rep_found),
    .idx  (rep_f)
  );

  assign rep_bit = NumFunc'(1) << rep_f;
  assign a_final = !a_rep || ((rep_left & ~rep_bit) == '0);
  assign dec_push = adm_busy && adm_rsp_valid && a_final;
  assign cls_map = cr.func_map[NumFunc-1:0];

  // A record is taken only when its decision is sure to find room in the decision FIFO;
  // a new record may be taken in the cycle the previous decision arrives, when the FIFO is
  // empty or the writer takes its head in that cycle (the FIFO then holds one entry after
  // the push, and the next decision arrives two cycles later at the earliest).
  assign cls_take = cr_valid && (adm_busy ? (dec_push && ((dec_count == 2'd0) || dec_pop)) :
                                             (dec_count != 2'd2));
  assign adm_req_valid = adm_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_busy <= 1'b0;
    end else if (cls_take) begin
      adm_busy <= 1'b1;
    end else if (dec_push) begin
      adm_busy <= 1'b0;
    end
  end

  // A replicated record without subscribers is decided as a miss.
  always_ff @(posedge clk) begin
    if (cls_take) begin
      a_cls      <= cr;
      a_rep      <= cr.replicate && !cr.drop && (cls_map != '0);
      a_phys     <= 1'b0;
      rep_left   <= cls_map;
      rep_admit  <= '0;
      rep_bucket <= '0;
      if (cr.replicate && (cls_map == '0)) begin
        a_cls.drop <= 1'b1;
      end
    end else if (adm_busy && adm_rsp_valid && a_rep) begin
      rep_left <= rep_left & ~rep_bit;
      a_phys   <= a_phys || adm_rsp_admit;
      if (adm_rsp_admit) begin
        rep_admit[rep_f] <= 1'b1;
      end
      rep_bucket[rep_f] <= adm_rsp_bucket;
    end
  end

  always_comb begin
    adm_req = a_cls;
    if (a_rep) begin
      adm_req.replicate = 1'b0;
      adm_req.func      = FUNC_W'(rep_f);
      adm_req.qid       = defq_abs[rep_f];
    end
  end
  assign adm_req_shared    = a_rep;
  assign adm_req_phys_held = a_phys;
  assign adm_req_qbad      = a_rep && !defq_ok[rep_f];

  always_comb begin
    dec_in                   = '0;
    dec_in.cls               = a_cls;
    dec_in.rep               = a_rep;
    dec_in.bucket            = adm_rsp_bucket;
    dec_in.rep_admit         = rep_admit | (adm_rsp_admit ? rep_bit : '0);
    dec_in.rep_bucket        = rep_bucket;
    dec_in.rep_bucket[rep_f] = adm_rsp_bucket;
    dec_in.admit             = a_rep ? (dec_in.rep_admit != '0) : adm_rsp_admit;
  end

  ebt_fifo #(
    .Width   ($bits(dec_t)),
    .Depth   (2),
    .RamBased(1'b0)
  ) u_dec (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (dec_push),
    .in_ready  (dec_in_ready),
    .in_data   (dec_in),
    .out_valid (dec_valid),
    .out_ready (dec_pop),
    .out_data  (dec_head),
    .fifo_count(dec_count)
  );

  // rep_found is high whenever a_rep: the map is never empty then.
  logic unused_rep_found;
  assign unused_rep_found = rep_found;

  // ------------------------------------------------------------------ frame state
  wr_state_e state;
  /* verilator lint_off UNUSEDSIGNAL */  // admit is consumed when the decision is popped
  dec_t cur;  // decision of the frame being written
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BeatCntW-1:0] beat_cnt;  // beats of the frame popped so far
  logic [NcW-1:0] ncells;  // cells taken by the frame so far
  logic [CellW-1:0] first_cell;
  logic [CellW-1:0] row_cell;  // cell of the row being filled
  logic [CellW-1:0] prev_cell;  // cell before it in the frame
  logic row_has_prev;
  logic [FRM_LEN_W-1:0] stored_len;
  logic trunc;
  logic [DataW-1:0] acc_data[RXB_ROW_BEATS];

  // rows waiting for the write slot
  logic wt_valid;
  logic [RowW-1:0] wt_data;
  logic [CellW-1:0] wt_cell;
  logic [CellW-1:0] wt_prev;
  logic wt_has_prev;
  logic wt_end;  // last row of its frame
  logic [2:0] rows_done;  // frames whose last row is in the RAM, not yet handed on

  logic fin_in_ready;
  logic fin_push;
  logic beat_store;  // the popped beat is written into a row
  logic row_start;
  logic row_close;  // the popped beat completes a row
  logic wt_free;  // the wait register can take a row this cycle
  logic can_pop;
  logic [1:0] row_idx;
  logic frame_end;
  logic [NcW-1:0] ncells_final;

  assign row_idx = beat_cnt[1:0];
  assign beat_store = (state == WR_STORE) && (beat_cnt < BeatCntW'(MaxBeats));
  assign row_start = beat_store && (row_idx == 2'd0);
  assign row_close = beat_store && ((row_idx == 2'd3) || stg_last);
  assign wt_free = !wt_valid || wr_gnt;
  // A granted cell is always used: the request carries every other pop condition.
  assign alloc_req  = (state == WR_STORE) && stg_valid && row_start && (!row_close || wt_free) &&
                      (!stg_last || fin_in_ready);

  always_comb begin
    can_pop = 1'b0;
    if (state == WR_DISCARD) begin
      can_pop = !stg_last || fin_in_ready;
    end else if (state == WR_STORE) begin
      can_pop = (!row_start || alloc_gnt) && (!row_close || wt_free) && (!stg_last || fin_in_ready);
    end
  end

  assign stg_pop      = stg_valid && can_pop;
  assign frame_end    = stg_pop && stg_last;
  // The next decision is taken in the cycle of the frame's last beat, so that the next
  // frame's first beat can be popped in the following cycle.
  assign dec_pop      = dec_valid && ((state == WR_IDLE) || frame_end);
  assign ncells_final = ncells + NcW'(row_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= WR_IDLE;
    end else if (dec_pop) begin
      state <= dec_head.admit ? WR_STORE : WR_DISCARD;
    end else if (frame_end) begin
      state <= WR_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_pop) begin
      cur <= dec_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_cnt   <= '0;
      ncells     <= '0;
      stored_len <= '0;
      trunc      <= 1'b0;
    end else if (dec_pop) begin
      beat_cnt   <= '0;
      ncells     <= '0;
      stored_len <= '0;
      trunc      <= 1'b0;
    end else if (stg_pop && (state == WR_STORE)) begin
      if (beat_store) begin
        beat_cnt   <= beat_cnt + 1'b1;
        stored_len <= stored_len + FRM_LEN_W'(stg_bytes);
      end else begin
        trunc <= 1'b1;
      end
      if (row_start) begin
        ncells <= ncells + 1'b1;
      end
    end
  end

  // Row assembly: the cell is taken at the first beat of the row.
  always_ff @(posedge clk) begin
    if (stg_pop && row_start) begin
      row_cell     <= alloc_cell;
      prev_cell    <= row_cell;
      row_has_prev <= (beat_cnt != '0);
      if (beat_cnt == '0) begin
        first_cell <= alloc_cell;
      end
    end
  end

  for (genvar b = 0; b < RXB_ROW_BEATS; b++) begin : g_acc
    always_ff @(posedge clk) begin
      if (stg_pop && beat_store && (row_idx == 2'(b))) begin
        acc_data[b] <= stg_data;
      end
    end
  end

  // ------------------------------------------------------------------ wait register, slot write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_valid <= 1'b0;
    end else if (stg_pop && row_close) begin
      wt_valid <= 1'b1;
    end else if (wr_gnt) begin
      wt_valid <= 1'b0;
    end
  end

  // The writer is held when a row is ready to close while the previous one still waits:
  // only then does it need a write grant in an odd (read) cycle.
  assign wr_want = wt_valid;
  assign wr_hold = wt_valid && (state == WR_STORE) && stg_valid && row_close;

  // A truncated frame ends after its last stored row closed: mark that row, or count the
  // frame as written when the row has already left.
  logic trunc_end;
  logic trunc_row_waiting;
  assign trunc_end         = frame_end && (state == WR_STORE) && !beat_store;
  assign trunc_row_waiting = trunc_end && wt_valid && !wr_gnt;

  always_ff @(posedge clk) begin
    if (trunc_row_waiting) begin
      wt_end <= 1'b1;
    end else if (stg_pop && row_close) begin
      for (int b = 0; b < RXB_ROW_BEATS; b++) begin
        wt_data[b*DataW+:DataW] <= (row_idx == 2'(b)) ? stg_data : acc_data[b];
      end
      wt_cell     <= row_start ? alloc_cell : row_cell;
      wt_prev     <= row_start ? row_cell : prev_cell;
      wt_has_prev <= row_start ? (beat_cnt != '0) : row_has_prev;
      wt_end      <= stg_last;
    end
  end

  assign wr_en      = wr_gnt && wt_valid;
  assign wr_cell    = wt_cell;
  assign wr_data    = wt_data;
  assign link_en    = wr_en && wt_has_prev;
  assign link_cell  = wt_prev;
  assign link_next  = wt_cell;

  // ------------------------------------------------------------------ frame end
  assign trim_valid = frame_end && (state == WR_STORE);
  assign trim_cells = NcW'(MaxCells) - ncells_final;
  assign fin_push   = frame_end;

  fin_t fin_in;
  fin_t fin_head;
  logic fin_q_valid;
  logic fin_pop;

  always_comb begin
    fin_in            = '0;
    fin_in.admit      = (state == WR_STORE);
    fin_in.first_cell = (beat_cnt == '0) ? alloc_cell : first_cell;
    fin_in.ncells     = ncells_final;
    fin_in.len        = stored_len + (beat_store ? FRM_LEN_W'(stg_bytes) : '0);
    fin_in.trunc      = trunc || trunc_end;
    fin_in.bucket     = cur.bucket;
    fin_in.rep        = cur.rep;
    fin_in.rep_admit  = cur.rep_admit;
    fin_in.rep_bucket = cur.rep_bucket;
    fin_in.cls        = cur.cls;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // not used: in_ready gives room
  logic [2:0] fin_count;
  /* verilator lint_on UNUSEDSIGNAL */
  ebt_fifo #(
    .Width   ($bits(fin_t)),
    .Depth   (4),
    .RamBased(1'b0)
  ) u_fin (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (fin_push),
    .in_ready  (fin_in_ready),
    .in_data   (fin_in),
    .out_valid (fin_q_valid),
    .out_ready (fin_pop),
    .out_data  (fin_head),
    .fifo_count(fin_count)
  );

  // A stored frame goes on once its status has arrived and its last row is in the RAM;
  // the status of a refused frame is consumed here.
  logic fin_rows_ok;
  assign fin_rows_ok = (rows_done != '0);
  assign fin_valid = fin_q_valid && fin_head.admit && st_valid && fin_rows_ok;
  assign fin_pop = fin_q_valid && st_valid && (fin_head.admit ? (fin_rows_ok && fin_ready) : 1'b1);
  assign st_ready = fin_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_done <= '0;
    end else begin
      rows_done <= rows_done + 3'(wr_en && wt_end) + 3'(trunc_end && !trunc_row_waiting) -
                   3'(fin_pop && fin_head.admit);
    end
  end

  assign fin_first_cell = fin_head.first_cell;
  assign fin_ncells     = fin_head.ncells;
  assign fin_len        = fin_head.len;
  assign fin_trunc      = fin_head.trunc;
  assign fin_rep        = fin_head.rep;
  assign fin_rep_admit  = fin_head.rep_admit;
  assign fin_rep_bucket = fin_head.rep_bucket;
  assign fin_bucket     = fin_head.bucket;
  assign fin_cls        = fin_head.cls;
  assign fin_status     = st;

  // dec_in_ready is always high: a record is taken only with the FIFO empty.
  logic unused_dec_in_ready;
  assign unused_dec_in_ready = dec_in_ready;

endmodule
