// ebt_port_tx_core: core-side TX adapter of ebt_port: txoff frames into the TX async FIFO.
// Function: passes beats {data, keep} and last to the FIFO. While the FIFO (link) is held in
//           reset, and for the rest of any frame that such a reset cut, beats are accepted
//           and discarded, so that txoff never stalls and the MAC never receives a frame
//           without its start.
// Latency:  combinational (no register).
// Handshakes: txoff_port valid/ready in, fifo valid/ready out.
module ebt_port_tx_core #(
  parameter  int unsigned DataW = 512,
  localparam int unsigned KeepW = DataW / 8
) (
  input  logic                   core_clk,
  input  logic                   core_rst_n,        // core domain reset (synchronized)
  input  logic                   link_rst_n,        // FIFO reset in the core domain (synchronized)
  // Frames from txoff
  input  logic                   txoff_port_valid,
  output logic                   txoff_port_ready,
  input  logic [      DataW-1:0] txoff_port_data,
  input  logic [      KeepW-1:0] txoff_port_keep,
  input  logic                   txoff_port_last,
  // Write side of the TX FIFO
  output logic                   fifo_valid,
  input  logic                   fifo_ready,
  output logic [DataW+KeepW-1:0] fifo_data,
  output logic                   fifo_last
);

  logic tx_mid;  // a frame has started and not ended
  logic tx_discard;  // the current frame was cut by a FIFO reset: drop its remaining beats
  logic tx_drop_now;
  logic tx_accept;

  assign tx_drop_now      = tx_discard || !link_rst_n;
  assign fifo_valid       = txoff_port_valid && !tx_drop_now;
  assign fifo_data        = {txoff_port_data, txoff_port_keep};
  assign fifo_last        = txoff_port_last;
  assign txoff_port_ready = tx_drop_now || fifo_ready;
  assign tx_accept        = txoff_port_valid && txoff_port_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tx_mid     <= 1'b0;
      tx_discard <= 1'b0;
    end else begin
      if (tx_accept) begin
        tx_mid <= !txoff_port_last;
      end
      if (tx_accept && txoff_port_last) begin
        tx_discard <= 1'b0;
      end else if (tx_drop_now && tx_accept) begin
        tx_discard <= 1'b1;
      end else if (!link_rst_n && tx_mid) begin
        tx_discard <= 1'b1;
      end
    end
  end

endmodule
