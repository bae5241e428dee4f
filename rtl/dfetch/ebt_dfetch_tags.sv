// ebt_dfetch_tags: descriptor read tags, read-data placement and in-order retirement.
// Function: a flop table of Cfg.desc_rd_outst tags. A free tag is taken by a priority
//           encoder when the engine pops a work-list entry, activated when the read is
//           issued, and records {queue, first index, count, epoch}. Each returning beat
//           (any tag order, beat-interleaved) is written at the reserved cache slots: slot
//           = ring index mod 16 and lane = ring index mod descriptors-per-beat, so a beat
//           lands in one cache row with a lane write enable. A per-tag age matrix orders the
//           reads of one queue; a completed read retires only when no older read of its
//           queue is outstanding, so the valid index advances over contiguous slots only.
//           The first failing beat (SLVERR/DECERR) or zero-length TX descriptor fixes the
//           kept count; the kept TX descriptors' eop and tso flags are collected by slot.
//           A disable marks the queue's tags stale: their beats are dropped and they retire
//           without an engine event.
// Latency:  R beat registered, cache write in the next cycle; done to retire event 1 cycle.
// Handshakes: retire valid/ready (payload may change while not accepted); R has no ready.
module ebt_dfetch_tags
  import ebt_pkg::*;
  import ebt_dfetch_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW    = Cfg.data_w,
  localparam int unsigned           NumTags  = Cfg.desc_rd_outst,
  localparam int unsigned           TagW     = ebt_cfg_pkg::idx_w(NumTags),
  localparam int unsigned           QW       = ebt_cfg_pkg::idx_w(Cfg.num_txq),
  localparam int unsigned           TxLanes  = DataW / (TX_DESC_BYTES * 8),
  localparam int unsigned           RxLanes  = DataW / (RX_DESC_BYTES * 8),
  localparam int unsigned           TxLaneLg = $clog2(TxLanes),
  localparam int unsigned           RxLaneLg = $clog2(RxLanes),
  localparam int unsigned           TxRowQW  = DF_SLOT_W - TxLaneLg,
  localparam int unsigned           RxRowQW  = DF_SLOT_W - RxLaneLg,
  localparam int unsigned           TxRowW   = QW + TxRowQW,
  localparam int unsigned           RxRowW   = QW + RxRowQW
) (
  input  logic                          core_clk,
  input  logic                          core_rst_n,
  // Tag reservation at work-list pop, release when no read is issued
  output logic                          alloc_ok,
  output logic           [DF_TAG_W-1:0] alloc_tag,
  input  logic                          alloc_take,
  input  logic                          rel_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // upper tag bits are zero below 32 tags
  input  logic           [DF_TAG_W-1:0] rel_tag,
  /* verilator lint_on UNUSEDSIGNAL */
  // Read issued
  input  logic                          act_valid,
  input  df_act_t                       act,
  // Queue disabled: its outstanding reads become stale
  input  logic                          stale_valid,
  input  logic           [ DF_QX_W-1:0] stale_qx,
  // Outstanding-read query of the drain acknowledgement
  input  logic           [ DF_QX_W-1:0] busy_qx,
  output logic                          busy,
  // AXI read data (no ready)
  input  logic                          axi_dfetch_r_valid,
  input  logic           [   DataW-1:0] axi_dfetch_r_data,
  input  ebt_axi_rinfo_t                axi_dfetch_r,
  // Cache writes
  output logic           [ TxLanes-1:0] txc_wr_en,
  output logic           [  TxRowW-1:0] txc_wr_row,
  output logic           [ RxLanes-1:0] rxc_wr_en,
  output logic           [  RxRowW-1:0] rxc_wr_row,
  output logic           [   DataW-1:0] cache_wr_data,
  // Retirement to the engine
  output logic                          ret_valid,
  input  logic                          ret_ready,
  output df_ev_t                        ret_ev
);

  if (NumTags < 2 || NumTags > (1 << DF_TAG_W)) begin : g_bad_tags
    $error("ebt_dfetch_tags: desc_rd_outst must be 2..32");
  end
  if (TxLanes < 1 || RxLanes > DF_SLOTS) begin : g_bad_lanes
    $error("ebt_dfetch_tags: data width must hold 1 to 16 descriptors");
  end

  typedef enum logic [1:0] {
    TAG_FREE   = 2'd0,
    TAG_ALLOC  = 2'd1,  // reserved by a popped work-list entry
    TAG_ACTIVE = 2'd2,  // read issued, beats arriving
    TAG_DONE   = 2'd3   // last beat seen, waiting for older reads of the queue
  } tag_state_e;

  localparam int unsigned BeatW = 4;  // beats of one read, 1..9 (8 descriptors, unaligned)

  tag_state_e                       tag_st    [NumTags];
  logic                             tag_stale [NumTags];
  logic            [   NumTags-1:0] tag_older [NumTags];
  logic            [   DF_QX_W-1:0] tag_qx    [NumTags];
  logic            [RING_IDX_W-1:0] tag_start [NumTags];
  logic            [DF_BATCH_W-1:0] tag_n     [NumTags];
  logic            [   EPOCH_W-1:0] tag_epoch [NumTags];
  logic            [     BeatW-1:0] tag_beat  [NumTags];
  logic                             tag_bad   [NumTags];
  logic            [DF_BATCH_W-1:0] tag_badoff[NumTags];
  ebt_qerr_cause_e                  tag_cause [NumTags];
  logic            [  DF_SLOTS-1:0] tag_eop   [NumTags];
  logic            [  DF_SLOTS-1:0] tag_tso   [NumTags];
  logic            [  DF_CNT_W-1:0] tag_pkts  [NumTags];

  // ------------------------------------------------------------------ allocation
  logic            [   NumTags-1:0] free_vec;
  logic            [      TagW-1:0] free_idx;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      free_vec[t] = (tag_st[t] == TAG_FREE);
    end
  end

  ebt_prio_enc #(
    .N(NumTags)
  ) u_free_enc (
    .req  (free_vec),
    .found(alloc_ok),
    .idx  (free_idx)
  );

  assign alloc_tag = DF_TAG_W'(free_idx);

  // ------------------------------------------------------------------ R beat, stage s0
  logic                       r_valid_s0;
  logic           [DataW-1:0] r_data_s0;
  ebt_axi_rinfo_t             r_info_s0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      r_valid_s0 <= 1'b0;
    end else begin
      r_valid_s0 <= axi_dfetch_r_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (axi_dfetch_r_valid) begin
      r_data_s0 <= axi_dfetch_r_data;
      r_info_s0 <= axi_dfetch_r;
    end
  end

  // ------------------------------------------------------------------ R beat, stage s1
  logic [TagW-1:0] bt;
  logic b_rx;
  logic b_err;
  logic [2:0] b_smod;  // first index mod lanes
  logic [RxLanes-1:0] b_lane_ok;  // lane holds a descriptor of the read
  logic [RxLanes-1:0] b_keep;  // lane is kept (before the first failure)
  logic [RxLanes-1:0] b_zero;  // TX lane with a zero length
  logic [6:0] b_off[RxLanes];  // offset of the lane's descriptor in the read
  logic [6:0] b_first_off;
  logic b_new_bad;
  logic [6:0] b_new_off;
  ebt_qerr_cause_e b_new_cause;
  logic [6:0] b_lim;
  logic [TxRowQW-1:0] b_tx_rowq;
  logic [RxRowQW-1:0] b_rx_rowq;
  logic [DF_SLOTS-1:0] b_eop;
  logic [DF_SLOTS-1:0] b_tso;
  logic [DF_CNT_W-1:0] b_pkts;
  logic b_write;

  assign bt    = r_info_s0.tag[TagW-1:0];
  assign b_rx  = tag_qx[bt][DF_QX_W-1];
  assign b_err = axi_resp_err(r_info_s0.resp);

  always_comb begin
    b_smod = b_rx ? 3'(tag_start[bt] & RING_IDX_W'(RxLanes - 1))
                  : 3'(tag_start[bt] & RING_IDX_W'(TxLanes - 1));
    for (int l = 0; l < RxLanes; l++) begin
      if (b_rx) begin
        b_off[l] = 7'((int'(tag_beat[bt]) << RxLaneLg) + l - int'(b_smod));
      end else begin
        b_off[l] = 7'((int'(tag_beat[bt]) << TxLaneLg) + l - int'(b_smod));
      end
      b_lane_ok[l] = (b_rx || (l < TxLanes)) && !b_off[l][6] && (b_off[l] < 7'(tag_n[bt]));
    end
    b_first_off = (tag_beat[bt] == '0) ? 7'd0
                  : (b_rx ? 7'((int'(tag_beat[bt]) << RxLaneLg) - int'(b_smod))
                          : 7'((int'(tag_beat[bt]) << TxLaneLg) - int'(b_smod)));
  end

  // Zero-length TX descriptors (bytes 8-9 of a 16-byte descriptor).
  always_comb begin
    b_zero = '0;
    for (int l = 0; l < TxLanes; l++) begin
      b_zero[l] = b_lane_ok[l] && !b_rx && (r_data_s0[l*TX_DESC_BYTES*8+ADDR_W+:BUF_LEN_W] == '0);
    end
  end

  // First failure of the read: an error beat or the lowest zero-length lane.
  always_comb begin
    b_new_bad   = 1'b0;
    b_new_off   = 7'd0;
    b_new_cause = QERR_DESC_RD;
    if (!tag_bad[bt] && !tag_stale[bt]) begin
      if (b_err) begin
        b_new_bad = 1'b1;
        b_new_off = b_first_off;
      end else begin
        for (int l = RxLanes - 1; l >= 0; l--) begin
          if (b_zero[l]) begin
            b_new_bad   = 1'b1;
            b_new_off   = b_off[l];
            b_new_cause = QERR_BAD_DESC;
          end
        end
      end
    end
    if (tag_bad[bt]) begin
      b_lim = 7'(tag_badoff[bt]);
    end else if (b_new_bad) begin
      b_lim = b_new_off;
    end else begin
      b_lim = 7'(DF_SLOTS);
    end
  end

  assign b_tx_rowq = tag_start[bt][TxLaneLg+:TxRowQW] + TxRowQW'(tag_beat[bt]);
  assign b_rx_rowq = tag_start[bt][RxLaneLg+:RxRowQW] + RxRowQW'(tag_beat[bt]);
  assign b_write   = r_valid_s0 && !tag_stale[bt] && !b_err;

  // Flag bits of a TX descriptor in its lane: byte 10 bit 0 is eop, bit 3 tso.
  localparam int unsigned EopBit = ADDR_W + BUF_LEN_W;
  localparam int unsigned TsoBit = ADDR_W + BUF_LEN_W + 3;

  // Cache slot of lane l of a TX beat at row offset rowq. The unsigned return type matters:
  // a size cast of a signed (int) sum is signed, and as an index its top bit would make
  // slots 8 to 15 negative, out of range.
  function automatic logic [DF_SLOT_W-1:0] tx_slot(logic [TxRowQW-1:0] rowq, int l);
    return DF_SLOT_W'((int'(rowq) << TxLaneLg) + l);
  endfunction

  always_comb begin
    b_eop  = '0;
    b_tso  = '0;
    b_pkts = '0;
    for (int l = 0; l < RxLanes; l++) begin
      b_keep[l] = b_lane_ok[l] && (b_off[l] < b_lim);
    end
    for (int l = 0; l < TxLanes; l++) begin
      if (b_keep[l] && !b_rx && r_data_s0[l*TX_DESC_BYTES*8+EopBit]) begin
        b_eop[tx_slot(b_tx_rowq, l)] = 1'b1;
        b_pkts                       = b_pkts + 1'b1;
      end
      if (b_keep[l] && !b_rx && r_data_s0[l*TX_DESC_BYTES*8+TsoBit]) begin
        b_tso[tx_slot(b_tx_rowq, l)] = 1'b1;
      end
    end
  end

  always_comb begin
    txc_wr_en = '0;
    rxc_wr_en = '0;
    for (int l = 0; l < TxLanes; l++) begin
      txc_wr_en[l] = b_write && !b_rx && b_keep[l];
    end
    for (int l = 0; l < RxLanes; l++) begin
      rxc_wr_en[l] = b_write && b_rx && b_keep[l];
    end
  end

  assign txc_wr_row    = {tag_qx[bt][QW-1:0], b_tx_rowq};
  assign rxc_wr_row    = {tag_qx[bt][QW-1:0], b_rx_rowq};
  assign cache_wr_data = r_data_s0;

  // ------------------------------------------------------------------ retirement
  logic [NumTags-1:0] ret_vec;
  logic               ret_found;
  logic [   TagW-1:0] ret_idx;
  logic               free_now;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      ret_vec[t] = (tag_st[t] == TAG_DONE) && (tag_older[t] == '0);
    end
  end

  ebt_prio_enc #(
    .N(NumTags)
  ) u_ret_enc (
    .req  (ret_vec),
    .found(ret_found),
    .idx  (ret_idx)
  );

  assign ret_valid = ret_found && !tag_stale[ret_idx];
  assign free_now  = ret_found && (tag_stale[ret_idx] || ret_ready);

  always_comb begin
    ret_ev       = '0;
    ret_ev.op    = DF_EV_RETIRE;
    ret_ev.qx    = tag_qx[ret_idx];
    ret_ev.epoch = tag_epoch[ret_idx];
    ret_ev.idx   = tag_start[ret_idx];
    ret_ev.cnt   = tag_bad[ret_idx] ? DF_CNT_W'(tag_badoff[ret_idx]) : DF_CNT_W'(tag_n[ret_idx]);
    ret_ev.bad   = tag_bad[ret_idx];
    ret_ev.cause = tag_cause[ret_idx];
    ret_ev.eop   = tag_eop[ret_idx];
    ret_ev.tso   = tag_tso[ret_idx];
    ret_ev.pkts  = tag_pkts[ret_idx];
  end

  // ------------------------------------------------------------------ busy query
  always_comb begin
    busy = 1'b0;
    for (int t = 0; t < NumTags; t++) begin
      if ((tag_st[t] == TAG_ACTIVE || tag_st[t] == TAG_DONE) && tag_qx[t] == busy_qx) begin
        busy = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ table updates
  logic [NumTags-1:0] act_older;

  always_comb begin
    for (int j = 0; j < NumTags; j++) begin
      act_older[j] = (tag_st[j] == TAG_ACTIVE || tag_st[j] == TAG_DONE) &&
                     (tag_qx[j] == act.qx) && !(free_now && ret_idx == TagW'(j));
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int t = 0; t < NumTags; t++) begin
        tag_st[t]    <= TAG_FREE;
        tag_stale[t] <= 1'b0;
        tag_older[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (alloc_take && free_idx == TagW'(t)) begin
          tag_st[t] <= TAG_ALLOC;
        end
        if (rel_valid && rel_tag[TagW-1:0] == TagW'(t)) begin
          tag_st[t] <= TAG_FREE;
        end
        if (act_valid && act.tag[TagW-1:0] == TagW'(t)) begin
          tag_st[t]    <= TAG_ACTIVE;
          tag_stale[t] <= 1'b0;
          tag_older[t] <= act_older;
        end else begin
          if (free_now) begin
            tag_older[t][ret_idx] <= 1'b0;
          end
          if (stale_valid && tag_qx[t] == stale_qx &&
              (tag_st[t] == TAG_ACTIVE || tag_st[t] == TAG_DONE)) begin
            tag_stale[t] <= 1'b1;
          end
        end
        if (r_valid_s0 && bt == TagW'(t) && r_info_s0.last) begin
          tag_st[t] <= TAG_DONE;
        end
        if (free_now && ret_idx == TagW'(t)) begin
          tag_st[t] <= TAG_FREE;
        end
      end
    end
  end

  always_ff @(posedge core_clk) begin
    for (int t = 0; t < NumTags; t++) begin
      if (act_valid && act.tag[TagW-1:0] == TagW'(t)) begin
        tag_qx[t]     <= act.qx;
        tag_start[t]  <= act.start;
        tag_n[t]      <= act.n;
        tag_epoch[t]  <= act.epoch;
        tag_beat[t]   <= '0;
        tag_bad[t]    <= 1'b0;
        tag_badoff[t] <= '0;
        tag_cause[t]  <= QERR_NONE;
        tag_eop[t]    <= '0;
        tag_tso[t]    <= '0;
        tag_pkts[t]   <= '0;
      end else if (r_valid_s0 && bt == TagW'(t)) begin
        tag_beat[t] <= tag_beat[t] + 1'b1;
        tag_eop[t]  <= tag_eop[t] | b_eop;
        tag_tso[t]  <= tag_tso[t] | b_tso;
        tag_pkts[t] <= tag_pkts[t] + b_pkts;
        if (b_new_bad) begin
          tag_bad[t]    <= 1'b1;
          tag_badoff[t] <= DF_BATCH_W'(b_new_off);
          tag_cause[t]  <= b_new_cause;
        end
      end
    end
  end

endmodule
