// ebt_port_rx_mac: port-side RX adapter of ebt_port: MAC RX stream into the RX async FIFO.
// Function: builds the FIFO entry {err, data, keep} with err = tuser on the last beat. A
//           frame in progress when the FIFO (link) reset asserts, or arriving while it is
//           held, is not passed on (the FIFO would otherwise take its tail as a frame).
// Latency:  combinational (no register).
// Handshakes: MAC RX valid only (no tready); the FIFO write side never stalls (packet mode).
module ebt_port_rx_mac #(
  parameter  int unsigned DataW = 512,
  localparam int unsigned KeepW = DataW / 8
) (
  input  logic                 port_clk,
  input  logic                 port_rst_n,     // port domain reset (synchronized)
  input  logic                 link_rst_n,     // FIFO reset in the port domain (synchronized)
  // MAC RX stream
  input  logic                 mac_rx_tvalid,
  input  logic [    DataW-1:0] mac_rx_tdata,
  input  logic [    KeepW-1:0] mac_rx_tkeep,
  input  logic                 mac_rx_tlast,
  input  logic                 mac_rx_tuser,
  // Write side of the RX FIFO
  output logic                 fifo_valid,
  output logic [DataW+KeepW:0] fifo_data,
  output logic                 fifo_last
);

  logic rx_mid;  // the MAC is inside a frame
  logic rx_skip;  // the current frame was cut by a FIFO reset: do not pass it on
  logic rx_skip_now;

  assign rx_skip_now = rx_skip || !link_rst_n;
  assign fifo_valid  = mac_rx_tvalid && !rx_skip_now;
  assign fifo_data   = {mac_rx_tlast && mac_rx_tuser, mac_rx_tdata, mac_rx_tkeep};
  assign fifo_last   = mac_rx_tlast;

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      rx_mid  <= 1'b0;
      rx_skip <= 1'b0;
    end else begin
      if (mac_rx_tvalid) begin
        rx_mid <= !mac_rx_tlast;
      end
      if (mac_rx_tvalid && mac_rx_tlast) begin
        rx_skip <= 1'b0;
      end else if (rx_skip_now && mac_rx_tvalid) begin
        rx_skip <= 1'b1;
      end else if (!link_rst_n && rx_mid) begin
        rx_skip <= 1'b1;
      end
    end
  end

endmodule
