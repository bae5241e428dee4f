// ebt_async_fifo: asynchronous FIFO between unrelated clocks, Gray-coded pointers.
// Function: 2^DepthLog2 entries of Width data bits plus last and abort flags. Up to 4,096
//           bits the entries are a flop register file; above, an ebt_ram_1r1w_2c (write port
//           on wr_clk, read port on rd_clk) followed by a two-entry output stage in the read
//           domain that prefetches ahead of the reader. Pointers cross through ebt_sync as
//           Gray codes; the read pointer that crosses counts entries taken by the reader.
//           PacketMode = 1: the write side never stalls; a frame whose first beat finds fewer
//           than MaxFrameBeats free entries is dropped whole (no beat written) and
//           wr_drop_pulse is high for one write cycle; a frame longer than the room it found
//           is cut: its last written beat carries last and abort.
// Latency:  an entry written at a write edge is readable 3 to 4 read cycles later (flops) or
//           5 to 6 read cycles later (RAM: one cycle of RAM read, one of output stage).
// Handshakes: wr_valid/wr_ready and rd_valid/rd_ready, first word fall-through; one write
//           per write cycle and one read per read cycle sustained; cut-through on the read
//           side.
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
  localparam int unsigned EntryW = Width + 2;  // data, last, cut
  // Largest storage kept in flops; a larger one goes through the RAM wrapper.
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseRam = (EntryW * Depth) > FlopMaxBits;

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
  logic   [PtrW-1:0] rd_bin;  // read pointer: entries taken by the reader
  logic   [PtrW-1:0] rd_wr_gray_sync;
  logic              rd_pop;
  entry_t            rd_entry;  // entry at the head, as seen by the reader
  // Prefetch state, constant with flop storage; observed by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              rd_mem_avail;  // an entry whose pointer crossed is not yet read from RAM
  logic              rd_mem_rd;  // RAM read this cycle
  logic   [     1:0] rd_ob_count;  // entries in the output stage
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_pop   = rd_valid && rd_ready;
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

  // ---------------------------------------------------------------- storage
  if (!UseRam) begin : g_flops
    entry_t fifo_mem[Depth];

    // Register file: one register per entry, written in the write domain only.
    for (genvar e = 0; e < Depth; e++) begin : g_entry
      always_ff @(posedge wr_clk) begin
        if (wr_push && (wr_bin[DepthLog2-1:0] == DepthLog2'(e))) begin
          fifo_mem[e] <= wr_entry;
        end
      end
    end

    assign rd_valid     = (rd_gray != rd_wr_gray_sync);
    assign rd_entry     = fifo_mem[rd_bin[DepthLog2-1:0]];
    assign rd_mem_avail = 1'b0;
    assign rd_mem_rd    = 1'b0;
    assign rd_ob_count  = '0;
  end else begin : g_ram
    localparam int unsigned ObDepth = 2;

    logic [PtrW-1:0] rd_mem_bin;  // RAM read pointer, runs ahead of rd_bin
    logic [PtrW-1:0] rd_mem_gray;  // the same, Gray code, compared with the write pointer
    logic rd_pending;  // a RAM read was issued last cycle
    logic [1:0] rd_ob_count_after;
    logic rd_ob_head;  // output stage entry at the head
    logic rd_ob_tail;  // output stage entry the arriving word goes to
    entry_t rd_mem_data;
    entry_t rd_ob_data[ObDepth];

    // The write of an entry and the pointer step that publishes it happen at the same write
    // edge; the read side sees the pointer two read edges later, so the RAM word is stable.
    ebt_ram_1r1w_2c #(
      .Width(EntryW),
      .Depth(Depth)
    ) u_ram (
      .wr_clk (wr_clk),
      .wr_en  (wr_push),
      .wr_addr(wr_bin[DepthLog2-1:0]),
      .wr_data(wr_entry),
      .rd_clk (rd_clk),
      .rd_en  (rd_mem_rd),
      .rd_addr(rd_mem_bin[DepthLog2-1:0]),
      .rd_data(rd_mem_data)
    );

    assign rd_mem_avail      = (rd_mem_gray != rd_wr_gray_sync);
    assign rd_ob_count_after = rd_ob_count + {1'b0, rd_pending} - {1'b0, rd_pop};
    // Read when the word fits the output stage even if nothing pops next cycle.
    assign rd_mem_rd         = rd_mem_avail && (rd_ob_count_after < 2'(ObDepth));
    assign rd_valid          = (rd_ob_count != '0);
    assign rd_entry          = rd_ob_data[rd_ob_head];

    always_ff @(posedge rd_clk or negedge rd_rst_n) begin
      if (!rd_rst_n) begin
        rd_mem_bin  <= '0;
        rd_mem_gray <= '0;
        rd_pending  <= 1'b0;
        rd_ob_count <= '0;
        rd_ob_head  <= 1'b0;
      end else begin
        rd_pending  <= rd_mem_rd;
        rd_ob_count <= rd_ob_count_after;
        if (rd_mem_rd) begin
          rd_mem_bin  <= rd_mem_bin + 1'b1;
          rd_mem_gray <= bin2gray(rd_mem_bin + 1'b1);
        end
        if (rd_pop) begin
          rd_ob_head <= !rd_ob_head;
        end
      end
    end

    // The word read last cycle enters behind the entries the output stage keeps:
    // (head after the pop) + (entries left after the pop) reduces to head ^ count[0].
    assign rd_ob_tail = rd_ob_head ^ rd_ob_count[0];

    always_ff @(posedge rd_clk) begin
      if (rd_pending) begin
        rd_ob_data[rd_ob_tail] <= rd_mem_data;
      end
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
