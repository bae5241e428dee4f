// ebt_rxbuf_rd: receive buffer read engine and free-chain walker.
// Function: the read engine reads the cells of each dequeued frame in order, one row per
//           read slot while rxdma has row credits, following the next-cell RAM read in the
//           same slot, and hands each row with its cell number, valid beats and last flag to
//           rxdma; rd_want tells the cell RAM schedule that it has a row to read. The walker
//           returns the cells of dropped stored frames to the free list, reading the
//           next-cell RAM in the cycles that are not read slots; it pushes onto the free
//           list only in cycles without a release from rxdma.
// Latency:  row out one cycle after its read slot; read slots are odd cycles (at most one
//           every two cycles), so a frame's next cell is known by its next read slot.
// Handshakes: frames in have no ready (at most FrmCredits frames held); rows out have no
//           ready (credits); walk requests are valid/ready.
module ebt_rxbuf_rd
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL,
  parameter int unsigned FrmCredits = 8,
  parameter int unsigned RowCredits = 4,
  localparam int unsigned BeatB = Cfg.data_w / 8,
  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned CellW = $clog2(NumCells),
  localparam int unsigned MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                     Cfg.rx_cell_bytes,
  localparam int unsigned NcW = $clog2(MaxCells + 1)
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           rd_slot,       // this cycle is a read slot
  output logic                           rd_want,       // a row would be read in one
  // frames to read (queue lists)
  input  logic                           frm_valid,
  input  logic           [    CellW-1:0] frm_cell,
  input  logic           [      NcW-1:0] frm_ncells,
  input  logic           [FRM_LEN_W-1:0] frm_len,
  input  logic                           frm_shared,    // cells stay until the last reference
  // cell RAM read and next-cell RAM read
  output logic                           cell_rd_en,
  output logic           [    CellW-1:0] cell_rd_addr,
  output logic                           next_rd_en,
  output logic           [    CellW-1:0] next_rd_addr,
  input  logic           [    CellW-1:0] next_rd_data,
  // rows to rxdma (data is the cell RAM's read data)
  output logic                           row_valid,
  output ebt_rxbuf_row_t                 row,
  input  logic                           row_credit,
  // free-chain walk requests
  input  logic                           walk_valid,
  output logic                           walk_ready,
  input  logic           [    CellW-1:0] walk_cell,
  input  logic           [      NcW-1:0] walk_ncells,
  // release from rxdma and the free-list push
  input  logic                           rel_valid,
  input  ebt_rxbuf_rel_t                 rel,
  output logic                           free_push,
  output logic           [    CellW-1:0] free_cell
);

  localparam int unsigned BeatShift = $clog2(BeatB);
  localparam int unsigned CredW = $clog2(RowCredits + 1);
  localparam int unsigned FrmW = CellW + NcW + FRM_LEN_W + 1;

  // ------------------------------------------------------------------ read engine
  logic                            q_valid;
  logic                            q_pop;
  logic [               CellW-1:0] q_cell;
  logic [                 NcW-1:0] q_ncells;
  logic [           FRM_LEN_W-1:0] q_len;
  logic                            q_shared;
  logic                            r_shared;
  logic                            q_in_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // not used: rxdma's credits bound the count
  logic [$clog2(FrmCredits+1)-1:0] q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  ebt_fifo #(
    .Width   (FrmW),
    .Depth   (FrmCredits),
    .RamBased(1'b0)
  ) u_frm (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (frm_valid),
    .in_ready  (q_in_ready),
    .in_data   ({frm_cell, frm_ncells, frm_len, frm_shared}),
    .out_valid (q_valid),
    .out_ready (q_pop),
    .out_data  ({q_cell, q_ncells, q_len, q_shared}),
    .fifo_count(q_count)
  );

  logic                 r_active;
  logic [    CellW-1:0] r_cell;
  logic [      NcW-1:0] r_left;  // rows still to read, current included
  logic [          2:0] r_last_beats;
  logic                 r_issue;
  logic                 r_issue_q;  // a row read was issued last cycle
  logic [    CredW-1:0] credits;
  logic [    CellW-1:0] issue_cell;
  logic                 issue_last;
  logic [          2:0] issue_beats;
  /* verilator lint_off UNUSEDSIGNAL */  // only the low bits give the last row's beats
  logic [FRM_LEN_W-1:0] q_beats_total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          2:0] q_last_beats;

  // Beats of the frame and of its last row.
  assign q_beats_total = (q_len + FRM_LEN_W'(BeatB - 1)) >> BeatShift;
  logic [1:0] q_last_m1;
  assign q_last_m1    = q_beats_total[1:0] - 2'd1;
  assign q_last_beats = {1'b0, q_last_m1} + 3'd1;

  assign issue_cell   = r_active ? r_cell : q_cell;
  assign issue_last   = r_active ? (r_left == NcW'(1)) : (q_ncells == NcW'(1));
  assign issue_beats  = issue_last ? (r_active ? r_last_beats : q_last_beats) : 3'd4;
  assign rd_want      = (credits != '0) && (r_active || q_valid);
  assign r_issue      = rd_slot && rd_want;
  assign q_pop        = r_issue && !r_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_active  <= 1'b0;
      r_issue_q <= 1'b0;
      credits   <= CredW'(RowCredits);
    end else begin
      r_issue_q <= r_issue;
      credits   <= credits - CredW'(r_issue) + CredW'(row_credit);
      if (r_issue) begin
        r_active <= !issue_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (q_pop) begin
      r_last_beats <= q_last_beats;
      r_shared     <= q_shared;
    end
    if (r_issue) begin
      r_left <= (r_active ? r_left : q_ncells) - 1'b1;
    end
    if (r_issue_q) begin
      r_cell <= next_rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (r_issue) begin
      row.cell_idx <= RXB_CELL_W'(issue_cell);
      row.beats    <= issue_beats;
      row.last     <= issue_last;
      row.free     <= !(r_active ? r_shared : q_shared);
    end
  end
  assign row_valid    = r_issue_q;

  assign cell_rd_en   = r_issue;
  assign cell_rd_addr = issue_cell;

  // ------------------------------------------------------------------ walker
  logic             w_active;
  logic [CellW-1:0] w_cell;
  logic [  NcW-1:0] w_left;
  logic             w_wait;  // next-cell read in flight
  logic             w_step;

  assign walk_ready = !w_active;
  assign w_step     = w_active && !w_wait && !rd_slot && !(rel_valid && rel.free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_active <= 1'b0;
      w_wait   <= 1'b0;
    end else begin
      w_wait <= w_step && (w_left != NcW'(1));
      if (walk_valid && walk_ready) begin
        w_active <= 1'b1;
      end else if (w_step && (w_left == NcW'(1))) begin
        w_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid && walk_ready) begin
      w_cell <= walk_cell;
      w_left <= walk_ncells;
    end else begin
      if (w_step) begin
        w_left <= w_left - 1'b1;
      end
      if (w_wait) begin
        w_cell <= next_rd_data;
      end
    end
  end

  assign next_rd_en   = r_issue || (w_step && (w_left != NcW'(1)));
  assign next_rd_addr = r_issue ? issue_cell : w_cell;

  assign free_push    = (rel_valid && rel.free) || w_step;
  assign free_cell    = (rel_valid && rel.free) ? CellW'(rel.cell_idx) : w_cell;

  // q_in_ready is always high: rxdma holds at most FrmCredits frames.
  logic unused_q_in_ready;
  logic unused_rel_end;
  assign unused_q_in_ready = q_in_ready;
  assign unused_rel_end    = rel.frame_end;

endmodule
