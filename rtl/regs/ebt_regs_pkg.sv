// ebt_regs_pkg: local definitions of the register-bus decoder ebt_regs.
// Function: target encoding of a decoded offset and the open-request limit.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_regs_pkg;

  // Requests open at once (the register bus's REG_OUTSTANDING).
  localparam int unsigned RegOutst = 4;

  // Targets with one instance; their value is also their response-source index.
  localparam int unsigned TGT_SINGLE = 6;

  // Response-source index of each single target.
  localparam int unsigned SRC_QM = 0;
  localparam int unsigned SRC_FM = 1;
  localparam int unsigned SRC_CMPL = 2;
  localparam int unsigned SRC_RXCLASS = 3;
  localparam int unsigned SRC_RXBUF = 4;
  localparam int unsigned SRC_STATS = 5;

  typedef enum logic [2:0] {
    TGT_QM      = 3'd0,
    TGT_FM      = 3'd1,
    TGT_CMPL    = 3'd2,
    TGT_RXCLASS = 3'd3,
    TGT_RXBUF   = 3'd4,
    TGT_STATS   = 3'd5,
    TGT_TXSCHED = 3'd6,  // one per port: source TGT_SINGLE + port
    TGT_LOCAL   = 3'd7   // answered inside regs
  } regs_tgt_e;

endpackage
