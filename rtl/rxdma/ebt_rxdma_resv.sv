// ebt_rxdma_resv: receive DMA writer's reservation of retirement-ring entries and write slots.
// Function: counts the write slots loaded and not answered and those reserved by issued
//           frames, and the ring entries reserved by issued frames (the entries allocated
//           and not retired come from the ring pointers). A frame is issued only with its
//           piece bound of ring entries free and, when it may be written, its piece bound of
//           write slots free, or, with at least one slot free, as the one partial frame that
//           takes every free slot, or with none free when its own function has a write
//           outstanding (whose response frees one for it); no frame is issued while the
//           partial frame has AWs to load. Loads from a reservation, loads of the partial
//           frame from a free slot, ring allocations, responses and the returns at a frame's
//           end update the counts; the writes outstanding are also counted per function.
// Latency:  issue decision combinational from registered counts; counts updated next cycle.
// Handshakes: none (events are single-cycle pulses qualified by the writer).
module ebt_rxdma_resv #(
  parameter  int unsigned Outst    = 4,
  parameter  int unsigned RetDepth = 16,
  parameter  int unsigned NumFunc  = 4,
  // AXI tags of the writes
  parameter  int unsigned NumTags  = 16,
  localparam int unsigned FIdxW    = (NumFunc <= 2) ? 1 : $clog2(NumFunc),
  localparam int unsigned TagW     = $clog2(NumTags),
  localparam int unsigned OutstW   = $clog2(Outst + 1),
  localparam int unsigned RingW    = $clog2(RetDepth + 1),
  localparam int unsigned PcsW     = 4,
  // compare width: a piece bound (up to 12) may exceed Outst (Compact: 4)
  localparam int unsigned CmpW     = (OutstW > PcsW) ? OutstW : PcsW
) (
  input  logic              clk,
  input  logic              rst_n,
  // head selection: its piece bound and whether it may be written
  input  logic [  PcsW-1:0] head_pieces,
  input  logic              head_wr,
  input  logic [ FIdxW-1:0] head_func,
  output logic              take_ok,      // room for the head selection's reservation
  output logic [  PcsW-1:0] take_slots,   // write slots it would reserve
  output logic              take_part,    // it would be the partial frame
  input  logic              take,         // the head selection is issued
  // ring entries allocated and not retired (ebt_rxdma_wr's pointers)
  input  logic [ RingW-1:0] ring_used,
  // AW generator events
  input  logic              slot_use,     // an AW loaded from a reserved slot
  input  logic              slot_load,    // an AW of the partial frame loaded from a free slot
  input  logic [ FIdxW-1:0] load_func,    // the loading frame's function
  input  logic [  TagW-1:0] load_tag,     // the loaded AW's tag
  output logic              slot_free,    // a free slot for slot_load (a response may free it)
  input  logic              b_valid,      // a write response frees a slot
  input  logic [  TagW-1:0] b_tag,
  input  logic              ring_use,     // a ring entry allocated from a reservation
  input  logic              rel_valid,    // a frame's end: its reservation's rest returns
  /* verilator lint_off UNUSEDSIGNAL */  // a reservation never exceeds Outst slots
  input  logic [  PcsW-1:0] rel_slots,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [  PcsW-1:0] rel_ring,
  input  logic              rel_part,     // the frame ending is the partial frame
  // counts (checker)
  output logic [OutstW-1:0] wr_outst,     // AXI writes loaded into the AW register, no response
  output logic [OutstW-1:0] wr_pend,      // write slots reserved by issued frames
  output logic [ RingW-1:0] ring_pend,    // ring entries reserved by issued frames
  output logic              part_busy,    // the partial frame has AWs to load
  output logic              head_own      // the head selection's function has a write out
);

  if (Outst < 1 || RetDepth < 12 || RetDepth < Outst || NumTags < Outst) begin : g_bad_resv
    $error("ebt_rxdma_resv: the ring must hold the largest piece bound (12) and every slot");
  end

  logic [OutstW-1:0] wr_free;
  logic [OutstW-1:0] fn_outst[NumFunc];  // writes loaded and not answered, per function
  logic [ FIdxW-1:0] tag_func[NumTags];  // function of each tag's write

  assign head_own = (fn_outst[head_func] != '0);
  logic [RingW-1:0] ring_free;
  logic             ring_ok;
  logic             slot_ok;

  // The counts never exceed their limits (the checker asserts it), so the differences are
  // never negative.
  assign wr_free   = OutstW'(Outst) - wr_outst - wr_pend;
  assign ring_free = RingW'(RetDepth) - ring_used - ring_pend;
  assign ring_ok   = (ring_free >= RingW'(head_pieces));

  always_comb begin
    slot_ok    = 1'b1;
    take_slots = '0;
    take_part  = 1'b0;
    if (head_wr) begin
      if (CmpW'(wr_free) >= CmpW'(head_pieces)) begin
        take_slots = head_pieces;
      end else if ((wr_free != '0) || head_own) begin
        take_slots = PcsW'(wr_free);
        take_part  = 1'b1;
      end else begin
        slot_ok = 1'b0;
      end
    end
  end

  assign take_ok   = ring_ok && slot_ok && !part_busy;

  // The partial frame's load past its reservation: a slot neither loaded nor reserved, or
  // the one a response frees in this cycle (b_valid is a register output of the AXI unit).
  assign slot_free = (wr_free != '0) || b_valid;

  logic [OutstW-1:0] pend_add;
  logic [OutstW-1:0] pend_sub;
  logic [ RingW-1:0] ring_add;
  logic [ RingW-1:0] ring_sub;

  assign pend_add = take ? OutstW'(take_slots) : '0;
  assign pend_sub = OutstW'(slot_use) + (rel_valid ? OutstW'(rel_slots) : '0);
  assign ring_add = take ? RingW'(head_pieces) : '0;
  assign ring_sub = RingW'(ring_use) + (rel_valid ? RingW'(rel_ring) : '0);

  // A write's function, kept by tag from its load to its response.
  always_ff @(posedge clk) begin
    if (slot_use || slot_load) begin
      tag_func[load_tag] <= load_func;
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_fn_outst
    logic fn_load;
    logic fn_resp;
    assign fn_load = (slot_use || slot_load) && (load_func == FIdxW'(f));
    assign fn_resp = b_valid && (tag_func[b_tag] == FIdxW'(f));
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_outst[f] <= '0;
      end else if (fn_load != fn_resp) begin
        fn_outst[f] <= fn_load ? fn_outst[f] + 1'b1 : fn_outst[f] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outst  <= '0;
      wr_pend   <= '0;
      ring_pend <= '0;
      part_busy <= 1'b0;
    end else begin
      wr_outst  <= wr_outst + OutstW'(slot_use) + OutstW'(slot_load) - OutstW'(b_valid);
      wr_pend   <= wr_pend + pend_add - pend_sub;
      ring_pend <= ring_pend + ring_add - ring_sub;
      if (take && take_part) begin
        part_busy <= 1'b1;
      end else if (rel_valid && rel_part) begin
        part_busy <= 1'b0;
      end
    end
  end

endmodule
