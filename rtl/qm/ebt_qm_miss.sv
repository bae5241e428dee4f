// ebt_qm_miss: miss queue, context SRAM and miss handler of the qm context cache.
// Function: operations that missed (or that hit while an older operation of the same queue
//           waits here) queue in order. One miss is handled at a time while hits keep
//           flowing: the head is replayed; if it still misses, a victim is chosen (a free
//           way first, else not-recently-used with a clock hand), evicted by a COP_EVICT
//           pipeline operation (written back to the SRAM when dirty), the queue's context
//           is read from the SRAM, and a COP_FILL operation installs it and applies the head.
//           After reset the SRAM is cleared (every queue disabled) before any operation.
// Latency:  a miss costs about ten cycles (replay 4, evict and read 4, fill 3).
// Handshakes: miss_op_valid has priority at c0 and is always taken.
module ebt_qm_miss
  import ebt_pkg::*;
  import ebt_qm_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           MissCntW = $clog2(QM_MISS_DEPTH + 1)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // results of c2
  input  logic                       c2_to_miss,
  input  ebt_qm_op_t                 c2_op,
  input  logic                       c2_replay_done,
  input  logic                       c2_replay_miss,
  input  logic                       c2_evict,
  input  logic                       c2_evict_dirty,
  input  ebt_qm_ctx_t                c2_evict_data,
  input  logic                       c2_apply,
  input  logic        [QM_WAY_W-1:0] c2_way,
  // cache state
  input  logic        [QM_KEY_W-1:0] tag_key       [QM_WAYS],
  input  logic        [ QM_WAYS-1:0] tag_valid,
  input  logic        [ QM_WAYS-1:0] line_ref,
  output logic                       ref_clear,
  // miss queue
  output logic        [MissCntW-1:0] mq_count,
  output logic                       mq_has_key,
  // operations to c0
  output logic                       miss_op_valid,
  output ebt_qm_op_t                 miss_op,
  output ebt_qm_ctx_t                fill_data,
  output logic                       init_busy
);

  localparam int unsigned QW = ebt_cfg_pkg::idx_w(Cfg.num_txq);
  localparam int unsigned SramD = 2 * Cfg.num_txq;
  localparam int unsigned SramAw = ebt_cfg_pkg::idx_w(SramD);
  localparam int unsigned MqPtrW = $clog2(QM_MISS_DEPTH);

  if (Cfg.num_txq != Cfg.num_rxq) begin : g_bad_queues
    $error("ebt_qm_miss: TX and RX queue counts must be equal");
  end
  if ((Cfg.num_txq & (Cfg.num_txq - 1)) != 0) begin : g_bad_pow2
    $error("ebt_qm_miss: queue count must be a power of two");
  end

  // The lines of way c2_way are observed through c2_apply only by the cache itself.
  logic unused_c2;
  assign unused_c2 = c2_apply ^ (^c2_way);

  function automatic logic [SramAw-1:0] sram_addr(logic [QM_KEY_W-1:0] key);
    return {key[QM_KEY_W-1], key[QW-1:0]};
  endfunction

  // -------------------------------------------------------------- miss queue (flops)
  ebt_qm_op_t              mq_mem    [QM_MISS_DEPTH];
  logic       [MqPtrW-1:0] mq_wr_ptr;
  logic       [MqPtrW-1:0] mq_rd_ptr;
  logic                    mq_pop;
  ebt_qm_op_t              mq_head;

  assign mq_head = mq_mem[mq_rd_ptr];

  always_comb begin
    mq_has_key = 1'b0;
    for (int i = 0; i < QM_MISS_DEPTH; i++) begin
      if ((MqPtrW'(MqPtrW'(i) - mq_rd_ptr) < MqPtrW'(mq_count) || (mq_count
           == MissCntW'(QM_MISS_DEPTH))) && (mq_mem[i].key == c2_op.key)) begin
        mq_has_key = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mq_wr_ptr <= '0;
      mq_rd_ptr <= '0;
      mq_count  <= '0;
    end else begin
      if (c2_to_miss) begin
        mq_wr_ptr <= mq_wr_ptr + 1'b1;
      end
      if (mq_pop) begin
        mq_rd_ptr <= mq_rd_ptr + 1'b1;
      end
      mq_count <= mq_count + MissCntW'(c2_to_miss) - MissCntW'(mq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (c2_to_miss) begin
      mq_mem[mq_wr_ptr] <= c2_op;
    end
  end

  // -------------------------------------------------------------- victim selection
  logic [ QM_WAYS-1:0] way_free;
  logic                free_found;
  logic [QM_WAY_W-1:0] free_way;
  logic [ QM_WAYS-1:0] nru_cand;
  logic [ QM_WAYS-1:0] nru_above;
  logic                above_found;
  logic [QM_WAY_W-1:0] above_way;
  logic                any_found;
  logic [QM_WAY_W-1:0] any_way;
  logic [QM_WAY_W-1:0] clock_hand;
  logic [QM_WAY_W-1:0] victim_way;

  assign way_free = ~tag_valid;
  assign nru_cand = ~line_ref;

  always_comb begin
    for (int w = 0; w < QM_WAYS; w++) begin
      nru_above[w] = nru_cand[w] && (w >= int'(clock_hand));
    end
  end

  ebt_prio_enc #(
    .N(QM_WAYS)
  ) u_free_enc (
    .req  (way_free),
    .found(free_found),
    .idx  (free_way)
  );

  ebt_prio_enc #(
    .N(QM_WAYS)
  ) u_above_enc (
    .req  (nru_above),
    .found(above_found),
    .idx  (above_way)
  );

  ebt_prio_enc #(
    .N(QM_WAYS)
  ) u_any_enc (
    .req  (nru_cand),
    .found(any_found),
    .idx  (any_way)
  );

  assign victim_way = free_found ? free_way
                    : above_found ? above_way
                    : any_found ? any_way : clock_hand;

  // -------------------------------------------------------------- handler state machine
  typedef enum logic [2:0] {
    M_INIT   = 3'd0,  // clearing the SRAM after reset
    M_IDLE   = 3'd1,  // replay the miss queue head when there is one
    M_REPLAY = 3'd2,  // wait for the replay's result at c2
    M_VICTIM = 3'd3,  // choose and evict a victim, read the SRAM
    M_RDATA  = 3'd4,  // capture the SRAM word
    M_WB     = 3'd5,  // write the victim back when its eviction reaches c2
    M_FILL   = 3'd6   // install the line with the head operation
  } ebt_qm_miss_state_e;

  ebt_qm_miss_state_e                m_state;
  ebt_qm_miss_state_e                m_state_next;
  logic               [  SramAw-1:0] init_addr;
  logic               [QM_WAY_W-1:0] vic_way;
  logic                              vic_valid;
  logic               [QM_KEY_W-1:0] vic_key;
  logic                              sram_en;
  logic                              sram_we;
  logic               [  SramAw-1:0] sram_addr_mux;
  ebt_qm_ctx_t                       sram_wdata;
  ebt_qm_ctx_t                       sram_rdata;

  assign init_busy = (m_state == M_INIT);

  always_comb begin
    m_state_next = m_state;
    case (m_state)
      M_INIT:   m_state_next = (init_addr == SramAw'(SramD - 1)) ? M_IDLE : M_INIT;
      M_IDLE:   m_state_next = (mq_count != '0) ? M_REPLAY : M_IDLE;
      M_REPLAY: m_state_next = c2_replay_done ? M_IDLE : c2_replay_miss ? M_VICTIM : M_REPLAY;
      M_VICTIM: m_state_next = M_RDATA;
      M_RDATA:  m_state_next = vic_valid ? M_WB : M_FILL;
      M_WB:     m_state_next = c2_evict ? M_FILL : M_WB;
      M_FILL:   m_state_next = M_IDLE;
      default:  m_state_next = M_IDLE;
    endcase
  end

  assign mq_pop    = c2_replay_done || (m_state == M_FILL);
  assign ref_clear = (m_state == M_VICTIM) && !free_found && !any_found;

  always_comb begin
    miss_op_valid = 1'b0;
    miss_op       = mq_head;
    case (m_state)
      M_IDLE: begin
        miss_op_valid  = (mq_count != '0);
        miss_op.replay = 1'b1;
      end
      M_VICTIM: begin
        miss_op_valid    = tag_valid[victim_way];
        miss_op.op       = COP_EVICT;
        miss_op.replay   = 1'b0;
        miss_op.may_push = 1'b0;
        miss_op.way      = victim_way;
        miss_op.key      = tag_key[victim_way];
      end
      M_FILL: begin
        miss_op_valid   = 1'b1;
        miss_op.op      = COP_FILL;
        miss_op.fill_op = mq_head.op;
        miss_op.replay  = 1'b0;
        miss_op.way     = vic_way;
      end
      default: begin
        miss_op_valid = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_state    <= M_INIT;
      init_addr  <= '0;
      clock_hand <= '0;
      vic_valid  <= 1'b0;
    end else begin
      m_state <= m_state_next;
      if (m_state == M_INIT) begin
        init_addr <= init_addr + 1'b1;
      end
      if (m_state == M_VICTIM) begin
        vic_valid <= tag_valid[victim_way];
        if (!free_found) begin
          clock_hand <= victim_way + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_state == M_VICTIM) begin
      vic_way <= victim_way;
      vic_key <= tag_key[victim_way];
    end
    if (m_state == M_RDATA) begin
      fill_data <= sram_rdata;
    end
  end

  // -------------------------------------------------------------- context SRAM
  always_comb begin
    sram_en       = 1'b0;
    sram_we       = 1'b0;
    sram_addr_mux = sram_addr(mq_head.key);
    sram_wdata    = c2_evict_data;
    case (m_state)
      M_INIT: begin
        sram_en       = 1'b1;
        sram_we       = 1'b1;
        sram_addr_mux = init_addr;
        sram_wdata    = '0;
      end
      M_VICTIM: begin
        sram_en = 1'b1;
      end
      M_WB: begin
        sram_en       = c2_evict && c2_evict_dirty;
        sram_we       = 1'b1;
        sram_addr_mux = sram_addr(vic_key);
      end
      default: begin
        sram_en = 1'b0;
      end
    endcase
  end

  ebt_ram_1rw #(
    .Width(QM_CTX_W),
    .Depth(SramD)
  ) u_ctx_sram (
    .clk      (clk),
    .ram_en   (sram_en),
    .ram_we   (sram_we),
    .ram_addr (sram_addr_mux),
    .ram_wdata(sram_wdata),
    .ram_rdata(sram_rdata)
  );

endmodule
