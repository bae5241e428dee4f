// ebt_rxbuf: shared receive cell buffer with admission (one instance for every port).
// Function: per port, a writer stages the frame's beats until its classification, asks
//           admission, and stores admitted frames in cells of four beats; the cell RAM is one
//           wide single-port RAM (a row is a cell): even cycles write a waiting row (the
//           cycle's owner port first), odd cycles read a row for rxdma unless a port's writer
//           is held by a waiting row (or rxdma wants none), which then writes instead. Free
//           cells come from a FIFO of cell numbers (cells never used are handed out first);
//           each frame's cells are chained in a next-cell RAM. Stored frames are appended to
//           per-queue lists, handed to rxdma on request, read row by row, and freed as rxdma
//           releases each row; a replicated frame is stored once and freed after its last
//           replica.
// Latency:  status to queue event 6 cycles once the frame's last row is written; a row
//           waits at most two cycles for its write (four when both ports' rows wait).
// Handshakes: inputs and outputs as in the interface specification; the rxbuf-rxdma
//           channels are specified in the rxbuf unit page.
module ebt_rxbuf
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg        = ebt_cfg_pkg::CFG_DUAL,
  parameter  int unsigned           FrmCredits = 8,
  parameter  int unsigned           RowCredits = 4,
  localparam int unsigned           NumPorts   = Cfg.num_ports,
  localparam int unsigned           NumFunc    = Cfg.num_func,
  localparam int unsigned           DataW      = Cfg.data_w,
  localparam int unsigned           KeepW      = DataW / 8,
  localparam int unsigned           RowW       = RXB_ROW_BEATS * DataW,
  localparam int unsigned           NumDrop    = NumPorts + 2
) (
  input  logic                        core_clk,
  input  logic                        core_rst_n,
  // classification (rxclass), per port
  input  logic                        rxclass_rxbuf_cls_valid   [NumPorts],
  output logic                        rxclass_rxbuf_cls_ready   [NumPorts],
  input  ebt_rx_cls_t                 rxclass_rxbuf_cls         [NumPorts],
  // frame beats (rxparse), per port
  input  logic                        rxparse_rxbuf_valid       [NumPorts],
  output logic                        rxparse_rxbuf_ready       [NumPorts],
  input  logic            [DataW-1:0] rxparse_rxbuf_data        [NumPorts],
  input  logic            [KeepW-1:0] rxparse_rxbuf_keep        [NumPorts],
  input  logic                        rxparse_rxbuf_last        [NumPorts],
  // end-of-frame status (rxparse), per port
  input  logic                        rxparse_rxbuf_status_valid[NumPorts],
  output logic                        rxparse_rxbuf_status_ready[NumPorts],
  input  ebt_rx_status_t              rxparse_rxbuf_status      [NumPorts],
  // queue configuration (qm) and function table (fm)
  input  logic                        qm_all_qcfg_valid,
  input  ebt_qcfg_t                   qm_all_qcfg,
  input  ebt_func_cfg_t               fm_all_func_cfg           [ NumFunc],
  // default RX queue of every function, function-relative (rxclass RX_DEFQ)
  input  logic            [QID_W-1:0] rxclass_rxbuf_defq        [ NumFunc],
  // register target (regs)
  input  logic                        regs_rxbuf_req_valid,
  output logic                        regs_rxbuf_req_ready,
  input  ebt_reg_req_t                regs_rxbuf_req,
  output logic                        rxbuf_regs_rsp_valid,
  output ebt_reg_rsp_t                rxbuf_regs_rsp,
  // rxdma: queue events, dequeue, frames, rows, releases
  output logic                        rxbuf_rxdma_qev_valid,
  input  logic                        rxbuf_rxdma_qev_ready,
  output ebt_rxbuf_qev_t              rxbuf_rxdma_qev,
  input  logic                        rxdma_rxbuf_deq_valid,
  output logic                        rxdma_rxbuf_deq_ready,
  input  ebt_rxbuf_deq_t              rxdma_rxbuf_deq,
  output logic                        rxbuf_rxdma_frm_valid,
  output ebt_rxbuf_frm_t              rxbuf_rxdma_frm,
  output logic                        rxbuf_rxdma_row_valid,
  output ebt_rxbuf_row_t              rxbuf_rxdma_row,
  output logic            [ RowW-1:0] rxbuf_rxdma_row_data,
  input  logic                        rxdma_rxbuf_row_credit,
  input  logic                        rxdma_rxbuf_rel_valid,
  input  ebt_rxbuf_rel_t              rxdma_rxbuf_rel,
  // drop events (stats): [p] admission at port p, [NumPorts] enqueue, [NumPorts+1] flush
  output logic                        rxbuf_stats_drop_valid    [ NumDrop],
  output ebt_rxbuf_drop_t             rxbuf_stats_drop          [ NumDrop],
  // function-level reset drain (fm): the function holds no cell and no frame in admission
  output logic                        rxbuf_fm_idle             [ NumFunc]
);

  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes;
  localparam int unsigned CellW = $clog2(NumCells);
  localparam int unsigned MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                     Cfg.rx_cell_bytes;
  localparam int unsigned NcW = $clog2(MaxCells + 1);
  localparam int unsigned CntW = $clog2(NumCells + 1);
  localparam int unsigned RoundLen = 2 * NumPorts;
  localparam int unsigned SlotW = ebt_cfg_pkg::idx_w(RoundLen);

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_rxbuf: inconsistent configuration");
  end
  if ((NumCells & (NumCells - 1)) != 0) begin : g_bad_cells
    $error("ebt_rxbuf: the cell_idx count must be a power of two");
  end
  if (NumCells > (1 << RXB_CELL_W)) begin : g_bad_cell_w
    $error("ebt_rxbuf: more cells than RXB_CELL_W can number");
  end
  if (FrmCredits < 2) begin : g_bad_credits
    $error("ebt_rxbuf: FrmCredits must be at least 2");
  end
  if ((NumPorts < 1) || (NumPorts > 2)) begin : g_bad_ports
    $error("ebt_rxbuf: one or two ports");
  end

  logic clk;
  logic rst_n;
  assign clk   = core_clk;
  assign rst_n = core_rst_n;

  // ------------------------------------------------------------------ cell RAM schedule
  // Even cycles are write cycles: the owner port (slot 2p: port p) writes its waiting row,
  // else the other port. Odd cycles are read cycles: the read engine reads a row, unless a
  // port's writer is held by its waiting row (wr_hold), or the read engine wants no row;
  // then that port writes, the port of the previous write cycle first. A port's rows are
  // bounded by its decisions (one every two cycles) and its beats (a row per four), and
  // over any longer time by its line, so the reads get every cycle the ports do not need.
  logic [SlotW-1:0] slot;
  logic             odd_cycle;
  logic             wr_want   [NumPorts];
  logic             wr_hold   [NumPorts];
  logic             wr_cand   [NumPorts];
  logic             wr_gnt    [NumPorts];
  logic             wr_any;
  logic             rd_want;
  logic             rd_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= (slot == SlotW'(RoundLen - 1)) ? '0 : slot + 1'b1;
    end
  end

  assign odd_cycle = slot[0];
  for (genvar p = 0; p < NumPorts; p++) begin : g_cand
    assign wr_cand[p] = odd_cycle ? (wr_hold[p] || (wr_want[p] && !rd_want)) : wr_want[p];
  end

  if (NumPorts > 1) begin : g_gnt2
    logic pri_port;  // port preferred in this cycle when both ask
    assign pri_port  = slot[SlotW-1];
    assign wr_gnt[0] = wr_cand[0] && (pri_port == 1'b0 || !wr_cand[1]);
    assign wr_gnt[1] = wr_cand[1] && (pri_port == 1'b1 || !wr_cand[0]);
    assign wr_any    = wr_cand[0] || wr_cand[1];
  end else begin : g_gnt1
    assign wr_gnt[0] = wr_cand[0];
    assign wr_any    = wr_cand[0];
  end

  // The read engine reads only in an odd cycle that no write takes.
  assign rd_slot = odd_cycle && !wr_any;

  // ------------------------------------------------------------------ port writers
  logic                      adm_req_valid [NumPorts];
  ebt_rx_cls_t               adm_req       [NumPorts];
  logic                      adm_req_qen   [NumPorts];
  logic                      adm_qen_hit   [NumPorts];
  logic                      adm_req_shared[NumPorts];
  logic                      adm_req_phys  [NumPorts];
  logic                      adm_req_qbad  [NumPorts];
  logic                      fin_rep       [NumPorts];
  logic        [NumFunc-1:0] fin_rep_admit [NumPorts];
  logic        [NumFunc-1:0] fin_rep_bucket[NumPorts];
  logic        [  QID_W-1:0] defq_abs      [ NumFunc];
  logic                      defq_ok       [ NumFunc];
  logic                      slot_freed;
  logic                      rd_shared;

  // Default queues made absolute; one outside the function's range is not valid.
  for (genvar f = 0; f < NumFunc; f++) begin : g_defq
    assign defq_abs[f] = fm_all_func_cfg[f].rxq_base + rxclass_rxbuf_defq[f];
    assign defq_ok[f]  = ({1'b0, rxclass_rxbuf_defq[f]} < fm_all_func_cfg[f].rxq_count);
  end
  logic                           adm_rsp_valid [NumPorts];
  logic                           adm_rsp_admit [NumPorts];
  logic                           adm_rsp_bucket[NumPorts];
  logic                           alloc_req     [NumPorts];
  logic                           alloc_gnt     [NumPorts];
  logic           [    CellW-1:0] alloc_cell;
  logic                           pw_en         [NumPorts];
  logic           [    CellW-1:0] pw_cell       [NumPorts];
  logic           [     RowW-1:0] pw_data       [NumPorts];
  logic                           pl_en         [NumPorts];
  logic           [    CellW-1:0] pl_cell       [NumPorts];
  logic           [    CellW-1:0] pl_next       [NumPorts];
  logic                           trim_valid    [NumPorts];
  logic           [      NcW-1:0] trim_cells    [NumPorts];
  logic                           fin_valid     [NumPorts];
  logic                           fin_ready     [NumPorts];
  logic           [    CellW-1:0] fin_first_cell[NumPorts];
  logic           [      NcW-1:0] fin_ncells    [NumPorts];
  logic           [FRM_LEN_W-1:0] fin_len       [NumPorts];
  logic                           fin_trunc     [NumPorts];
  logic                           fin_bucket    [NumPorts];
  ebt_rx_cls_t                    fin_cls       [NumPorts];
  ebt_rx_status_t                 fin_status    [NumPorts];
  logic           [    QID_W-1:0] adm_req_qid   [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_wr
    ebt_rxbuf_wr #(
      .Cfg(Cfg)
    ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cls_valid        (rxclass_rxbuf_cls_valid[p]),
      .cls_ready        (rxclass_rxbuf_cls_ready[p]),
      .cls              (rxclass_rxbuf_cls[p]),
      .beat_valid       (rxparse_rxbuf_valid[p]),
      .beat_ready       (rxparse_rxbuf_ready[p]),
      .beat_data        (rxparse_rxbuf_data[p]),
      .beat_keep        (rxparse_rxbuf_keep[p]),
      .beat_last        (rxparse_rxbuf_last[p]),
      .status_valid     (rxparse_rxbuf_status_valid[p]),
      .status_ready     (rxparse_rxbuf_status_ready[p]),
      .status           (rxparse_rxbuf_status[p]),
      .adm_req_valid    (adm_req_valid[p]),
      .adm_req          (adm_req[p]),
      .adm_rsp_valid    (adm_rsp_valid[p]),
      .adm_rsp_admit    (adm_rsp_admit[p]),
      .adm_rsp_bucket   (adm_rsp_bucket[p]),
      .adm_req_shared   (adm_req_shared[p]),
      .adm_req_phys_held(adm_req_phys[p]),
      .adm_req_qbad     (adm_req_qbad[p]),
      .defq_abs         (defq_abs),
      .defq_ok          (defq_ok),
      .fin_rep          (fin_rep[p]),
      .fin_rep_admit    (fin_rep_admit[p]),
      .fin_rep_bucket   (fin_rep_bucket[p]),
      .alloc_req        (alloc_req[p]),
      .alloc_gnt        (alloc_gnt[p]),
      .alloc_cell       (alloc_cell),
      .wr_want          (wr_want[p]),
      .wr_hold          (wr_hold[p]),
      .wr_gnt           (wr_gnt[p]),
      .wr_en            (pw_en[p]),
      .wr_cell          (pw_cell[p]),
      .wr_data          (pw_data[p]),
      .link_en          (pl_en[p]),
      .link_cell        (pl_cell[p]),
      .link_next        (pl_next[p]),
      .trim_valid       (trim_valid[p]),
      .trim_cells       (trim_cells[p]),
      .fin_valid        (fin_valid[p]),
      .fin_ready        (fin_ready[p]),
      .fin_first_cell   (fin_first_cell[p]),
      .fin_ncells       (fin_ncells[p]),
      .fin_len          (fin_len[p]),
      .fin_trunc        (fin_trunc[p]),
      .fin_bucket       (fin_bucket[p]),
      .fin_cls          (fin_cls[p]),
      .fin_status       (fin_status[p])
    );
    assign adm_req_qid[p] = adm_req[p].qid;
    assign adm_req_qen[p] = adm_qen_hit[p] && !adm_req_qbad[p];
  end

  // ------------------------------------------------------------------ free-cell list
  // Cells never used since reset are handed out from a counter, then from the FIFO of
  // returned cells. One cell per cycle, to one port (the ports alternate when both ask).
  logic [ CntW-1:0] init_next;  // cells 0 .. init_next-1 have been handed out
  logic             init_left;
  logic             fl_out_valid;
  logic [CellW-1:0] fl_out_cell;
  logic             fl_pop;
  logic             fl_in_ready;
  logic [ CntW-1:0] fl_count;
  logic             free_push;
  logic [CellW-1:0] free_cell;
  logic             alloc_any;
  logic             alloc_have;
  logic             alloc_prio;  // port given priority when both ask
  logic [ CntW-1:0] free_cells;

  assign init_left  = (init_next != CntW'(NumCells));
  assign alloc_have = init_left || fl_out_valid;
  assign alloc_cell = init_left ? init_next[CellW-1:0] : fl_out_cell;

  if (NumPorts > 1) begin : g_alloc2
    always_comb begin
      alloc_gnt[0] = alloc_have && alloc_req[0] && (!alloc_req[1] || !alloc_prio);
      alloc_gnt[1] = alloc_have && alloc_req[1] && (!alloc_req[0] || alloc_prio);
    end
    assign alloc_any = alloc_gnt[0] || alloc_gnt[1];
  end else begin : g_alloc1
    assign alloc_gnt[0] = alloc_have && alloc_req[0];
    assign alloc_any    = alloc_gnt[0];
  end

  assign fl_pop = alloc_any && !init_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_next  <= '0;
      alloc_prio <= 1'b0;
    end else begin
      if (alloc_any && init_left) begin
        init_next <= init_next + 1'b1;
      end
      if (alloc_any) begin
        alloc_prio <= !alloc_prio;
      end
    end
  end

  ebt_fifo #(
    .Width   (CellW),
    .Depth   (NumCells),
    .RamBased(1'b1)
  ) u_free (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (free_push),
    .in_ready  (fl_in_ready),
    .in_data   (free_cell),
    .out_valid (fl_out_valid),
    .out_ready (fl_pop),
    .out_data  (fl_out_cell),
    .fifo_count(fl_count)
  );

  assign free_cells = (CntW'(NumCells) - init_next) + fl_count;

  // ------------------------------------------------------------------ admission
  logic                         rel_a_valid;
  logic            [FUNC_W-1:0] rel_a_func;
  logic                         rel_a_bucket;
  logic            [   NcW-1:0] rel_a_cells;
  logic                         rel_b_valid;
  logic            [FUNC_W-1:0] rel_b_func;
  logic                         rel_b_bucket;
  logic            [   NcW-1:0] rel_b_cells;
  logic                         rel_c_valid;
  logic            [FUNC_W-1:0] rel_c_func;
  logic                         rel_c_bucket;
  logic            [   NcW-1:0] rel_c_cells;
  logic                         rel_d_valid;
  logic            [FUNC_W-1:0] rel_d_func;
  logic                         rel_d_bucket;
  logic            [   NcW-1:0] rel_d_cells;
  logic            [  CntW-1:0] uncommitted;  // observed by the checker
  logic                         adm_drop_valid                          [NumPorts];
  ebt_rxbuf_drop_t              adm_drop                                [NumPorts];

  ebt_rxbuf_adm #(
    .Cfg(Cfg)
  ) u_adm (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (adm_req_valid),
    .req          (adm_req),
    .req_qen      (adm_req_qen),
    .req_shared   (adm_req_shared),
    .req_phys_held(adm_req_phys),
    .slot_freed   (slot_freed),
    .rsp_valid    (adm_rsp_valid),
    .rsp_admit    (adm_rsp_admit),
    .rsp_bucket   (adm_rsp_bucket),
    .func_cfg     (fm_all_func_cfg),
    .trim_valid   (trim_valid),
    .trim_cells   (trim_cells),
    .cell_freed   (free_push),
    .rel_a_valid  (rel_a_valid),
    .rel_a_func   (rel_a_func),
    .rel_a_bucket (rel_a_bucket),
    .rel_a_cells  (rel_a_cells),
    .rel_b_valid  (rel_b_valid),
    .rel_b_func   (rel_b_func),
    .rel_b_bucket (rel_b_bucket),
    .rel_b_cells  (rel_b_cells),
    .rel_c_valid  (rel_c_valid),
    .rel_c_func   (rel_c_func),
    .rel_c_bucket (rel_c_bucket),
    .rel_c_cells  (rel_c_cells),
    .rel_d_valid  (rel_d_valid),
    .rel_d_func   (rel_d_func),
    .rel_d_bucket (rel_d_bucket),
    .rel_d_cells  (rel_d_cells),
    .free_cells   (free_cells),
    .reg_req_valid(regs_rxbuf_req_valid),
    .reg_req_ready(regs_rxbuf_req_ready),
    .reg_req      (regs_rxbuf_req),
    .reg_rsp_valid(rxbuf_regs_rsp_valid),
    .reg_rsp      (rxbuf_regs_rsp),
    .drop_valid   (adm_drop_valid),
    .drop         (adm_drop),
    .uncommitted  (uncommitted),
    .func_idle    (rxbuf_fm_idle)
  );

  // ------------------------------------------------------------------ queue lists
  logic                            walk_valid;
  logic                            walk_ready;
  logic            [    CellW-1:0] walk_cell;
  logic            [      NcW-1:0] walk_ncells;
  logic                            q_drop_valid[2];
  ebt_rxbuf_drop_t                 q_drop      [2];
  logic                            rd_valid;
  logic            [    CellW-1:0] rd_cell;
  logic            [      NcW-1:0] rd_ncells;
  logic            [FRM_LEN_W-1:0] rd_len;

  ebt_rxbuf_q #(
    .Cfg       (Cfg),
    .FrmCredits(FrmCredits)
  ) u_q (
    .clk           (clk),
    .rst_n         (rst_n),
    .qcfg_valid    (qm_all_qcfg_valid),
    .qcfg          (qm_all_qcfg),
    .func_cfg      (fm_all_func_cfg),
    .qen_qid       (adm_req_qid),
    .qen_hit       (adm_qen_hit),
    .defq_abs      (defq_abs),
    .defq_ok       (defq_ok),
    .fin_rep       (fin_rep),
    .fin_rep_admit (fin_rep_admit),
    .fin_rep_bucket(fin_rep_bucket),
    .slot_freed    (slot_freed),
    .rd_shared     (rd_shared),
    .fin_valid     (fin_valid),
    .fin_ready     (fin_ready),
    .fin_first_cell(fin_first_cell),
    .fin_ncells    (fin_ncells),
    .fin_len       (fin_len),
    .fin_trunc     (fin_trunc),
    .fin_bucket    (fin_bucket),
    .fin_cls       (fin_cls),
    .fin_status    (fin_status),
    .rel_a_valid   (rel_a_valid),
    .rel_a_func    (rel_a_func),
    .rel_a_bucket  (rel_a_bucket),
    .rel_a_cells   (rel_a_cells),
    .rel_b_valid   (rel_b_valid),
    .rel_b_func    (rel_b_func),
    .rel_b_bucket  (rel_b_bucket),
    .rel_b_cells   (rel_b_cells),
    .rel_c_valid   (rel_c_valid),
    .rel_c_func    (rel_c_func),
    .rel_c_bucket  (rel_c_bucket),
    .rel_c_cells   (rel_c_cells),
    .rel_d_valid   (rel_d_valid),
    .rel_d_func    (rel_d_func),
    .rel_d_bucket  (rel_d_bucket),
    .rel_d_cells   (rel_d_cells),
    .walk_valid    (walk_valid),
    .walk_ready    (walk_ready),
    .walk_cell     (walk_cell),
    .walk_ncells   (walk_ncells),
    .drop_valid    (q_drop_valid),
    .drop          (q_drop),
    .qev_valid     (rxbuf_rxdma_qev_valid),
    .qev_ready     (rxbuf_rxdma_qev_ready),
    .qev           (rxbuf_rxdma_qev),
    .deq_valid     (rxdma_rxbuf_deq_valid),
    .deq_ready     (rxdma_rxbuf_deq_ready),
    .deq           (rxdma_rxbuf_deq),
    .frm_valid     (rxbuf_rxdma_frm_valid),
    .frm           (rxbuf_rxdma_frm),
    .frame_done    (rxdma_rxbuf_rel_valid && rxdma_rxbuf_rel.frame_end),
    .rd_valid      (rd_valid),
    .rd_cell       (rd_cell),
    .rd_ncells     (rd_ncells),
    .rd_len        (rd_len)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_drop
    assign rxbuf_stats_drop_valid[p] = adm_drop_valid[p];
    assign rxbuf_stats_drop[p]       = adm_drop[p];
  end
  assign rxbuf_stats_drop_valid[NumPorts]   = q_drop_valid[0];
  assign rxbuf_stats_drop[NumPorts]         = q_drop[0];
  assign rxbuf_stats_drop_valid[NumPorts+1] = q_drop_valid[1];
  assign rxbuf_stats_drop[NumPorts+1]       = q_drop[1];

  // ------------------------------------------------------------------ read engine, walker
  logic             cell_rd_en;
  logic [CellW-1:0] cell_rd_addr;
  logic             next_rd_en;
  logic [CellW-1:0] next_rd_addr;
  logic [CellW-1:0] next_rd_data;

  ebt_rxbuf_rd #(
    .Cfg       (Cfg),
    .FrmCredits(FrmCredits),
    .RowCredits(RowCredits)
  ) u_rd (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_slot     (rd_slot),
    .rd_want     (rd_want),
    .frm_valid   (rd_valid),
    .frm_cell    (rd_cell),
    .frm_ncells  (rd_ncells),
    .frm_len     (rd_len),
    .frm_shared  (rd_shared),
    .cell_rd_en  (cell_rd_en),
    .cell_rd_addr(cell_rd_addr),
    .next_rd_en  (next_rd_en),
    .next_rd_addr(next_rd_addr),
    .next_rd_data(next_rd_data),
    .row_valid   (rxbuf_rxdma_row_valid),
    .row         (rxbuf_rxdma_row),
    .row_credit  (rxdma_rxbuf_row_credit),
    .walk_valid  (walk_valid),
    .walk_ready  (walk_ready),
    .walk_cell   (walk_cell),
    .walk_ncells (walk_ncells),
    .rel_valid   (rxdma_rxbuf_rel_valid),
    .rel         (rxdma_rxbuf_rel),
    .free_push   (free_push),
    .free_cell   (free_cell)
  );

  // ------------------------------------------------------------------ cell RAM, next-cell RAM
  // A write grant carries the granted port's row and link; otherwise the read engine's row.
  logic             cram_en;
  logic             cram_we;
  logic [CellW-1:0] cram_addr;
  logic [ RowW-1:0] cram_wdata;
  logic             nram_we;
  logic [CellW-1:0] nram_waddr;
  logic [CellW-1:0] nram_wdata;

  always_comb begin
    cram_en    = cell_rd_en;
    cram_we    = 1'b0;
    cram_addr  = cell_rd_addr;
    cram_wdata = pw_data[0];
    nram_we    = 1'b0;
    nram_waddr = pl_cell[0];
    nram_wdata = pl_next[0];
    for (int p = 0; p < NumPorts; p++) begin
      if (wr_gnt[p]) begin
        cram_en    = pw_en[p];
        cram_we    = 1'b1;
        cram_addr  = pw_cell[p];
        cram_wdata = pw_data[p];
        nram_we    = pl_en[p];
        nram_waddr = pl_cell[p];
        nram_wdata = pl_next[p];
      end
    end
  end

  ebt_ram_1rw #(
    .Width(RowW),
    .Depth(NumCells)
  ) u_cells (
    .clk      (clk),
    .ram_en   (cram_en),
    .ram_we   (cram_we),
    .ram_addr (cram_addr),
    .ram_wdata(cram_wdata),
    .ram_rdata(rxbuf_rxdma_row_data)
  );

  ebt_ram_1r1w #(
    .Width(CellW),
    .Depth(NumCells)
  ) u_next (
    .clk    (clk),
    .wr_en  (nram_we),
    .wr_addr(nram_waddr),
    .wr_data(nram_wdata),
    .rd_en  (next_rd_en),
    .rd_addr(next_rd_addr),
    .rd_data(next_rd_data)
  );

  // The free list can hold every cell, so a push always finds room.
  logic unused_fl_in_ready;
  assign unused_fl_in_ready = fl_in_ready;

endmodule
