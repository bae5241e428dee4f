// ebt_txoff_txbuf: TX buffer of one port: one wide single-port RAM, store and forward.
// Function: rows of TXOFF_ROW_BEATS beats (Dual 2,048 bits x 256 rows = 64 KiB, Compact
//           512 bits x 128 rows = 8 KiB) in one ebt_ram_1rw. Fixed time division: even
//           cycles are write slots, odd cycles read slots, so writes (one row per two cycles
//           = two beats per cycle) and reads (the same) both exceed the one beat per cycle
//           of the stream. A body row waiting in its single register takes the write slot
//           first; header rows from the finalize stage take the others. Frames reach the
//           reader only when whole; it prefetches rows into a two-row output buffer (the
//           head row in a register, the next in the RAM's output, which holds it until the
//           next read) and sends each frame at one beat per cycle, padding frames under 60
//           bytes with zeros. Rows are freed in order as they are sent, or all at once for a
//           dropped frame. A row is sent straight from the RAM output while the head register
//           is empty, and is captured into it as it arrives or as the head row leaves.
// Latency:  record in to first beat out: 1 or 2 cycles (read slot, RAM).
// Handshakes: body_wr (valid, written pulse), hold_wr valid-ready, rd valid-ready,
//           port valid-ready (valid stays high from first to last beat while ready is low
//           only between beats it must hold); sent is a pulse per frame sent, dropped a
//           pulse per dropped frame's record taken (both in frame order).
module ebt_txoff_txbuf #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW    = Cfg.data_w,
  localparam int unsigned           RowW     = ebt_txoff_pkg::TXOFF_ROW_BEATS * DataW,
  localparam int unsigned           TxRows   = Cfg.txbuf_bytes / (RowW / 8),
  localparam int unsigned           RowAddrW = $clog2(TxRows)
) (
  input logic clk,
  input logic rst_n,
  // body rows (first choice of a write slot)
  input logic body_wr_valid,
  input logic [RowAddrW-1:0] body_wr_addr,
  input logic [RowW-1:0] body_wr_data,
  output logic body_wr_done,  // written this cycle
  // header rows
  input logic hold_wr_valid,
  output logic hold_wr_ready,
  input logic [RowAddrW-1:0] hold_wr_addr,
  input logic [RowW-1:0] hold_wr_data,
  // frames committed or dropped, in order
  input logic rd_valid,
  output logic rd_ready,
  input ebt_txoff_pkg::txoff_rd_t rd,
  // rows freed so far (pointer with a wrap bit)
  output logic [RowAddrW:0] free_ptr,
  // frame out
  output logic port_valid,
  input logic port_ready,
  output logic [DataW-1:0] port_data,
  output logic [DataW/8-1:0] port_keep,
  output logic port_last,
  output logic sent,  // pulse: last beat of a frame sent
  output logic dropped  // pulse: a dropped frame's record taken, its rows freed
);

  import ebt_pkg::*;
  import ebt_txoff_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned RowBeats = TXOFF_ROW_BEATS;
  localparam int unsigned ByteIdxW = $clog2(BeatBytes);
  localparam int unsigned RdW = $bits(txoff_rd_t);
  localparam int unsigned ObRows = 2;

  if (TxRows * (RowW / 8) != Cfg.txbuf_bytes) begin : g_bad_rows
    $error("ebt_txoff_txbuf: TX buffer size is not a whole number of rows");
  end
  if ((1 << RowAddrW) != TxRows) begin : g_bad_pow2
    $error("ebt_txoff_txbuf: TX buffer rows must be a power of two");
  end

  // ------------------------------------------------------------------------------------
  // Slots and the RAM
  // ------------------------------------------------------------------------------------
  logic                slot_wr;  // this cycle is a write slot
  logic                ram_en;
  logic                ram_we;
  logic [RowAddrW-1:0] ram_addr;
  logic [    RowW-1:0] ram_wdata;
  logic [    RowW-1:0] ram_rdata;
  logic                rd_issue;
  logic [RowAddrW-1:0] rd_issue_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_wr <= 1'b1;
    else slot_wr <= !slot_wr;
  end

  assign body_wr_done  = slot_wr && body_wr_valid;
  assign hold_wr_ready = slot_wr && !body_wr_valid;
  assign ram_we        = slot_wr && (body_wr_valid || hold_wr_valid);
  assign ram_en        = ram_we || rd_issue;
  assign ram_addr      = ram_we ? (body_wr_valid ? body_wr_addr : hold_wr_addr) : rd_issue_addr;
  assign ram_wdata     = body_wr_valid ? body_wr_data : hold_wr_data;

  ebt_ram_1rw #(
    .Width(RowW),
    .Depth(TxRows)
  ) u_ram (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
  );

  // ------------------------------------------------------------------------------------
  // Read issue: frames in order, rows into the output buffer
  // ------------------------------------------------------------------------------------
  logic                         rec_valid;
  logic                         rec_ready;
  txoff_rd_t                    rec;
  logic                         info_in_ready;
  logic                         info_valid;
  logic                         info_ready;
  // The output side does not need the start row.
  /* verilator lint_off UNUSEDSIGNAL */
  txoff_rd_t                    info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         iss_active;
  logic      [    RowAddrW-1:0] iss_row;
  logic      [TXOFF_NROW_W-1:0] iss_left;
  logic                         rd_pending;  // a row read was issued last cycle
  logic      [             1:0] ob_count;  // rows held: the head register, then the RAM output
  logic                         ob_pop;
  logic                         ob_load;  // the head register takes the RAM output row
  logic      [        RowW-1:0] ob_head;

  // A record starts its row reads when the previous frame's reads are all issued.
  assign rec_valid = rd_valid;
  assign rec       = rd;
  assign rd_ready  = info_in_ready && !iss_active;
  assign rec_ready = rec_valid && rd_ready;

  logic [$clog2(4 + 1)-1:0] info_fifo_count;  // fill level, not needed
  ebt_fifo #(
    .Width(RdW),
    .Depth(4)
  ) u_info_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (rec_ready),
    .in_ready  (info_in_ready),
    .in_data   (rec),
    .out_valid (info_valid),
    .out_ready (info_ready),
    .out_data  (info),
    .fifo_count(info_fifo_count)
  );

  assign rd_issue = iss_active && !slot_wr && ({1'b0, ob_count} + {2'b00, rd_pending} < 3'(ObRows));
  assign rd_issue_addr = iss_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_active <= 1'b0;
      iss_row    <= '0;
      iss_left   <= '0;
      rd_pending <= 1'b0;
    end else begin
      rd_pending <= rd_issue;
      if (rec_ready) begin
        iss_active <= !rec.drop && (rec.rows != '0);
        iss_row    <= RowAddrW'(rec.start_row);
        iss_left   <= rec.rows;
      end else if (rd_issue) begin
        iss_row  <= iss_row + 1'b1;
        iss_left <= iss_left - 1'b1;
        if (iss_left == TXOFF_NROW_W'(32'd1)) iss_active <= 1'b0;
      end
    end
  end

  // Output buffer of ObRows rows in read order: the head row in ob_head, a second row in the
  // RAM output. A read is issued only while fewer than two rows are held or in flight, so
  // the RAM output is never read over while it holds the second row; the head register
  // takes a row as it arrives when it will be the head, or from the RAM output when the
  // head leaves with two rows held.
  assign ob_load = (rd_pending && ((ob_count == '0) || ob_pop)) || (ob_pop && (ob_count == 2'd2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_count <= '0;
    end else begin
      ob_count <= ob_count + {1'b0, rd_pending} - {1'b0, ob_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (ob_load) ob_head <= ram_rdata;
  end

  // ------------------------------------------------------------------------------------
  // Output side
  // ------------------------------------------------------------------------------------
  logic [TXOFF_LEN_W-1:0] out_len;  // bytes sent, padding included
  logic [TXOFF_LEN_W-1:0] out_beat;  // beat of the frame being sent
  logic [TXOFF_LEN_W-1:0] out_nbeats;
  logic                   out_send;  // head frame is sent (not dropped)
  logic                   out_fire;
  logic [            1:0] out_bir;  // beat in row
  logic [       RowW-1:0] out_row;
  logic                   info_drop_pop;

  assign out_len    = (info.len < TXOFF_LEN_W'(MIN_FRAME_BYTES))
                    ? TXOFF_LEN_W'(MIN_FRAME_BYTES) : info.len;
  assign out_nbeats = (out_len + TXOFF_LEN_W'(BeatBytes - 1)) >> ByteIdxW;
  assign out_send = info_valid && !info.drop;
  assign out_bir = out_beat[1:0];
  assign out_row = (ob_count != '0) ? ob_head : ram_rdata;

  assign port_valid = out_send && ((ob_count != '0) || rd_pending);
  assign port_last = (out_beat == out_nbeats - 1'b1);
  assign out_fire = port_valid && port_ready;
  assign ob_pop = out_fire && (port_last || (out_bir == 2'(RowBeats - 1)));
  assign sent = out_fire && port_last;

  assign info_drop_pop = info_valid && info.drop;
  assign info_ready = info_drop_pop || sent;
  assign dropped = info_drop_pop;

  always_comb begin
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      logic [TXOFF_LEN_W-1:0] pos;
      pos               = (out_beat << ByteIdxW) + TXOFF_LEN_W'(j);
      port_keep[j]      = (pos < out_len);
      port_data[8*j+:8] = (pos < info.len) ? out_row[(32'(out_bir)*BeatBytes+j)*8+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat <= '0;
      free_ptr <= '0;
    end else begin
      if (sent) out_beat <= '0;
      else if (out_fire) out_beat <= out_beat + 1'b1;
      if (info_drop_pop) free_ptr <= free_ptr + (RowAddrW + 1)'(info.rows);
      else if (ob_pop) free_ptr <= free_ptr + 1'b1;
    end
  end

  logic unused_txbuf;
  assign unused_txbuf = ^info_fifo_count;

endmodule
