// ebt_rxem_pkg: records and functions of the exact-match five-tuple table (unit rxem).
// Function: key, action and entry layout, command operations and statuses, the H3 bucket
//           hash (constants from a 32-bit maximal-length LFSR, computed at elaboration), and
//           the decode of the exact-match registers that rxclass forwards to rxem.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_rxem_pkg;

  import ebt_pkg::*;

  localparam int unsigned EM_VNI_W = 24;
  localparam int unsigned EM_FUNC_W = 6;
  localparam int unsigned EM_MARK_W = 32;
  localparam int unsigned EM_SLOT_W = 12;
  localparam int unsigned EM_CNT_W = 32;
  localparam int unsigned EM_USED_W = 12;

  // Key of a frame or an entry. tunnel and vni are zero for every frame until the tunnel
  // feature exists; a tunneled frame will then carry its inner five-tuple here.
  typedef struct packed {
    logic [EM_FUNC_W-1:0] func;
    logic                 tunnel;
    logic [EM_VNI_W-1:0]  vni;
    logic [1:0]           l3_type;   // 1 IPv4, 2 IPv6
    logic [3:0]           l4_type;   // 1 TCP, 2 UDP, 0 other or fragment
    logic [IP_ADDR_W-1:0] src_ip;    // IPv4 in [31:0]
    logic [IP_ADDR_W-1:0] dst_ip;
    logic [L4_PORT_W-1:0] src_port;  // 0 when l4_type is 0
    logic [L4_PORT_W-1:0] dst_port;
  } ebt_em_key_t;

  localparam int unsigned EM_KEY_W = $bits(ebt_em_key_t);

  typedef enum logic [1:0] {
    EM_ACT_QUEUE      = 2'd0,
    EM_ACT_DROP       = 2'd1,
    EM_ACT_MARK       = 2'd2,
    EM_ACT_QUEUE_MARK = 2'd3
  } ebt_em_act_type_e;

  typedef struct packed {
    ebt_em_act_type_e     act_type;
    logic [QID_W-1:0]     rel_queue;  // function-relative queue
    logic [EM_MARK_W-1:0] mark;
  } ebt_em_act_t;

  typedef struct packed {
    ebt_em_key_t key;
    ebt_em_act_t act;
  } ebt_em_entry_t;

  localparam int unsigned EM_ENTRY_W = $bits(ebt_em_entry_t);

  typedef enum logic [2:0] {
    EM_OP_NONE  = 3'd0,
    EM_OP_ADD   = 3'd1,
    EM_OP_DEL   = 3'd2,
    EM_OP_QUERY = 3'd3,
    EM_OP_COUNT = 3'd4
  } ebt_em_op_e;

  typedef enum logic [2:0] {
    EM_ST_DONE      = 3'd0,
    EM_ST_FULL      = 3'd1,
    EM_ST_DUPLICATE = 3'd2,
    EM_ST_NOT_FOUND = 3'd3,
    EM_ST_NOT_OWNED = 3'd4
  } ebt_em_status_e;

  // A command: the operation, the owning function, whether the PF issued it, and operands.
  typedef struct packed {
    ebt_em_op_e           op;
    logic [EM_FUNC_W-1:0] func;
    logic                 pf;
    ebt_em_key_t          key;   // key.func is replaced by func
    ebt_em_act_t          act;
    logic [EM_SLOT_W-1:0] slot;  // counter read
  } ebt_em_cmd_t;

  // Result of a command.
  typedef struct packed {
    ebt_em_status_e       status;
    logic [EM_SLOT_W-1:0] slot;
    ebt_em_act_t          act;     // query
    logic [EM_CNT_W-1:0]  count;   // counter read
  } ebt_em_rsp_t;

  // H3 hash matrix: column i (key bit i, bit 0 the least significant of the packed key) is
  // the LFSR state after i + 1 steps from a fixed seed; bit j of the bucket index is the XOR
  // of the key bits whose column has bit j set. Returned as one mask per index bit.
  localparam int unsigned EM_HASH_MAX_W = 16;

  function automatic logic [EM_HASH_MAX_W-1:0][EM_KEY_W-1:0] em_hash_masks();
    logic [EM_HASH_MAX_W-1:0][EM_KEY_W-1:0] m;
    logic [             31:0]               lfsr;
    m    = '0;
    lfsr = 32'h1F35_A7C9;
    for (int unsigned i = 0; i < EM_KEY_W; i++) begin
      // Galois LFSR, polynomial x^32 + x^22 + x^2 + x + 1.
      lfsr = lfsr[0] ? ((lfsr >> 1) ^ 32'h8020_0003) : (lfsr >> 1);
      for (int unsigned j = 0; j < EM_HASH_MAX_W; j++) begin
        m[j][i] = lfsr[j];
      end
    end
    return m;
  endfunction

  localparam logic [EM_HASH_MAX_W-1:0][EM_KEY_W-1:0] EM_HASH_MASKS = em_hash_masks();

  function automatic logic [EM_HASH_MAX_W-1:0] em_bucket(ebt_em_key_t key);
    logic [EM_HASH_MAX_W-1:0] h;
    for (int unsigned j = 0; j < EM_HASH_MAX_W; j++) begin
      h[j] = ^(key & EM_HASH_MASKS[j]);
    end
    return h;
  endfunction

  // Exact-match registers: EM_KEY_SRC[0] to EM_COUNT in the function region, EM_QUOTA and
  // EM_USED in the PF region. rxclass, the register target of the classifier's offsets,
  // forwards exactly these requests to rxem.
  localparam logic [REG_OFS_W-1:0] EM_OFS_FIRST = ebt_regmap_pkg::REG_EM_KEY_SRC;
  localparam logic [REG_OFS_W-1:0] EM_OFS_CMD = ebt_regmap_pkg::REG_EM_CMD;
  localparam logic [REG_OFS_W-1:0] EM_OFS_COUNT = ebt_regmap_pkg::REG_EM_COUNT;
  localparam logic [REG_OFS_W-1:0] EM_OFS_QUOTA = ebt_regmap_pkg::REG_EM_QUOTA;
  localparam logic [REG_OFS_W-1:0] EM_OFS_USED = ebt_regmap_pkg::REG_EM_USED;

  function automatic logic em_reg_hit(logic pf, logic [REG_OFS_W-1:0] addr);
    if (pf) begin
      return (addr == EM_OFS_QUOTA) || (addr == EM_OFS_USED);
    end
    return (addr >= EM_OFS_FIRST) && (addr <= EM_OFS_COUNT);
  endfunction

endpackage
