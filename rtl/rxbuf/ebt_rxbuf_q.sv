// ebt_rxbuf_q: receive buffer enqueue engine, per-queue frame lists, dequeue and flush.
// Function: the enqueue engine takes stored frames from the port writers (round robin) and
//           forms one destination per cycle in ebt_rxbuf_esel (stages A and B); its issue
//           stage (C) drops destinations whose queue is no longer enabled or that are
//           errored under rx_discard, writes the frame record (by first cell) and appends
//           a reference to the queue's list: the first cell of a unicast frame, a replica
//           node per destination of a replicated one (its shared slot counting them). Lists
//           are singly linked through a link RAM, head and tail per queue in RAM. One list
//           operation (enqueue, dequeue for rxdma, flush dequeue) enters a three-stage
//           pipeline per cycle; an enqueue may follow enqueues of its queue in every cycle
//           (their head and tail forwarded to it in s1), any other operation waits while its
//           queue is in the pipeline. A disabled, stopped or scrubbed queue is flushed (its
//           references dropped, space released, cells walked back when no other reference
//           holds them); a flushed event follows its last head event.
// Latency:  frame taken from its port to issue 2 cycles, issue to head event 3; dequeue
//           request to frame out 3 cycles.
// Handshakes: fin and dequeue requests valid/ready; queue events valid/ready from a FIFO;
//           frame out, read requests, releases and drop events have no ready (room is
//           guaranteed by rxdma's frame credits and by the issue checks here).
module ebt_rxbuf_q
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL,
  parameter int unsigned FrmCredits = 8,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc = Cfg.num_func,
  localparam int unsigned NumQ = Cfg.num_rxq,
  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned CellW = $clog2(NumCells),
  localparam int unsigned MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                     Cfg.rx_cell_bytes,
  localparam int unsigned NcW = $clog2(MaxCells + 1),
  localparam int unsigned QIdxW = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input logic clk,
  input logic rst_n,
  // queue configuration
  input logic qcfg_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // only op, rx and qid of a push matter here
  input ebt_qcfg_t qcfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input ebt_func_cfg_t func_cfg[NumFunc],
  input logic [QID_W-1:0] defq_abs[NumFunc],
  input logic defq_ok[NumFunc],
  // queue enable lookup for admission
  input logic [QID_W-1:0] qen_qid[NumPorts],
  output logic qen_hit[NumPorts],
  // stored frames from the port writers
  input logic fin_valid[NumPorts],
  output logic fin_ready[NumPorts],
  input logic [CellW-1:0] fin_first_cell[NumPorts],
  input logic [NcW-1:0] fin_ncells[NumPorts],
  input logic [FRM_LEN_W-1:0] fin_len[NumPorts],
  input logic fin_trunc[NumPorts],
  input logic fin_bucket[NumPorts],
  input ebt_rx_cls_t fin_cls[NumPorts],
  input ebt_rx_status_t fin_status[NumPorts],
  input logic fin_rep[NumPorts],
  input logic [NumFunc-1:0] fin_rep_admit[NumPorts],
  input logic [NumFunc-1:0] fin_rep_bucket[NumPorts],
  // releases to the admission unit: a = enqueue issue, b = consumed, c = flush,
  // d = a unicast frame's trim as it leaves its port (stage A)
  output logic rel_a_valid,
  output logic [FUNC_W-1:0] rel_a_func,
  output logic rel_a_bucket,
  output logic [NcW-1:0] rel_a_cells,
  output logic rel_b_valid,
  output logic [FUNC_W-1:0] rel_b_func,
  output logic rel_b_bucket,
  output logic [NcW-1:0] rel_b_cells,
  output logic rel_c_valid,
  output logic [FUNC_W-1:0] rel_c_func,
  output logic rel_c_bucket,
  output logic [NcW-1:0] rel_c_cells,
  output logic rel_d_valid,
  output logic [FUNC_W-1:0] rel_d_func,
  output logic rel_d_bucket,
  output logic [NcW-1:0] rel_d_cells,
  output logic slot_freed,
  // chains to walk back to the free list (dropped stored frames)
  output logic walk_valid,
  input logic walk_ready,
  output logic [CellW-1:0] walk_cell,
  output logic [NcW-1:0] walk_ncells,
  // drop events after frame start: [0] enqueue engine, [1] flush
  output logic drop_valid[2],
  output ebt_rxbuf_drop_t drop[2],
  // rxdma side
  output logic qev_valid,
  input logic qev_ready,
  output ebt_rxbuf_qev_t qev,
  input logic deq_valid,
  output logic deq_ready,
  input ebt_rxbuf_deq_t deq,
  output logic frm_valid,
  output ebt_rxbuf_frm_t frm,
  input logic frame_done,  // rxdma released a frame's last row
  // read requests to the read engine
  output logic rd_valid,
  output logic [CellW-1:0] rd_cell,
  output logic [NcW-1:0] rd_ncells,
  output logic [FRM_LEN_W-1:0] rd_len,
  output logic rd_shared
);

  localparam int unsigned QevDepth = 8;
  localparam int unsigned WalkDepth = 8;
  localparam int unsigned NumRep = rxb_num_rep_nodes(NumFunc);
  localparam int unsigned RepIdxW = $clog2(NumRep);
  localparam int unsigned NodeW = $clog2(NumCells + NumRep);
  localparam int unsigned NumShared = rxb_num_shared(NumFunc);
  localparam int unsigned SlotIdxW = $clog2(NumShared);

  typedef enum logic [1:0] {
    OP_NONE = 2'd0,
    OP_ENQ  = 2'd1,  // append a reference
    OP_DEQ  = 2'd2,  // take the head reference for rxdma
    OP_FDEQ = 2'd3   // take the head reference to drop it (flush)
  } op_e;

  typedef struct packed {
    logic [FRM_LEN_W-1:0]  len;
    ebt_rx_flags_t         flags;
    ebt_l3_type_e          l3_type;
    ebt_l4_type_e          l4_type;
    logic [VLAN_TCI_W-1:0] vlan_tci;
    logic [RSS_HASH_W-1:0] rss_hash;
    ebt_hash_type_e        hash_type;
    logic [FUNC_W-1:0]     func;       // unicast frames
    logic                  bucket;
    logic [QID_W-1:0]      qid;
    logic [NcW-1:0]        ncells;
  } rec_t;

  // A replica's own fields.
  typedef struct packed {
    logic [FUNC_W-1:0]   func;
    logic                bucket;
    logic [QID_W-1:0]    qid;
    logic [SlotIdxW-1:0] slot;
  } rep_t;

  typedef struct packed {
    logic [NodeW-1:0] head;
    logic [CellW-1:0] head_cell;
    logic [NodeW-1:0] tail;
  } ht_t;

  typedef struct packed {
    logic [NodeW-1:0]     next;
    logic [CellW-1:0]     next_cell;
    logic [FRM_LEN_W-1:0] next_len;
  } link_t;

  typedef struct packed {
    op_e                  op;
    logic [QIdxW-1:0]     q;
    logic [NodeW-1:0]     node;
    logic [CellW-1:0]     cell_idx;
    logic [FRM_LEN_W-1:0] len;
  } op_t;

  // ------------------------------------------------------------------ queue flags
  logic [ NumQ-1:0] qen;  // enabled
  logic [ NumQ-1:0] nonempty;  // list holds at least one reference
  logic [ NumQ-1:0] flush_pend;  // to be flushed

  logic [QIdxW-1:0] cfg_q;
  logic             cfg_rx;
  assign cfg_q  = qcfg.qid[QIdxW-1:0];
  assign cfg_rx = qcfg_valid && qcfg.rx;

  for (genvar p = 0; p < NumPorts; p++) begin : g_qen
    assign qen_hit[p] = qen[qen_qid[p][QIdxW-1:0]];
  end

  // ------------------------------------------------------------------ pipeline registers
  op_t op_s0;
  op_t op_s1;
  op_t op_s2;
  logic ne_s1;
  logic ne_s2;
  ht_t ht_s2;

  logic qev_in_valid;
  logic qev_in_ready;
  ebt_rxbuf_qev_t qev_in;
  logic [$clog2(QevDepth+1)-1:0] qev_count;
  logic qev_room;
  logic [$clog2(WalkDepth+1)-1:0] walk_count;
  logic walk_in_ready;

  // An issued operation may push one queue event and one walk request two cycles later.
  assign qev_room = (qev_count <= ($clog2(QevDepth + 1))'(QevDepth - 3));

  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and queue of an operation matter
  function automatic logic busy_q(op_t a, op_t b, logic [QIdxW-1:0] q);
    return ((a.op != OP_NONE) && (a.q == q)) || ((b.op != OP_NONE) && (b.q == q));
  endfunction
  // An enqueue waits only for dequeues of its queue in s1 and s2: enqueues ahead of it
  // hand it their head and tail by forwarding.
  function automatic logic busy_deq_q(op_t a, op_t b, logic [QIdxW-1:0] q);
    return ((a.op != OP_NONE) && (a.op != OP_ENQ) && (a.q == q)) ||
           ((b.op != OP_NONE) && (b.op != OP_ENQ) && (b.q == q));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------ enqueue engine
  // Stages A (port arbitration into a frame FIFO) and B (destination, registered) are in
  // ebt_rxbuf_esel; stage C, here, issues one destination per cycle from that register:
  // the queue's enable is read from the registered queue number, the interlock compares it
  // with the dequeues in s1 and s2 (enqueues ahead of it are forwarded).
  localparam int unsigned RefsW = 7;

  logic                           e_valid;
  logic                           e_go;  // the engine acts on the destination this cycle
  logic           [ SlotIdxW-1:0] e_slot_q;
  logic                           e_first;
  logic                           e_rep;
  logic           [    RefsW-1:0] e_refs;
  logic           [ FuncIdxW-1:0] e_func;
  logic           [    QIdxW-1:0] e_q;
  logic                           e_bucket;
  logic                           e_discard_err;
  logic                           e_defq_bad;
  logic           [    CellW-1:0] e_first_cell;
  logic           [      NcW-1:0] e_ncells;
  logic           [FRM_LEN_W-1:0] e_len;
  logic                           e_trunc;
  logic                           e_frame_bucket;
  /* verilator lint_off UNUSEDSIGNAL */  // replication map and the frame length unused here
  ebt_rx_cls_t                    e_cls;
  ebt_rx_status_t                 e_st;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           e_discard_q;
  logic                           e_no_node;
  logic                           e_discard;
  logic           [ SlotIdxW-1:0] e_slot;
  logic           [ SlotIdxW-1:0] shr_alloc_slot;
  logic           [    NodeW-1:0] e_node;
  logic                           node_avail;
  logic           [  RepIdxW-1:0] node_idx;
  rec_t                           e_rec;

  ebt_rxbuf_esel #(
    .Cfg(Cfg)
  ) u_esel (
    .clk             (clk),
    .rst_n           (rst_n),
    .func_cfg        (func_cfg),
    .defq_abs        (defq_abs),
    .defq_ok         (defq_ok),
    .fin_valid       (fin_valid),
    .fin_ready       (fin_ready),
    .fin_first_cell  (fin_first_cell),
    .fin_ncells      (fin_ncells),
    .fin_len         (fin_len),
    .fin_trunc       (fin_trunc),
    .fin_bucket      (fin_bucket),
    .fin_cls         (fin_cls),
    .fin_status      (fin_status),
    .fin_rep         (fin_rep),
    .fin_rep_admit   (fin_rep_admit),
    .fin_rep_bucket  (fin_rep_bucket),
    .trim_valid      (rel_d_valid),
    .trim_func       (rel_d_func),
    .trim_bucket     (rel_d_bucket),
    .trim_cells      (rel_d_cells),
    .dst_valid       (e_valid),
    .dst_ready       (e_go),
    .dst_first       (e_first),
    .dst_rep         (e_rep),
    .dst_refs        (e_refs),
    .dst_func        (e_func),
    .dst_q           (e_q),
    .dst_bucket      (e_bucket),
    .dst_discard_err (e_discard_err),
    .dst_defq_bad    (e_defq_bad),
    .dst_first_cell  (e_first_cell),
    .dst_ncells      (e_ncells),
    .dst_len         (e_len),
    .dst_trunc       (e_trunc),
    .dst_frame_bucket(e_frame_bucket),
    .dst_cls         (e_cls),
    .dst_status      (e_st)
  );

  assign e_slot      = e_first ? shr_alloc_slot : e_slot_q;
  assign e_discard_q = !qen[e_q] || e_defq_bad;
  assign e_no_node   = e_rep && !node_avail;
  assign e_discard   = e_discard_err || e_discard_q || e_no_node;
  assign e_node      = e_rep ? NodeW'(NumCells + node_idx) : NodeW'(e_first_cell);

  always_comb begin
    e_rec                = '0;
    e_rec.len            = e_len;
    e_rec.flags          = e_st.flags;
    e_rec.flags.oversize = e_st.flags.oversize || e_trunc;
    e_rec.flags.dma_err  = 1'b0;
    e_rec.flags.em_hit   = e_cls.em_hit;
    e_rec.l3_type        = e_st.l3_type;
    e_rec.l4_type        = e_st.l4_type;
    e_rec.vlan_tci       = e_st.vlan_tci;
    e_rec.rss_hash       = e_cls.rss_hash;
    e_rec.hash_type      = e_cls.hash_type;
    e_rec.func           = e_cls.func;
    e_rec.bucket         = e_frame_bucket;
    e_rec.qid            = e_cls.qid;
    e_rec.ncells         = e_ncells;
  end

  // ------------------------------------------------------------------ operation issue
  logic             deq_can;
  logic             enq_can;
  logic             fdeq_can;
  logic             s2_walk;  // the operation in s2 pushes a walk request
  logic             s2_qev;  // the operation in s2 pushes a queue event
  logic             e_walk;  // the engine drops a unicast frame: its chain is walked

  // flush engine state
  logic             fl_active;
  logic [QIdxW-1:0] fl_q;
  logic             fl_pick_found;
  logic [QIdxW-1:0] fl_pick;
  logic             fl_busy;
  logic             fl_done;

  assign fl_busy = busy_q(op_s1, op_s2, fl_q);
  assign deq_can = deq_valid && qev_room && !busy_q(op_s1, op_s2, deq.qid[QIdxW-1:0]);
  assign e_walk  = e_discard && !e_rep;
  // A dequeue of rxdma waiting for its queue holds that queue's enqueues back, so that
  // enqueues in every cycle cannot keep it out.
  logic deq_wait_e;
  assign deq_wait_e = deq_valid && (deq.qid[QIdxW-1:0] == e_q);
  assign e_go = !deq_can && e_valid &&
                (e_discard ? (!e_walk || (walk_in_ready && !s2_walk)) :
                             (qev_room && !deq_wait_e && !busy_deq_q(
    op_s1, op_s2, e_q
  )));
  assign enq_can = e_go && !e_discard;
  assign fdeq_can = !deq_can && !enq_can && fl_active && nonempty[fl_q] && !fl_busy &&
                    qev_room && (walk_count <= ($clog2(
    WalkDepth + 1
  ))'(WalkDepth - 3));
  assign deq_ready = deq_can;

  // A replicated frame's later destinations use the slot taken with its first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_slot_q <= '0;
    end else if (e_go && e_rep) begin
      e_slot_q <= e_slot;
    end
  end

  always_comb begin
    op_s0 = '0;
    if (deq_can) begin
      op_s0.op = OP_DEQ;
      op_s0.q  = deq.qid[QIdxW-1:0];
    end else if (enq_can) begin
      op_s0.op       = OP_ENQ;
      op_s0.q        = e_q;
      op_s0.node     = e_node;
      op_s0.cell_idx = e_first_cell;
      op_s0.len      = e_len;
    end else if (fdeq_can) begin
      op_s0.op = OP_FDEQ;
      op_s0.q  = fl_q;
    end
  end

  // ------------------------------------------------------------------ replica nodes
  logic               node_pop;
  logic               node_push;
  logic [RepIdxW-1:0] node_push_idx;

  assign node_pop = enq_can && e_rep;

  ebt_rxbuf_nodes #(
    .NumRep(NumRep)
  ) u_nodes (
    .clk       (clk),
    .rst_n     (rst_n),
    .node_avail(node_avail),
    .node_idx  (node_idx),
    .node_pop  (node_pop),
    .node_push (node_push),
    .push_idx  (node_push_idx)
  );

  // ------------------------------------------------------------------ RAMs
  ht_t   ht_rdata;
  ht_t   ht_wdata;
  logic  ht_we;
  link_t link_rdata;
  rec_t  rec_rdata;
  rep_t  rep_rdata;
  logic  s1_deq;
  logic  rec_we;

  ebt_ram_1r1w #(
    .Width($bits(ht_t)),
    .Depth(NumQ)
  ) u_ht (
    .clk    (clk),
    .wr_en  (ht_we),
    .wr_addr(op_s2.q),
    .wr_data(ht_wdata),
    .rd_en  (op_s0.op != OP_NONE),
    .rd_addr(op_s0.q),
    .rd_data(ht_rdata)
  );

  assign s1_deq = ((op_s1.op == OP_DEQ) || (op_s1.op == OP_FDEQ)) && ne_s1;

  // Forwarding to an enqueue in s1: an enqueue of the same queue in s2 is about to write
  // head and tail (its new values are ht_wdata), or one wrote them in the previous cycle,
  // after this enqueue read the RAM in s0 (registered as ht_last). Either left the queue
  // non-empty. Dequeues are never forwarded: the interlock keeps them apart from every
  // operation of their queue, so they read head and tail from the RAM.
  logic             fwd_s2;
  logic             fwd_last;
  logic             ht_last_valid;  // the previous cycle wrote head and tail for an enqueue
  logic [QIdxW-1:0] ht_last_q;
  ht_t              ht_last;
  ht_t              ht_s1;  // head and tail for the operation in s1
  logic             ne_s1_f;  // its queue's non-empty bit

  assign fwd_s2   = (op_s1.op == OP_ENQ) && (op_s2.op == OP_ENQ) && (op_s2.q == op_s1.q);
  assign fwd_last = (op_s1.op == OP_ENQ) && ht_last_valid && (ht_last_q == op_s1.q);

  always_comb begin
    ht_s1   = ht_rdata;
    ne_s1_f = ne_s1;
    if (fwd_s2) begin
      ht_s1   = ht_wdata;
      ne_s1_f = 1'b1;
    end else if (fwd_last) begin
      ht_s1   = ht_last;
      ne_s1_f = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_last_valid <= 1'b0;
    end else begin
      ht_last_valid <= (op_s2.op == OP_ENQ);
    end
  end

  always_ff @(posedge clk) begin
    if (op_s2.op == OP_ENQ) begin
      ht_last_q <= op_s2.q;
      ht_last   <= ht_wdata;
    end
  end

  ebt_ram_1r1w #(
    .Width($bits(link_t)),
    .Depth(NumCells + NumRep)
  ) u_link (
    .clk    (clk),
    .wr_en  ((op_s1.op == OP_ENQ) && ne_s1_f),
    .wr_addr(ht_s1.tail),
    .wr_data({op_s1.node, op_s1.cell_idx, op_s1.len}),
    .rd_en  (s1_deq),
    .rd_addr(ht_rdata.head),
    .rd_data(link_rdata)
  );

  // The frame record is written once: with a unicast frame, or a replicated frame's first
  // destination.
  assign rec_we = e_go && e_first && (e_rep || !e_discard);

  ebt_ram_1r1w #(
    .Width($bits(rec_t)),
    .Depth(NumCells)
  ) u_rec (
    .clk    (clk),
    .wr_en  (rec_we),
    .wr_addr(e_first_cell),
    .wr_data(e_rec),
    .rd_en  (s1_deq),
    .rd_addr(ht_rdata.head_cell),
    .rd_data(rec_rdata)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // node offsets: the high bits are zero for replicas
  logic [NodeW-1:0] rep_rd_node;
  /* verilator lint_on UNUSEDSIGNAL */
  rep_t             rep_wdata;
  assign rep_wdata   = '{func: FUNC_W'(e_func), bucket: e_bucket, qid: QID_W'(e_q), slot: e_slot};
  assign rep_rd_node = ht_rdata.head - NodeW'(NumCells);

  ebt_ram_1r1w #(
    .Width($bits(rep_t)),
    .Depth(NumRep)
  ) u_rep (
    .clk    (clk),
    .wr_en  (node_pop),
    .wr_addr(node_idx),
    .wr_data(rep_wdata),
    .rd_en  (s1_deq),
    .rd_addr(rep_rd_node[RepIdxW-1:0]),
    .rd_data(rep_rdata)
  );

  // The operation registers are control state: the interlock compares their queues.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1 <= '0;
      op_s2 <= '0;
    end else begin
      op_s1 <= op_s0;
      op_s2 <= op_s1;
    end
  end

  always_ff @(posedge clk) begin
    ne_s1 <= nonempty[op_s0.q];
    ne_s2 <= ne_s1_f;
    ht_s2 <= ht_s1;
  end

  // ------------------------------------------------------------------ stage 2
  logic                s2_deq;
  logic                s2_last;
  logic                s2_rep;  // the head reference is a replica node
  logic [  FUNC_W-1:0] s2_func;
  logic                s2_bucket;
  logic [   QID_W-1:0] s2_qid;
  logic [SlotIdxW-1:0] s2_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // node offsets: the high bits are zero for replicas
  logic [   NodeW-1:0] s2_node_off;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s2_deq      = ((op_s2.op == OP_DEQ) || (op_s2.op == OP_FDEQ)) && ne_s2;
  assign s2_last     = (ht_s2.head == ht_s2.tail);
  assign s2_rep      = (ht_s2.head >= NodeW'(NumCells));
  assign s2_func     = s2_rep ? rep_rdata.func : rec_rdata.func;
  assign s2_bucket   = s2_rep ? rep_rdata.bucket : rec_rdata.bucket;
  assign s2_qid      = s2_rep ? rep_rdata.qid : rec_rdata.qid;
  assign s2_slot     = rep_rdata.slot;
  assign s2_node_off = ht_s2.head - NodeW'(NumCells);

  always_comb begin
    ht_we    = 1'b0;
    ht_wdata = ht_s2;
    if (op_s2.op == OP_ENQ) begin
      ht_we = 1'b1;
      ht_wdata = ne_s2 ?
      '{head: ht_s2.head, head_cell: ht_s2.head_cell, tail: op_s2.node}
      :
      '{head: op_s2.node, head_cell: op_s2.cell_idx, tail: op_s2.node};
    end else if (s2_deq && !s2_last) begin
      ht_we    = 1'b1;
      ht_wdata = '{head: link_rdata.next, head_cell: link_rdata.next_cell, tail: ht_s2.tail};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty <= '0;
    end else begin
      if ((op_s2.op == OP_ENQ) && !ne_s2) begin
        nonempty[op_s2.q] <= 1'b1;
      end else if (s2_deq && s2_last) begin
        nonempty[op_s2.q] <= 1'b0;
      end
    end
  end

  // a dequeued replica node returns to the node list
  assign node_push     = s2_deq && s2_rep;
  assign node_push_idx = s2_node_off[RepIdxW-1:0];

  // head events: a reference enqueued on an empty queue, or the next one after a dequeue
  logic s2_head_enq;
  logic s2_head_deq;
  assign s2_head_enq = (op_s2.op == OP_ENQ) && !ne_s2;
  assign s2_head_deq = (op_s2.op == OP_DEQ) && ne_s2 && !s2_last;
  assign s2_qev      = s2_head_enq || s2_head_deq;

  // frame out (rxdma) and read request
  assign frm_valid   = (op_s2.op == OP_DEQ);
  always_comb begin
    frm           = '0;
    frm.empty     = !ne_s2;
    frm.len       = rec_rdata.len;
    frm.flags     = rec_rdata.flags;
    frm.l3_type   = rec_rdata.l3_type;
    frm.l4_type   = rec_rdata.l4_type;
    frm.vlan_tci  = rec_rdata.vlan_tci;
    frm.rss_hash  = rec_rdata.rss_hash;
    frm.hash_type = rec_rdata.hash_type;
  end
  assign rd_valid  = (op_s2.op == OP_DEQ) && ne_s2;
  assign rd_cell   = ht_s2.head_cell;
  assign rd_ncells = rec_rdata.ncells;
  assign rd_len    = rec_rdata.len;
  assign rd_shared = s2_rep;

  // ------------------------------------------------------------------ consumed frames
  // Space of a reference handed to rxdma is released when its last row has left.
  typedef struct packed {
    logic [FUNC_W-1:0]   func;
    logic                bucket;
    logic [NcW-1:0]      ncells;
    logic                shared;
    logic [SlotIdxW-1:0] slot;
  } cons_t;
  cons_t cons_head;
  logic cons_valid;
  logic cons_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // not used: rxdma's credits bound the count
  logic [$clog2(FrmCredits+1)-1:0] cons_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ebt_fifo #(
    .Width   ($bits(cons_t)),
    .Depth   (FrmCredits),
    .RamBased(1'b0)
  ) u_cons (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (rd_valid),
    .in_ready  (cons_in_ready),
    .in_data   ({s2_func, s2_bucket, rec_rdata.ncells, s2_rep, s2_slot}),
    .out_valid (cons_valid),
    .out_ready (frame_done),
    .out_data  (cons_head),
    .fifo_count(cons_count)
  );

  assign rel_b_valid  = frame_done && cons_valid;
  assign rel_b_func   = cons_head.func;
  assign rel_b_bucket = cons_head.bucket;
  assign rel_b_cells  = cons_head.ncells;

  // ------------------------------------------------------------------ shared slots
  logic             shr_walk_valid;
  logic             shr_walk_ready;
  logic [CellW-1:0] shr_walk_cell;
  logic [  NcW-1:0] shr_walk_ncells;

  ebt_rxbuf_shr #(
    .Cfg(Cfg)
  ) u_shr (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_valid (e_go && e_rep && e_first),
    .alloc_refs  (e_refs),
    .alloc_cell  (e_first_cell),
    .alloc_ncells(e_ncells),
    .alloc_slot  (shr_alloc_slot),
    .dec_a_valid (e_go && e_rep && e_discard),
    .dec_a_slot  (e_slot),
    .dec_b_valid (rel_b_valid && cons_head.shared),
    .dec_b_slot  (cons_head.slot),
    .dec_c_valid (rel_c_valid && s2_rep),
    .dec_c_slot  (s2_slot),
    .walk_valid  (shr_walk_valid),
    .walk_ready  (shr_walk_ready),
    .walk_cell   (shr_walk_cell),
    .walk_ncells (shr_walk_ncells),
    .slot_freed  (slot_freed)
  );

  // ------------------------------------------------------------------ flush
  assign rel_c_valid  = (op_s2.op == OP_FDEQ) && ne_s2;
  assign rel_c_func   = s2_func;
  assign rel_c_bucket = s2_bucket;
  assign rel_c_cells  = rec_rdata.ncells;
  assign s2_walk      = rel_c_valid && !s2_rep;

  ebt_prio_enc #(
    .N(NumQ)
  ) u_fl_pick (
    .req  (flush_pend),
    .found(fl_pick_found),
    .idx  (fl_pick)
  );

  // The flushed event goes out once the list is empty and no operation of the queue is
  // left in the pipeline; it follows every head event of the queue in the event FIFO.
  assign fl_done = fl_active && !nonempty[fl_q] && !fl_busy && !s2_qev && qev_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_active  <= 1'b0;
      fl_q       <= '0;
      flush_pend <= '0;
      qen        <= '0;
    end else begin
      if (!fl_active && fl_pick_found) begin
        fl_active           <= 1'b1;
        fl_q                <= fl_pick;
        flush_pend[fl_pick] <= 1'b0;
      end else if (fl_done) begin
        fl_active <= 1'b0;
      end
      if (cfg_rx) begin
        if (qcfg.op == QOP_ENABLE) begin
          qen[cfg_q] <= 1'b1;
        end else begin
          qen[cfg_q]        <= 1'b0;
          flush_pend[cfg_q] <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------ queue event FIFO
  always_comb begin
    qev_in_valid = 1'b0;
    qev_in       = '0;
    if (s2_head_enq) begin
      qev_in_valid = 1'b1;
      qev_in.qid   = QID_W'(op_s2.q);
      qev_in.len   = op_s2.len;
    end else if (s2_head_deq) begin
      qev_in_valid = 1'b1;
      qev_in.qid   = QID_W'(op_s2.q);
      qev_in.len   = link_rdata.next_len;
    end else if (fl_done) begin
      qev_in_valid   = 1'b1;
      qev_in.flushed = 1'b1;
      qev_in.qid     = QID_W'(fl_q);
    end
  end

  ebt_fifo #(
    .Width   ($bits(ebt_rxbuf_qev_t)),
    .Depth   (QevDepth),
    .RamBased(1'b0)
  ) u_qev (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (qev_in_valid),
    .in_ready  (qev_in_ready),
    .in_data   (qev_in),
    .out_valid (qev_valid),
    .out_ready (qev_ready),
    .out_data  (qev),
    .fifo_count(qev_count)
  );

  // ------------------------------------------------------------------ walk requests
  ebt_rxbuf_walkq #(
    .Cfg  (Cfg),
    .Depth(WalkDepth)
  ) u_walkq (
    .clk        (clk),
    .rst_n      (rst_n),
    .a_valid    (s2_walk),
    .a_cell     (ht_s2.head_cell),
    .a_ncells   (rec_rdata.ncells),
    .b_valid    (e_go && e_walk),
    .b_cell     (e_first_cell),
    .b_ncells   (e_ncells),
    .c_valid    (shr_walk_valid),
    .c_ready    (shr_walk_ready),
    .c_cell     (shr_walk_cell),
    .c_ncells   (shr_walk_ncells),
    .in_ready   (walk_in_ready),
    .count      (walk_count),
    .walk_valid (walk_valid),
    .walk_ready (walk_ready),
    .walk_cell  (walk_cell),
    .walk_ncells(walk_ncells)
  );

  // ------------------------------------------------------------------ releases, drops
  // Enqueue issue: a replica gives back its whole reservation when dropped, the part beyond
  // the frame's cells when enqueued; a unicast frame was trimmed to its cells in stage A and
  // gives back those cells when dropped.
  assign rel_a_valid = e_go && (e_discard || (e_rep && (e_ncells != NcW'(MaxCells))));
  assign rel_a_func = FUNC_W'(e_func);
  assign rel_a_bucket = e_bucket;
  assign rel_a_cells  = !e_rep ? e_ncells :
                        (e_discard ? NcW'(MaxCells) : (NcW'(MaxCells) - e_ncells));

  always_comb begin
    drop_valid[0] = e_go && e_discard;
    drop[0].func = FUNC_W'(e_func);
    drop[0].qid = QID_W'(e_q);
    drop[0].cause = e_discard_q ? RXB_DROP_QUEUE_OFF :
(e_discard_err ? RXB_DROP_ERROR : RXB_DROP_REPLICA);
    drop[0].len = e_len;
    drop_valid[1] = rel_c_valid;
    drop[1].func = s2_func;
    drop[1].qid = s2_qid;
    drop[1].cause = RXB_DROP_QUEUE_OFF;
    drop[1].len = rec_rdata.len;
  end

  // Always high: rxdma holds at most FrmCredits frames.
  logic unused_ready;
  assign unused_ready = cons_in_ready;

endmodule
