// ebt_port_chk: concurrent assertions of ebt_port, bound to every instance.
// Function: rxparse payload held until ready (core_clk, outside a FIFO reset); MAC TX valid
//           and payload held until tready (port_clk, outside a port reset, so across a core
//           reset too); err only with last; tuser (abort) only on a closing beat (with last,
//           keep lane 0, data zero) loaded while one was owed; the TX FIFO is not read while a
//           closing beat is owed; a closing beat is owed only inside a frame. Link reset
//           order, both FIFOs: the writer side falls only while the reader side is in reset,
//           and the reader side is released only after the writer side was seen in reset.
// Latency:  checker only.
// Handshakes: observes the unit's streams and the port-side TX adapter's closing state.
module ebt_port_chk #(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg   = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           DataW = Cfg.data_w,
  localparam int unsigned           KeepW = DataW / 8
) (
  input logic             core_clk,
  input logic             port_clk,
  input logic             core_rst_sync_n,
  input logic             core_link_rst_n,
  input logic             port_rst_sync_n,
  input logic             port_link_rst_n,
  input logic             tx_wr_rst_n,
  input logic             rx_wr_rst_n,
  input logic             port_rxparse_valid,
  input logic             port_rxparse_ready,
  input logic [DataW-1:0] port_rxparse_data,
  input logic [KeepW-1:0] port_rxparse_keep,
  input logic             port_rxparse_last,
  input logic             port_rxparse_err,
  input logic             mac_tx_tvalid,
  input logic             mac_tx_tready,
  input logic [DataW-1:0] mac_tx_tdata,
  input logic [KeepW-1:0] mac_tx_tkeep,
  input logic             mac_tx_tlast,
  input logic             mac_tx_tuser,
  input logic             tx_rd_valid,
  input logic             tx_rd_ready,
  // closing state of the port-side TX adapter
  input logic             tx_close_now,
  input logic             tx_mid,
  input logic             tx_load_close
);

  a_rx_stable :
  assert property (@(posedge core_clk) disable iff (!core_link_rst_n)
    (port_rxparse_valid && !port_rxparse_ready) |=> (port_rxparse_valid &&
    $stable(
    {port_rxparse_data, port_rxparse_keep, port_rxparse_last, port_rxparse_err}
  )));
  a_rx_err_last :
  assert property (@(posedge core_clk) disable iff (!core_link_rst_n)
    (port_rxparse_valid && port_rxparse_err) |-> port_rxparse_last);
  a_tx_stable :
  assert property (@(posedge port_clk) disable iff (!port_rst_sync_n)
    (mac_tx_tvalid && !mac_tx_tready) |=> (mac_tx_tvalid &&
    $stable(
    {mac_tx_tdata, mac_tx_tkeep, mac_tx_tlast, mac_tx_tuser}
  )));
  a_tx_abort_close :
  assert property (@(posedge port_clk) disable iff (!port_rst_sync_n)
    (mac_tx_tvalid && mac_tx_tuser) |->
    (mac_tx_tlast && (mac_tx_tkeep == KeepW'(1)) && (mac_tx_tdata == '0)));
  a_tx_abort_owed :
  assert property (@(posedge port_clk) disable iff (!port_rst_sync_n)
    (mac_tx_tvalid && mac_tx_tuser && !$past(
    mac_tx_tvalid && mac_tx_tuser && !mac_tx_tready
  )) |-> $past(
    tx_load_close
  ));
  a_tx_close_owed :
  assert property (@(posedge port_clk) disable iff (!port_rst_sync_n)
    tx_load_close |-> tx_close_now);
  a_tx_no_read_owed :
  assert property (@(posedge port_clk) disable iff (!port_rst_sync_n)
    tx_close_now |-> !(tx_rd_valid && tx_rd_ready));
  a_tx_close_mid :
  assert property (@(posedge port_clk) disable iff (!port_rst_sync_n) tx_close_now |-> tx_mid);

  // Link reset order. The writer side is the reader side's level synchronized into the
  // writer's domain: it falls only while the reader side is still in reset. The reader side
  // is released only once the writer side was seen in reset since the reader's fall (a
  // sticky flag in the reader's domain, cleared while the reader runs).
  logic tx_wr_seen;  // TX writer (core domain) seen in reset while the TX reader is in it
  logic rx_wr_seen;  // RX writer (port domain) seen in reset while the RX reader is in it

  always_ff @(posedge port_clk or negedge port_rst_sync_n) begin
    if (!port_rst_sync_n) begin
      tx_wr_seen <= 1'b0;
    end else if (port_link_rst_n) begin
      tx_wr_seen <= 1'b0;
    end else if (!tx_wr_rst_n) begin
      tx_wr_seen <= 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_sync_n) begin
    if (!core_rst_sync_n) begin
      rx_wr_seen <= 1'b0;
    end else if (core_link_rst_n) begin
      rx_wr_seen <= 1'b0;
    end else if (!rx_wr_rst_n) begin
      rx_wr_seen <= 1'b1;
    end
  end

  a_tx_wr_fall :
  assert property (@(posedge core_clk) $fell(tx_wr_rst_n) |-> !port_link_rst_n);
  a_rx_wr_fall :
  assert property (@(posedge port_clk) $fell(rx_wr_rst_n) |-> !core_link_rst_n);
  a_tx_rd_release :
  assert property (@(posedge port_clk) disable iff (!port_rst_sync_n) $rose(
    port_link_rst_n
  ) |-> tx_wr_seen);
  a_rx_rd_release :
  assert property (@(posedge core_clk) disable iff (!core_rst_sync_n) $rose(
    core_link_rst_n
  ) |-> rx_wr_seen);

endmodule
