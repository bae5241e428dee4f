// ebt_rxdma_w: receive DMA writer's W channel.
// Function: holds the W information of each burst whose AW has been accepted (beats, whether
//           it ends the frame, bytes of its last beat) and of each discarded frame, and the
//           rows rxbuf sends (four rows, credits); drives W one beat per cycle from the head
//           row, WLAST at each burst's end and the strobes cut at the frame's end, and
//           releases each row to rxbuf when its last beat has left on W. A discarded frame's
//           rows are released one per cycle without W.
// Latency:  a row's first beat is on W the cycle after the row is in the row buffer.
// Handshakes: W valid/ready (valid held until ready); rows have no ready (credits);
//           releases have no ready.
module ebt_rxdma_w
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg        = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           RowCredits = 4,
  parameter  int unsigned           WiDepth    = 16,
  localparam int unsigned           DataW      = Cfg.data_w,
  localparam int unsigned           StrbW      = DataW / 8,
  localparam int unsigned           BeatShift  = $clog2(DataW / 8),
  localparam int unsigned           RowW       = RXB_ROW_BEATS * DataW
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  // W information, pushed when the burst's AW is accepted
  input  logic                                     wi_in_valid,
  input  logic                                     wi_in_disc,        // discarded frame: no W
  input  logic           [                    8:0] wi_in_beats,
  input  logic                                     wi_in_frame_last,
  input  logic           [            BeatShift:0] wi_in_last_bytes,
  output logic           [$clog2(WiDepth + 1)-1:0] wi_count,
  // rows from rxbuf and releases
  input  logic                                     row_valid,
  input  ebt_rxbuf_row_t                           row,
  input  logic           [               RowW-1:0] row_data,
  output logic                                     row_credit,
  output logic                                     rel_valid,
  output ebt_rxbuf_rel_t                           rel,
  // AXI W
  output logic                                     w_valid,
  input  logic                                     w_ready,
  output logic           [              DataW-1:0] w_data,
  output logic           [              StrbW-1:0] w_strb,
  output logic                                     w_last,
  // a frame's last row was released
  output logic                                     frame_done
);

  typedef struct packed {
    logic               disc;        // consume the frame's rows without writes
    logic [8:0]         beats;       // beats of the burst
    logic               frame_last;  // last burst of the frame
    logic [BeatShift:0] last_bytes;  // bytes of the burst's last beat when frame_last
  } winfo_t;

  logic   wi_in_ready;

  winfo_t wi_head;
  logic   wi_valid;
  logic   wi_pop;

  ebt_fifo #(
    .Width   ($bits(winfo_t)),
    .Depth   (WiDepth),
    .RamBased(1'b0)
  ) u_wi (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (wi_in_valid),
    .in_ready  (wi_in_ready),
    .in_data   ({wi_in_disc, wi_in_beats, wi_in_frame_last, wi_in_last_bytes}),
    .out_valid (wi_valid),
    .out_ready (wi_pop),
    .out_data  (wi_head),
    .fifo_count(wi_count)
  );

  ebt_rxbuf_row_t                            rq_row;
  logic           [                RowW-1:0] rq_data;
  logic                                      rq_valid;
  logic                                      rq_pop;
  logic                                      rq_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // fill level not needed: credits bound it
  logic           [$clog2(RowCredits+1)-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_fifo #(
    .Width   ($bits(ebt_rxbuf_row_t) + RowW),
    .Depth   (RowCredits),
    .RamBased(1'b1),
    // A row leaves over four W beats, so one held row keeps W busy; two would be over the
    // 4,096-bit flop limit on Dual.
    .OutDepth(1)
  ) u_rows (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (row_valid),
    .in_ready  (rq_in_ready),
    .in_data   ({row, row_data}),
    .out_valid (rq_valid),
    .out_ready (rq_pop),
    .out_data  ({rq_row, rq_data}),
    .fifo_count(rq_count)
  );

  logic [1:0] w_bi;  // beat in the row
  logic [8:0] w_bb;  // beat in the burst
  logic       w_fire;
  logic       w_row_end;
  logic       disc_row;

  assign w_valid   = wi_valid && !wi_head.disc && rq_valid;
  assign w_data    = rq_data[w_bi*DataW+:DataW];
  assign w_last    = (w_bb == (wi_head.beats - 1'b1));
  assign w_fire    = w_valid && w_ready;
  assign w_row_end = (3'(w_bi) == (rq_row.beats - 3'd1));
  assign disc_row  = wi_valid && wi_head.disc && rq_valid;

  // Byte lanes below the frame's end on its last beat; all lanes otherwise.
  always_comb begin
    for (int i = 0; i < StrbW; i++) begin
      w_strb[i] = !(w_last && wi_head.frame_last) || ((BeatShift + 1)'(i) < wi_head.last_bytes);
    end
  end

  assign rq_pop        = (w_fire && w_row_end) || disc_row;
  assign row_credit    = rq_pop;
  assign wi_pop        = (w_fire && w_last) || (disc_row && rq_row.last);
  assign rel_valid     = rq_pop;
  assign rel.cell_idx  = rq_row.cell_idx;
  assign rel.frame_end = rq_row.last;
  assign rel.free      = rq_row.free;
  assign frame_done    = rq_pop && rq_row.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bi <= '0;
      w_bb <= '0;
    end else if (w_fire) begin
      w_bi <= w_row_end ? '0 : w_bi + 1'b1;
      w_bb <= w_last ? '0 : w_bb + 1'b1;
    end
  end

  // Room is guaranteed: the AW side checks wi_count, rxbuf sends rows only with credits.
  logic unused_ready;
  assign unused_ready = wi_in_ready ^ rq_in_ready;

endmodule
