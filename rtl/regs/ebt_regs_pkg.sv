// ebt_regs_pkg: local definitions of the register-bus decoder ebt_regs.
// Function: target encoding of a decoded offset and the open-request limit.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_regs_pkg;

  // Requests open at once (the register bus's REG_OUTSTANDING).
  localparam int unsigned RegOutst = 4;

  // Targets with one instance; their value is also their response-source index.
  localparam int unsigned TGT_SINGLE = 7;

  // Response-source index of each single target.
  localparam int unsigned SRC_QM = 0;
  localparam int unsigned SRC_FM = 1;
  localparam int unsigned SRC_CMPL = 2;
  localparam int unsigned SRC_RXCLASS = 3;
  localparam int unsigned SRC_RXBUF = 4;
  localparam int unsigned SRC_STATS = 5;
  localparam int unsigned SRC_SAV = 6;

  typedef enum logic [3:0] {
    TGT_QM      = 4'd0,
    TGT_FM      = 4'd1,
    TGT_CMPL    = 4'd2,
    TGT_RXCLASS = 4'd3,
    TGT_RXBUF   = 4'd4,
    TGT_STATS   = 4'd5,
    TGT_SAV     = 4'd6,  // source address check table of txoff
    TGT_TXSCHED = 4'd7,  // one per port: source TGT_SINGLE + port
    TGT_LOCAL   = 4'd8   // answered inside regs
  } regs_tgt_e;

endpackage
