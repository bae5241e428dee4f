// ebt_cmpl_pkg: local types of the completion and interrupt engine.
// Function: per-queue completion-ring state, the operations of the state pipeline and of
//           the write-combining stage, a queued write burst, and constants (moderation
//           tick, flush timer, MSI register words).
// Latency:  none (package).
// Handshakes: none (package).
package ebt_cmpl_pkg;

  import ebt_pkg::*;

  localparam int unsigned CM_KEY_W = 1 + QID_W;  // {rx, absolute queue}
  localparam int unsigned CM_BASE_W = ADDR_W - 6;  // 64-byte line address
  localparam int unsigned CM_TICK_CYCLES = 256;  // moderation tick
  localparam int unsigned CM_WC_TICK = 128;  // flush timer step (cycles)
  localparam int unsigned CM_WC_AGE_MAX = 2;  // flush after 2 steps: 128..256
  localparam int unsigned CM_SEQ_W = 16;  // burst issue sequence
  localparam int unsigned CM_SKID_DEPTH = 8;  // state pipeline -> combining stage
  localparam int unsigned CM_MSIQ_DEPTH = 8;  // MSIs waiting for write responses
  localparam int unsigned CM_LINE_ENT = 4;  // completions per 64-byte line

  // Per-queue completion-ring and moderation state, one RAM word per TX and RX queue.
  typedef struct packed {
    logic                   enabled;
    logic [EPOCH_W-1:0]     epoch;      // epoch of the last QOP_ENABLE
    logic [FUNC_W-1:0]      func;
    logic [CM_BASE_W-1:0]   cq_base;    // completion ring base [63:6]
    logic [RING_LOG2_W-1:0] cq_log2;
    logic [VEC_W-1:0]       vector;
    logic [MOD_CNT_W-1:0]   mod_count;
    logic [MOD_TMR_W-1:0]   mod_timer;
    logic [RING_IDX_W-1:0]  prod;       // next completion index; phase = ~prod[cq_log2]
    logic                   armed;
    logic [MOD_CNT_W-1:0]   mcnt;       // completions since the last interrupt (saturating)
    logic                   trun;       // moderation timer running
  } ebt_cmpl_qst_t;

  localparam int unsigned CM_QST_W = $bits(ebt_cmpl_qst_t);

  // Moderation timer entry, one per queue, read by the rotating scan.
  typedef struct packed {
    logic                 run;
    logic [MOD_TMR_W-1:0] start;  // tick at which the timer started
    logic [MOD_TMR_W-1:0] limit;  // ticks until it fires
  } ebt_cmpl_tmr_t;

  // Operations of the state pipeline.
  typedef enum logic [2:0] {
    CMO_CMPL  = 3'd0,  // completion request
    CMO_CFG   = 3'd1,  // queue configuration push
    CMO_ARM   = 3'd2,  // completion-ring doorbell with arm
    CMO_TFIRE = 3'd3,  // moderation timer expired (from the scan)
    CMO_DRAIN = 3'd4   // drain request of qm
  } ebt_cmpl_op_e;

  typedef struct packed {
    ebt_cmpl_op_e          op;
    logic [CM_KEY_W-1:0]   key;
    logic [EPOCH_W-1:0]    epoch;  // CMPL
    logic [127:0]          entry;  // CMPL: entry without phase
    ebt_qop_e              qop;    // CFG
    logic [RING_IDX_W-1:0] cons;   // ARM: consumer index
  } ebt_cmpl_pop_t;

  // Operation of the write-combining stage.
  typedef struct packed {
    ebt_cmpl_op_e          op;         // CMPL, ARM/TFIRE (fire only), DRAIN
    logic [CM_KEY_W-1:0]   key;
    logic                  place;      // CMPL: write the entry
    logic                  fire;       // send the queue's interrupt after this point
    logic [CM_BASE_W-1:0]  line_addr;
    logic [1:0]            slot;
    logic [RING_IDX_W-1:0] idx;
    logic [127:0]          entry;      // with phase
    logic [FUNC_W-1:0]     func;
    logic [VEC_W-1:0]      vector;
  } ebt_cmpl_wop_t;

  // A request of an interrupt.
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [VEC_W-1:0]  vector;
  } ebt_cmpl_irq_t;

  // An interrupt waiting for the write responses of bursts up to seq.
  typedef struct packed {
    ebt_cmpl_irq_t       irq;
    logic [CM_SEQ_W-1:0] seq;
  } ebt_cmpl_msiw_t;

  // Register words of one MSI vector (offset [3:2]).
  typedef enum logic [1:0] {
    MW_ADDR_LO = 2'd0,
    MW_ADDR_HI = 2'd1,
    MW_DATA    = 2'd2,
    MW_CTRL    = 2'd3
  } ebt_cmpl_msi_word_e;

  // Vector table RAM word.
  typedef struct packed {
    logic [31:0] addr_hi;
    logic [29:0] addr_lo;  // address [31:2]
    logic [31:0] data;
  } ebt_cmpl_vec_t;

  // Phase of the entry at producer index prod of a ring of 2^log2 entries.
  function automatic logic cm_phase(logic [RING_IDX_W-1:0] prod, logic [RING_LOG2_W-1:0] log2);
    return !prod[log2];
  endfunction

  // Saturating increment of a moderation count.
  function automatic logic [MOD_CNT_W-1:0] cm_sat_inc(logic [MOD_CNT_W-1:0] c);
    return (c == '1) ? c : c + 1'b1;
  endfunction

endpackage
