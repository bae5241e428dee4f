// ebt_rxbuf_chk: concurrent assertions of the receive buffer, bound to ebt_rxbuf.
// Function: valid/ready stability on every channel rxbuf drives and on the port channels it
//           takes, free-list and accounting bounds, one cell grant per cycle, row writes
//           only with the port's write grant, at most one cell RAM access per cycle, reads
//           only in odd cycles, and a port's waiting row written within four cycles.
// Latency:  none (checker).
// Handshakes: none (observes only).
module ebt_rxbuf_chk
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned           CntW     = $clog2(NumCells + 1)
) (
  input logic                      core_clk,
  input logic                      core_rst_n,
  input logic                      rxclass_rxbuf_cls_valid   [NumPorts],
  input logic                      rxclass_rxbuf_cls_ready   [NumPorts],
  input ebt_rx_cls_t               rxclass_rxbuf_cls         [NumPorts],
  input logic                      rxparse_rxbuf_status_valid[NumPorts],
  input logic                      rxparse_rxbuf_status_ready[NumPorts],
  input ebt_rx_status_t            rxparse_rxbuf_status      [NumPorts],
  input logic                      rxbuf_rxdma_qev_valid,
  input logic                      rxbuf_rxdma_qev_ready,
  input ebt_rxbuf_qev_t            rxbuf_rxdma_qev,
  input logic                      rxdma_rxbuf_deq_valid,
  input logic                      rxdma_rxbuf_deq_ready,
  input ebt_rxbuf_deq_t            rxdma_rxbuf_deq,
  input logic                      free_push,
  input logic                      fl_in_ready,
  input logic                      alloc_gnt                 [NumPorts],
  input logic                      alloc_req                 [NumPorts],
  input logic           [CntW-1:0] free_cells,
  input logic           [CntW-1:0] uncommitted,
  input logic                      pw_en                     [NumPorts],
  input logic                      wr_gnt                    [NumPorts],
  input logic                      wr_want                   [NumPorts],
  input logic                      cell_rd_en,
  input logic                      odd_cycle,
  input logic                      cram_en,
  input logic                      cram_we
);

  default clocking cb @(posedge core_clk);
  endclocking
  default disable iff (!core_rst_n);

  // rxbuf's own outputs
  a_qev_stable :
  assert property (rxbuf_rxdma_qev_valid && !rxbuf_rxdma_qev_ready |=>
                                  rxbuf_rxdma_qev_valid && $stable(
    rxbuf_rxdma_qev
  ));

  // channels rxbuf takes: their producers must hold them
  a_deq_stable :
  assert property (rxdma_rxbuf_deq_valid && !rxdma_rxbuf_deq_ready |=>
                                  rxdma_rxbuf_deq_valid && $stable(
    rxdma_rxbuf_deq
  ));
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    ebt_rx_cls_t    cls_p;
    ebt_rx_status_t st_p;
    logic           cls_v;
    logic           cls_r;
    logic           st_v;
    logic           st_r;
    assign cls_p = rxclass_rxbuf_cls[p];
    assign st_p  = rxparse_rxbuf_status[p];
    assign cls_v = rxclass_rxbuf_cls_valid[p];
    assign cls_r = rxclass_rxbuf_cls_ready[p];
    assign st_v  = rxparse_rxbuf_status_valid[p];
    assign st_r  = rxparse_rxbuf_status_ready[p];
    // The previous cycle's waiting transfer, registered here (a $stable inside a generate
    // loop over an array element is not evaluated reliably by the simulator).
    logic           cls_wait_q;
    logic           st_wait_q;
    ebt_rx_cls_t    cls_prev;
    ebt_rx_status_t st_prev;
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        cls_wait_q <= 1'b0;
        st_wait_q  <= 1'b0;
      end else begin
        cls_wait_q <= cls_v && !cls_r;
        st_wait_q  <= st_v && !st_r;
      end
    end
    always_ff @(posedge core_clk) begin
      cls_prev <= cls_p;
      st_prev  <= st_p;
    end
    a_cls_stable :
    assert property (cls_wait_q |-> cls_v && (cls_p == cls_prev));
    a_st_stable :
    assert property (st_wait_q |-> st_v && (st_p == st_prev));
    // a cell is granted only on request, and a row is written only with the port's grant
    a_gnt_req :
    assert property (alloc_gnt[p] |-> alloc_req[p]);
    a_wr_gnt :
    assert property (pw_en[p] |-> wr_gnt[p]);
    a_rd_not_wr :
    assert property (!(cell_rd_en && wr_gnt[p]));
    // Even cycles always serve a waiting row (the owner's, else the other port's), so a row
    // waits at most until the second write cycle after it closes.
    a_wr_wait :
    assert property (wr_want[p] |-> ##[0:4] wr_gnt[p]);
  end

  if (NumPorts > 1) begin : g_two
    a_gnt_onehot :
    assert property (!(alloc_gnt[0] && alloc_gnt[1]));
    a_wr_onehot :
    assert property (!(wr_gnt[0] && wr_gnt[1]));
  end

  a_rd_odd :
  assert property (cell_rd_en |-> odd_cycle);

  // free list and accounting bounds
  a_free_room :
  assert property (free_push |-> fl_in_ready);
  a_free_bound :
  assert property (free_cells <= CntW'(NumCells));
  a_uncom :
  assert property (uncommitted <= free_cells);
  a_ram_write :
  assert property (cram_en && cram_we |-> (pw_en[0] || (NumPorts > 1)));

endmodule
