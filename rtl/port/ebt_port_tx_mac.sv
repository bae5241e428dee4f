// ebt_port_tx_mac: port-side TX adapter of ebt_port: TX async FIFO out to the MAC TX stream.
// Function: an output register drives the MAC stream, loaded from the FIFO whenever it is
//           empty or its beat is taken, so every beat offered is held until tready whatever
//           the resets do. When the FIFO (link) reset asserts while the MAC is inside a frame
//           (a core reset alone: a port reset resets this adapter with the MAC), the FIFO is
//           no longer read and one closing beat (data zero, keep lane 0, last and tuser set)
//           ends the frame, so that the MAC discards it; it stays owed after the link reset
//           ends, and the FIFO waits until it is loaded. tuser is set on no other beat.
//           tdata and tkeep are zero while tvalid is low.
// Latency:  one port cycle (the output register), no bubble.
// Handshakes: fifo valid/ready in, MAC TX valid/ready out.
module ebt_port_tx_mac #(
  parameter  int unsigned DataW = 512,
  localparam int unsigned KeepW = DataW / 8
) (
  input  logic                   port_clk,
  input  logic                   port_rst_n,     // port domain reset (synchronized)
  input  logic                   link_rst_n,     // FIFO reset in the port domain (synchronized)
  // Read side of the TX FIFO
  input  logic                   fifo_valid,
  output logic                   fifo_ready,
  input  logic [DataW+KeepW-1:0] fifo_data,
  input  logic                   fifo_last,
  // MAC TX stream
  output logic                   mac_tx_tvalid,
  input  logic                   mac_tx_tready,
  output logic [      DataW-1:0] mac_tx_tdata,
  output logic [      KeepW-1:0] mac_tx_tkeep,
  output logic                   mac_tx_tlast,
  output logic                   mac_tx_tuser
);

  logic tx_mid;  // the last beat loaded was not a frame's last: the MAC is inside a frame
  logic tx_close_pend;  // a link reset cut the frame: its closing beat is still owed
  logic tx_close_now;  // a closing beat is owed in this cycle
  logic tx_out_free;  // the output register can take a beat at this edge
  logic tx_load_fifo;
  logic tx_load_close;

  // The link reset level is sampled only by this cycle's load decision; the beat already in
  // the output register is never changed, so the MAC sees every offered beat held.
  assign tx_close_now  = tx_mid && (tx_close_pend || !link_rst_n);
  assign tx_out_free   = !mac_tx_tvalid || mac_tx_tready;
  assign tx_load_close = tx_close_now && tx_out_free;
  assign fifo_ready    = tx_out_free && !tx_close_now && link_rst_n;
  assign tx_load_fifo  = fifo_valid && fifo_ready;

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      mac_tx_tvalid <= 1'b0;
      mac_tx_tlast  <= 1'b0;
      mac_tx_tuser  <= 1'b0;
      tx_mid        <= 1'b0;
      tx_close_pend <= 1'b0;
    end else begin
      if (tx_load_close) begin
        mac_tx_tvalid <= 1'b1;
        mac_tx_tlast  <= 1'b1;
        mac_tx_tuser  <= 1'b1;
      end else if (tx_load_fifo) begin
        mac_tx_tvalid <= 1'b1;
        mac_tx_tlast  <= fifo_last;
        mac_tx_tuser  <= 1'b0;
      end else if (mac_tx_tready) begin
        mac_tx_tvalid <= 1'b0;
      end
      if (tx_load_close) begin
        tx_mid <= 1'b0;
      end else if (tx_load_fifo) begin
        tx_mid <= !fifo_last;
      end
      // The closing beat stays owed until it is loaded, even after the link reset ends.
      if (tx_load_close) begin
        tx_close_pend <= 1'b0;
      end else if (tx_close_now) begin
        tx_close_pend <= 1'b1;
      end
    end
  end

  // Data and keep: datapath, load enable, no reset.
  logic [DataW-1:0] tx_data_q;
  logic [KeepW-1:0] tx_keep_q;

  always_ff @(posedge port_clk) begin
    if (tx_load_close) begin
      tx_data_q <= '0;
      tx_keep_q <= KeepW'(1);
    end else if (tx_load_fifo) begin
      tx_data_q <= fifo_data[DataW+KeepW-1:KeepW];
      tx_keep_q <= fifo_data[KeepW-1:0];
    end
  end

  // Driven out while tvalid (a reset flop) is high, zero while it is low: known from reset.
  assign mac_tx_tdata = mac_tx_tvalid ? tx_data_q : '0;
  assign mac_tx_tkeep = mac_tx_tvalid ? tx_keep_q : '0;

endmodule
