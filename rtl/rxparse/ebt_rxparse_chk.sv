// ebt_rxparse_chk: concurrent assertions of ebt_rxparse, bound to every instance.
// Function: output channels hold valid and payload until accepted; the data, header and
//           result FIFOs never see a push they refuse (room is reserved at acceptance); the
//           header record of a frame is always ahead of its data.
// Latency:  checker only.
// Handshakes: observes the unit's channels.
module ebt_rxparse_chk
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg       = CFG_DUAL,
  localparam int unsigned DataW     = Cfg.data_w,
  localparam int unsigned BeatBytes = DataW / 8
) (
  input logic                           core_clk,
  input logic                           core_rst_n,
  input logic                           port_rxparse_valid,
  input logic                           port_rxparse_ready,
  input logic                           rxparse_rxclass_hdr_valid,
  input logic                           rxparse_rxclass_hdr_ready,
  input ebt_rx_hdr_t                    rxparse_rxclass_hdr,
  input logic                           rxparse_rxbuf_valid,
  input logic                           rxparse_rxbuf_ready,
  input logic           [    DataW-1:0] rxparse_rxbuf_data,
  input logic           [BeatBytes-1:0] rxparse_rxbuf_keep,
  input logic                           rxparse_rxbuf_last,
  input logic                           rxparse_rxbuf_status_valid,
  input logic                           rxparse_rxbuf_status_ready,
  input ebt_rx_status_t                 rxparse_rxbuf_status,
  input logic                           s0_valid,
  input logic                           dat_in_ready,
  input logic                           s7_valid,
  input logic                           hdr_in_ready,
  input logic                           res_in_ready
);

  a_hdr_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxparse_rxclass_hdr_valid && !rxparse_rxclass_hdr_ready |=>
      rxparse_rxclass_hdr_valid && $stable(
    rxparse_rxclass_hdr
  ));

  a_data_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxparse_rxbuf_valid && !rxparse_rxbuf_ready |=>
      rxparse_rxbuf_valid && $stable(
    rxparse_rxbuf_data
  ) && $stable(
    rxparse_rxbuf_keep
  ) && $stable(
    rxparse_rxbuf_last
  ));

  a_status_stable :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxparse_rxbuf_status_valid && !rxparse_rxbuf_status_ready |=>
      rxparse_rxbuf_status_valid && $stable(
    rxparse_rxbuf_status
  ));

  a_keep_first_lane :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxparse_rxbuf_valid |-> rxparse_rxbuf_keep[0]);

  a_dat_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) s0_valid |-> dat_in_ready);

  a_hdr_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) s7_valid |-> hdr_in_ready);

  a_res_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) s7_valid |-> res_in_ready);

  // The frame counters below compare header records sent with frames started on the data
  // output: a frame's first beat never leaves before its header record was sent.
  logic [15:0] hdr_sent;
  logic [15:0] frm_started;
  logic        frm_mid;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hdr_sent    <= '0;
      frm_started <= '0;
      frm_mid     <= 1'b0;
    end else begin
      if (rxparse_rxclass_hdr_valid && rxparse_rxclass_hdr_ready) begin
        hdr_sent <= hdr_sent + 1'b1;
      end
      if (rxparse_rxbuf_valid && rxparse_rxbuf_ready) begin
        if (!frm_mid) begin
          frm_started <= frm_started + 1'b1;
        end
        frm_mid <= !rxparse_rxbuf_last;
      end
    end
  end

  a_hdr_first :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxparse_rxbuf_valid && !frm_mid |-> (frm_started != hdr_sent) || rxparse_rxclass_hdr_valid);

  logic unused_in;
  assign unused_in = ^{port_rxparse_valid, port_rxparse_ready};

endmodule
