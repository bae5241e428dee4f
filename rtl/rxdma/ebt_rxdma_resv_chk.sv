// ebt_rxdma_resv_chk: assertions on the receive DMA writer's reservations, bound to every
//           ebt_rxdma instance.
// Function: keeps its own counts of write slots loaded and reserved and of ring entries
//           reserved from the issue, AW load, response, allocation and release events, and
//           asserts that they equal the writer's and stay within rx_wr_outst and RetDepth;
//           that a frame taken from rxbuf waits for no slot or ring entry (the partial frame
//           past its slots excepted) and takes no more pieces than its bound; one partial
//           frame at a time, with no free slot only when its function has a write
//           outstanding, and no issue while it loads; one dequeue and at most one
//           descriptor request per issued frame, none for a selection dropped as stale;
//           an AW's AXI tag is not busy (its own map of tags from load to response).
// Latency:  none (checker).
// Handshakes: observes only.
module ebt_rxdma_resv_chk #(
  parameter  int unsigned Outst    = 4,
  parameter  int unsigned RetDepth = 16,
  parameter  int unsigned NumTags  = 16,
  localparam int unsigned TagW     = $clog2(NumTags),
  localparam int unsigned OutstW   = $clog2(Outst + 1),
  localparam int unsigned RingW    = $clog2(RetDepth + 1)
) (
  input logic              clk,
  input logic              rst_n,
  // issue
  input logic              iss_take,
  input logic              sel_skip,
  input logic [       3:0] take_pieces,
  input logic [       3:0] take_slots,
  input logic              take_part,
  input logic              head_own,
  input logic              take_desc,    // the issued frame will ask for its descriptors
  input logic              deq_fire,
  input logic              desc_fire,
  // AW generator
  input logic              run,          // writing a frame's bursts
  input logic              disc,         // consuming a frame without writes
  input logic              buf_valid,
  input logic              cur_part,
  input logic [       3:0] cur_slots,
  input logic [       3:0] cur_ring,
  input logic              aw_load,
  input logic              tag_alloc,
  input logic              tag_room,
  input logic              wr_room,
  input logic              rel_valid,
  input logic [       3:0] rel_slots,
  input logic [       3:0] rel_ring,
  input logic              b_valid,
  input logic [  TagW-1:0] load_tag,     // AXI tag of the AW loaded
  input logic [  TagW-1:0] b_tag,        // AXI tag of the write response
  // counts
  input logic [ RingW-1:0] ring_used,
  input logic [OutstW-1:0] wr_outst,
  input logic [OutstW-1:0] wr_pend,
  input logic [ RingW-1:0] ring_pend,
  input logic              part_busy
);

  int ref_outst;
  int ref_pend;
  int ref_ring;
  int ref_deq;  // frames issued and not yet asked of rxbuf
  int ref_desc;  // frames issued and not yet given their descriptor request
  logic [NumTags-1:0] ref_busy;  // AXI tags loaded and not answered

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_busy <= '0;
    end else begin
      ref_busy <= (ref_busy & ~(b_valid ? (NumTags'(1) << b_tag) : '0)) |
                  (aw_load ? (NumTags'(1) << load_tag) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_outst <= 0;
      ref_pend  <= 0;
      ref_ring  <= 0;
      ref_deq   <= 0;
      ref_desc  <= 0;
    end else begin
      ref_outst <= ref_outst + int'(aw_load) - int'(b_valid);
      ref_pend  <= ref_pend + (iss_take ? int'(take_slots) : 0) -
                   int'(aw_load && (cur_slots != '0)) - (rel_valid ? int'(rel_slots) : 0);
      ref_ring  <= ref_ring + (iss_take ? int'(take_pieces) : 0) - int'(tag_alloc) -
                   (rel_valid ? int'(rel_ring) : 0);
      ref_deq <= ref_deq + int'(iss_take) - int'(deq_fire);
      ref_desc <= ref_desc + int'(take_desc) - int'(desc_fire);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // counts conserved and within their limits
  a_outst_ref :
  assert property (int'(wr_outst) == ref_outst);
  a_pend_ref :
  assert property (int'(wr_pend) == ref_pend);
  a_ring_ref :
  assert property (int'(ring_pend) == ref_ring);
  a_slots_max :
  assert property ((int'(wr_outst) + int'(wr_pend)) <= Outst);
  a_ring_max :
  assert property ((int'(ring_used) + int'(ring_pend)) <= RetDepth);

  // a frame taken from rxbuf waits for no write response: its next AW has a slot and a ring
  // entry, unless it is the partial frame past its reserved slots; it is consumed without
  // writes with a ring entry
  a_run_room :
  assert property (run && buf_valid && !(cur_part && (cur_slots == '0)) |-> wr_room && tag_room);
  a_disc_room :
  assert property (disc |-> tag_room);
  a_load_from_resv :
  assert property (aw_load |-> (cur_slots != '0) || (cur_part && part_busy));
  a_ring_from_resv :
  assert property (tag_alloc |-> (cur_ring != '0));
  a_take_pieces :
  assert property (iss_take |-> (take_pieces != '0) && (take_slots <= take_pieces));

  // one partial frame at a time, and nothing issued behind it until it has loaded its last AW
  a_no_take_part :
  assert property (iss_take |-> !part_busy);
  a_part_slots :
  assert property (iss_take && take_part |-> (take_slots < take_pieces) &&
                   ((take_slots != '0) || head_own));

  // every issued frame is asked of rxbuf once and gets at most one descriptor request; a
  // selection dropped as stale is not issued
  a_deq_once :
  assert property (ref_deq >= 0 && ref_deq <= 1);
  a_desc_once :
  assert property (ref_desc >= 0 && ref_desc <= 1);
  a_skip_no_take :
  assert property (sel_skip |-> !iss_take);

  // AXI tags unique among outstanding writes: a response answers a busy tag, and a load
  // takes a tag that is free or freed by the response of the same cycle
  a_b_tag_busy :
  assert property (b_valid |-> ref_busy[b_tag]);
  a_load_tag_free :
  assert property (aw_load |-> !ref_busy[load_tag] || (b_valid && (b_tag == load_tag)));

endmodule
