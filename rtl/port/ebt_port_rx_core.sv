// ebt_port_rx_core: core-side RX adapter of ebt_port: RX async FIFO out to rxparse.
// Function: splits the FIFO entry into data, keep and err; err on the last beat is the
//           MAC's frame error, or the FIFO's abort (a frame longer than the room it found,
//           cut by the FIFO). When the FIFO (link) reset asserts while a frame is partly
//           delivered, one closing beat (keep lane 0, data zero, last and err set) ends the
//           frame so that rxparse never merges it with the next; it stays owed (and the FIFO
//           waits) until rxparse takes it.
// Latency:  combinational (no register).
// Handshakes: fifo valid/ready in, port_rxparse valid/ready out.
module ebt_port_rx_core #(
  parameter  int unsigned DataW = 512,
  localparam int unsigned KeepW = DataW / 8
) (
  input  logic                 core_clk,
  input  logic                 core_rst_n,          // core domain reset (synchronized)
  input  logic                 link_rst_n,          // FIFO reset in the core domain (synchronized)
  // Read side of the RX FIFO
  input  logic                 fifo_valid,
  output logic                 fifo_ready,
  input  logic [DataW+KeepW:0] fifo_data,
  input  logic                 fifo_last,
  input  logic                 fifo_abort,
  // Frames to rxparse
  output logic                 port_rxparse_valid,
  input  logic                 port_rxparse_ready,
  output logic [    DataW-1:0] port_rxparse_data,
  output logic [    KeepW-1:0] port_rxparse_keep,
  output logic                 port_rxparse_last,
  output logic                 port_rxparse_err
);

  logic rx_mid;  // a frame is partly delivered
  logic rx_close_pend;  // a FIFO reset cut the frame: its closing beat is still owed
  logic rx_close;  // deliver the closing beat now
  logic rx_err;

  assign rx_close           = rx_mid && (rx_close_pend || !link_rst_n);
  assign rx_err             = fifo_data[DataW+KeepW] || fifo_abort;
  assign fifo_ready         = port_rxparse_ready && !rx_close;

  assign port_rxparse_valid = rx_close || fifo_valid;
  assign port_rxparse_data  = rx_close ? '0 : fifo_data[DataW+KeepW-1:KeepW];
  assign port_rxparse_keep  = rx_close ? KeepW'(1) : fifo_data[KeepW-1:0];
  assign port_rxparse_last  = rx_close || fifo_last;
  assign port_rxparse_err   = rx_close || (fifo_last && rx_err);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rx_mid        <= 1'b0;
      rx_close_pend <= 1'b0;
    end else begin
      if (port_rxparse_valid && port_rxparse_ready) begin
        rx_mid <= !port_rxparse_last;
      end
      // The closing beat stays owed until rxparse takes it, even after the reset ends.
      if (rx_close && port_rxparse_ready) begin
        rx_close_pend <= 1'b0;
      end else if (rx_close) begin
        rx_close_pend <= 1'b1;
      end
    end
  end

endmodule
