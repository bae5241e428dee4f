// ebt_rxbuf_shr: shared-frame slots of the receive buffer (replicated frames).
// Function: a replicated frame is stored once and holds a slot with its first cell, its
//           cell count and a reference count set to its admitted destinations when its first
//           destination is enqueued. Each replica dropped at enqueue, flushed, or released by
//           rxdma after its last row lowers the count; at zero the frame's chain is handed
//           to the walker and the slot returns to the admission unit.
// Latency:  count to zero to walk request 1 cycle.
// Handshakes: allocation and decrements have no ready (admission reserved the slot); the
//           walk request is valid/ready.
module ebt_rxbuf_shr
  import ebt_pkg::*;
  import ebt_rxbuf_pkg::*;
#(
  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned NumCells = Cfg.rxbuf_bytes / Cfg.rx_cell_bytes,
  localparam int unsigned CellW = $clog2(NumCells),
  localparam int unsigned MaxCells = (Cfg.max_frame_bytes + Cfg.rx_cell_bytes - 1) /
                                     Cfg.rx_cell_bytes,
  localparam int unsigned NcW = $clog2(MaxCells + 1),
  localparam int unsigned NumShared = rxb_num_shared(Cfg.num_func),
  localparam int unsigned SlotIdxW = $clog2(NumShared),
  localparam int unsigned RefW = 7
) (
  input  logic                clk,
  input  logic                rst_n,
  // allocation by the enqueue engine (first destination of a replicated frame)
  input  logic                alloc_valid,
  input  logic [    RefW-1:0] alloc_refs,
  input  logic [   CellW-1:0] alloc_cell,
  input  logic [     NcW-1:0] alloc_ncells,
  output logic [SlotIdxW-1:0] alloc_slot,
  // reference drops: a = enqueue engine, b = consumed, c = flush
  input  logic                dec_a_valid,
  input  logic [SlotIdxW-1:0] dec_a_slot,
  input  logic                dec_b_valid,
  input  logic [SlotIdxW-1:0] dec_b_slot,
  input  logic                dec_c_valid,
  input  logic [SlotIdxW-1:0] dec_c_slot,
  // chain to free and slot returned
  output logic                walk_valid,
  input  logic                walk_ready,
  output logic [   CellW-1:0] walk_cell,
  output logic [     NcW-1:0] walk_ncells,
  output logic                slot_freed
);

  logic [NumShared-1:0] busy;
  logic [NumShared-1:0] zero;  // count reached zero, chain not yet handed on
  logic [     RefW-1:0] refs                                                 [NumShared];
  logic [    CellW-1:0] slot_cell                                            [NumShared];
  logic [      NcW-1:0] slot_nc                                              [NumShared];
  logic                 free_found;
  logic                 zero_found;
  logic [ SlotIdxW-1:0] zero_idx;

  // The admission unit counts free slots, so a free one exists at every allocation.
  ebt_prio_enc #(
    .N(NumShared)
  ) u_free (
    .req  (~busy),
    .found(free_found),
    .idx  (alloc_slot)
  );

  ebt_prio_enc #(
    .N(NumShared)
  ) u_zero (
    .req  (zero),
    .found(zero_found),
    .idx  (zero_idx)
  );

  assign walk_valid  = zero_found;
  assign walk_cell   = slot_cell[zero_idx];
  assign walk_ncells = slot_nc[zero_idx];
  assign slot_freed  = walk_valid && walk_ready;

  for (genvar s = 0; s < NumShared; s++) begin : g_slot
    logic [     1:0] decs;
    logic            is_alloc;
    logic [RefW-1:0] base;
    logic [RefW-1:0] next;
    assign decs = 2'(dec_a_valid && (dec_a_slot == SlotIdxW'(s))) +
                  2'(dec_b_valid && (dec_b_slot == SlotIdxW'(s))) +
                  2'(dec_c_valid && (dec_c_slot == SlotIdxW'(s)));
    assign is_alloc = alloc_valid && (alloc_slot == SlotIdxW'(s));
    assign base = is_alloc ? alloc_refs : refs[s];
    assign next = base - RefW'(decs);
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy[s] <= 1'b0;
        zero[s] <= 1'b0;
        refs[s] <= '0;
      end else begin
        if (slot_freed && (zero_idx == SlotIdxW'(s))) begin
          busy[s] <= 1'b0;
          zero[s] <= 1'b0;
        end else if (is_alloc || (busy[s] && (decs != '0))) begin
          busy[s] <= 1'b1;
          refs[s] <= next;
          zero[s] <= (next == '0);
        end
      end
    end
    always_ff @(posedge clk) begin
      if (is_alloc) begin
        slot_cell[s] <= alloc_cell;
        slot_nc[s]   <= alloc_ncells;
      end
    end
  end

  logic unused_free_found;
  assign unused_free_found = free_found;

endmodule
