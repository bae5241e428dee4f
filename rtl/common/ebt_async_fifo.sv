// ebt_async_fifo: asynchronous FIFO between unrelated clocks, Gray-coded pointers.
// Function: 2^DepthLog2 entries of Width data bits plus a last flag, kept in a flop
//           register file (a crossing is never a shared-clock RAM). Pointers cross through
//           ebt_sync as Gray codes. PacketMode = 1: the write side never stalls; a frame whose
//           first beat finds fewer than MaxFrameBeats free entries is dropped whole (no beat
//           written) and wr_drop_pulse is high for one write cycle; a frame longer than the
//           room it found is cut: its last written beat carries last and abort.
// Latency:  an entry written at a write edge is readable 3 to 4 read cycles later.
// Handshakes: wr_valid/wr_ready and rd_valid/rd_ready; cut-through on the read side.
module ebt_async_fifo #(
  parameter int unsigned Width         = 32,
  parameter int unsigned DepthLog2     = 4,
  parameter bit          PacketMode    = 1'b0,
  parameter int unsigned MaxFrameBeats = 0
) (
  // write side
  input  logic             wr_clk,
  input  logic             wr_rst_n,
  input  logic             wr_valid,
  output logic             wr_ready,
  input  logic [Width-1:0] wr_data,
  input  logic             wr_last,
  output logic             wr_drop_pulse,
  // read side
  input  logic             rd_clk,
  input  logic             rd_rst_n,
  output logic             rd_valid,
  input  logic             rd_ready,
  output logic [Width-1:0] rd_data,
  output logic             rd_last,
  output logic             rd_abort
);

  localparam int unsigned Depth = 1 << DepthLog2;
  localparam int unsigned PtrW = DepthLog2 + 1;

  if (DepthLog2 < 2) begin : g_bad_depth
    $error("ebt_async_fifo: DepthLog2 must be at least 2");
  end
  if (PacketMode && ((MaxFrameBeats < 1) || (MaxFrameBeats > Depth))) begin : g_bad_max
    $error("ebt_async_fifo: MaxFrameBeats must be 1..Depth in packet mode");
  end

  typedef struct packed {
    logic             cut;
    logic             last;
    logic [Width-1:0] data;
  } entry_t;

  function automatic logic [PtrW-1:0] bin2gray(logic [PtrW-1:0] b);
    return b ^ (b >> 1);
  endfunction

  function automatic logic [PtrW-1:0] gray2bin(logic [PtrW-1:0] g);
    logic [PtrW-1:0] b;
    b[PtrW-1] = g[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  logic   [PtrW-1:0] rd_gray;  // read pointer, Gray code (read domain)

  // ---------------------------------------------------------------- write domain
  logic   [PtrW-1:0] wr_bin;
  logic   [PtrW-1:0] wr_gray;
  logic   [PtrW-1:0] wr_rd_gray_sync;
  logic   [PtrW-1:0] wr_rd_bin;
  logic   [PtrW-1:0] wr_used;
  // Frame-state signals are used in packet mode only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [PtrW-1:0] wr_free;
  logic              wr_full;
  logic              wr_push;
  logic              wr_in_frame;  // a beat of the current frame has been seen
  logic              wr_dropping;  // the current frame is being dropped
  logic              wr_frame_start;
  logic              wr_drop_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              wr_cut;  // this beat is the last that fits: end the frame here
  entry_t            wr_entry;
  entry_t            fifo_mem                                                       [Depth];

  assign wr_rd_bin = gray2bin(wr_rd_gray_sync);
  assign wr_used   = wr_bin - wr_rd_bin;
  assign wr_free   = PtrW'(Depth) - wr_used;
  assign wr_full   = (wr_used == PtrW'(Depth));

  if (PacketMode) begin : g_pkt
    assign wr_frame_start = wr_valid && !wr_in_frame;
    assign wr_drop_start = wr_frame_start && (wr_free < PtrW'(MaxFrameBeats));
    assign wr_ready = 1'b1;
    assign wr_push = wr_valid && !wr_drop_start && !(wr_dropping && !wr_frame_start) && !wr_full;
    assign wr_cut = wr_push && !wr_last && (wr_free == PtrW'(1));
    assign wr_drop_pulse = wr_drop_start;

    always_ff @(posedge wr_clk or negedge wr_rst_n) begin
      if (!wr_rst_n) begin
        wr_in_frame <= 1'b0;
        wr_dropping <= 1'b0;
      end else if (wr_valid) begin
        wr_in_frame <= !wr_last;
        if (wr_drop_start || wr_cut) begin
          wr_dropping <= !wr_last;
        end else if (wr_frame_start) begin
          wr_dropping <= 1'b0;
        end
      end
    end
  end else begin : g_stream
    assign wr_frame_start = 1'b0;
    assign wr_drop_start  = 1'b0;
    assign wr_ready       = !wr_full;
    assign wr_push        = wr_valid && !wr_full;
    assign wr_cut         = 1'b0;
    assign wr_drop_pulse  = 1'b0;
    assign wr_in_frame    = 1'b0;
    assign wr_dropping    = 1'b0;
  end

  assign wr_entry.cut  = wr_cut;
  assign wr_entry.last = wr_last || wr_cut;
  assign wr_entry.data = wr_data;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin  <= '0;
      wr_gray <= '0;
    end else if (wr_push) begin
      wr_bin  <= wr_bin + 1'b1;
      wr_gray <= bin2gray(wr_bin + 1'b1);
    end
  end

  // Register file: one register per entry, written in the write domain only.
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    always_ff @(posedge wr_clk) begin
      if (wr_push && (wr_bin[DepthLog2-1:0] == DepthLog2'(e))) begin
        fifo_mem[e] <= wr_entry;
      end
    end
  end

  ebt_sync #(
    .Width (PtrW),
    .Stages(2)
  ) u_sync_rd_ptr (
    .clk   (wr_clk),
    .rst_n (wr_rst_n),
    .sync_d(rd_gray),
    .sync_q(wr_rd_gray_sync)
  );

  // ---------------------------------------------------------------- read domain
  logic   [PtrW-1:0] rd_bin;
  logic   [PtrW-1:0] rd_wr_gray_sync;
  logic              rd_pop;
  entry_t            rd_entry;

  assign rd_valid = (rd_gray != rd_wr_gray_sync);
  assign rd_pop   = rd_valid && rd_ready;
  assign rd_entry = fifo_mem[rd_bin[DepthLog2-1:0]];
  assign rd_data  = rd_entry.data;
  assign rd_last  = rd_entry.last;
  assign rd_abort = rd_entry.cut;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else if (rd_pop) begin
      rd_bin  <= rd_bin + 1'b1;
      rd_gray <= bin2gray(rd_bin + 1'b1);
    end
  end

  ebt_sync #(
    .Width (PtrW),
    .Stages(2)
  ) u_sync_wr_ptr (
    .clk   (rd_clk),
    .rst_n (rd_rst_n),
    .sync_d(wr_gray),
    .sync_q(rd_wr_gray_sync)
  );

endmodule
