// ebt_rxclass_pkg: constants, records and functions of the receive classifier.
// Function: filter entry layout, filter command encodings, register offsets of the
//           classifier's ranges, the writes into the RSS key and table copies of the hash
//           unit, the set index hash and the Toeplitz hash.
// Latency:  none (package).
// Handshakes: none (package).
package ebt_rxclass_pkg;

  import ebt_pkg::*;

  // MAC/VLAN filter entry. An entry matches a frame whose destination MAC equals mac and,
  // when vlan_match is set, whose outer VLAN tag carries vlan_id; with vlan_match clear it
  // matches the MAC with any VLAN tag or none. VLAN_ID_W is ebt_pkg's.

  typedef struct packed {
    logic [MAC_W-1:0]     mac;
    logic                 vlan_match;
    logic [VLAN_ID_W-1:0] vlan_id;
    logic [63:0]          func_map;
  } ebt_filt_entry_t;

  localparam int unsigned FILT_ENTRY_W = $bits(ebt_filt_entry_t);

  // FILT_CMD status field.
  typedef enum logic [1:0] {
    FILT_ST_DONE      = 2'd0,
    FILT_ST_FULL      = 2'd1,
    FILT_ST_NOT_FOUND = 2'd2
  } ebt_filt_status_e;

  typedef enum logic {
    FILT_OP_ADD = 1'b0,
    FILT_OP_DEL = 1'b1
  } ebt_filt_op_e;

  // Register offsets (byte offsets in the page), from the generated register map.
  localparam logic [REG_OFS_W-1:0] RSS_KEY_OFS = ebt_regmap_pkg::REG_RSS_KEY;
  localparam logic [REG_OFS_W-1:0] RSS_CTRL_OFS = ebt_regmap_pkg::REG_RSS_CTRL;
  localparam logic [REG_OFS_W-1:0] RSS_IND_OFS = ebt_regmap_pkg::REG_RSS_IND;
  localparam logic [REG_OFS_W-1:0] RSS_COMMIT_OFS = ebt_regmap_pkg::REG_RSS_COMMIT;
  localparam logic [REG_OFS_W-1:0] RX_DEFQ_OFS = ebt_regmap_pkg::REG_RX_DEFQ;
  localparam logic [REG_OFS_W-1:0] RX_MISS_OFS = ebt_regmap_pkg::REG_RX_MISS;
  localparam logic [REG_OFS_W-1:0] FILT_MAC_LO_OFS = ebt_regmap_pkg::REG_FILT_MAC_LO;
  localparam logic [REG_OFS_W-1:0] FILT_MAC_HI_OFS = ebt_regmap_pkg::REG_FILT_MAC_HI;
  localparam logic [REG_OFS_W-1:0] FILT_MAP_LO_OFS = ebt_regmap_pkg::REG_FILT_MAP_LO;
  localparam logic [REG_OFS_W-1:0] FILT_MAP_HI_OFS = ebt_regmap_pkg::REG_FILT_MAP_HI;
  localparam logic [REG_OFS_W-1:0] FILT_CMD_OFS = ebt_regmap_pkg::REG_FILT_CMD;
  localparam logic [REG_OFS_W-1:0] FILT_MISSES_OFS = ebt_regmap_pkg::REG_FILT_MISSES;
  localparam logic RX_MISS_RESET = ebt_regmap_pkg::REG_RX_MISS_TO_PF_RESET;

  localparam int unsigned RSS_KEY_WORDS = 10;  // 40-byte key
  localparam int unsigned RSS_KEY_W = 320;
  localparam int unsigned RSS_IN_W = 288;  // IPv6 addresses and ports
  localparam int unsigned RSS_IND_E_W = 10;  // function-relative queue per entry
  localparam int unsigned RSS_GROUPS = 4;  // partial XOR groups of the first stage
  localparam int unsigned RSS_COPIES = 2;  // active and shadow copy of the key and table
  localparam int unsigned RSS_IND_ADDR_MAX_W = 12;  // indirection words: 64 functions x 64

  // A write into every port's key copies (rxclass -> rxclass_hash): one 32-bit word, or every
  // word of the function's copy (a scrub); func and word name the RAM row and column.
  typedef struct packed {
    logic              en;
    logic              all;   // every key word
    logic              bank;  // copy written
    logic [3:0]        word;  // RSS_KEY word
    logic [FUNC_W-1:0] func;
    logic [31:0]       data;
  } ebt_rss_key_wr_t;

  // Indirection words of both copies, as read for one frame (two entries per word).
  typedef logic [RSS_COPIES-1:0][2*RSS_IND_E_W-1:0] ebt_rss_ind_words_t;

  // A write into every port's indirection copies: one word (two entries) of the copies whose
  // enable is set, at {function, word}.
  typedef struct packed {
    logic [RSS_COPIES-1:0]         en;
    logic [RSS_IND_ADDR_MAX_W-1:0] addr;
    logic [2*RSS_IND_E_W-1:0]      data;
  } ebt_rss_ind_wr_t;

  // Set index of a destination MAC: the MAC's bits XOR-folded to set_w bits.
  function automatic logic [7:0] set_hash(logic [MAC_W-1:0] mac, int unsigned set_w);
    logic [7:0] h;
    h = '0;
    for (int unsigned i = 0; i < MAC_W; i++) begin
      h[i%set_w] = h[i%set_w] ^ mac[i];
    end
    return h;
  endfunction

  // Toeplitz partial hash over input bits [first, first + count) (bit 0 is the MSB of the
  // input), key bit 0 the MSB of key byte 0.
  function automatic logic [31:0] toeplitz_part(logic [RSS_IN_W-1:0] in_bits,
                                                logic [RSS_KEY_W-1:0] key, int unsigned first,
                                                int unsigned count);
    logic [31:0] h;
    h = '0;
    for (int unsigned i = first; i < first + count; i++) begin
      if (in_bits[RSS_IN_W-1-i]) begin
        h = h ^ key[RSS_KEY_W-1-i-:32];
      end
    end
    return h;
  endfunction

  // Does an entry match a frame's destination MAC and VLAN? The function map is not
  // compared, so its bits are unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_match(ebt_filt_entry_t ent, logic [MAC_W-1:0] dmac, logic vlan,
                                       logic [VLAN_ID_W-1:0] vlan_id);
    return (ent.mac == dmac) && (!ent.vlan_match || (vlan && (ent.vlan_id == vlan_id)));
  endfunction

  // Is an entry the one a command names (same MAC, same VLAN rule)?
  function automatic logic entry_same(ebt_filt_entry_t ent, logic [MAC_W-1:0] mac, logic vlan_match,
                                      logic [VLAN_ID_W-1:0] vlan_id);
    return (ent.mac == mac) && (ent.vlan_match == vlan_match) &&
           (!vlan_match || (ent.vlan_id == vlan_id));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
