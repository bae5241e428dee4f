// ebt_rxclass_hash: RSS hash unit of the classifier: every port's copies of the RSS keys and
//           indirection tables, the Toeplitz hash and the indirection read.
// Function: per port, from the classifier's p2 registers (frame valid, filter function map,
//           Toeplitz input): the function (first enabled function of the map) and its active
//           copy select the key row, read in p2; p3 forms four partial XORs; p4 XORs them
//           into the hash and reads the indirection word of that copy (two entries per word).
//           The key and table copies are written by the classifier's RSS register side
//           through registers at the classifier's boundary, every port's copy at one edge.
// Latency:  from the classifier's p2 (cycle H + 3 of a header accepted in H): hash and
//           indirection word in p5 (H + 6), the hash from a register and the word from the
//           RAM's output. One frame per cycle per port.
// Handshakes: none: valid in p2, results three cycles later; writes any cycle.
module ebt_rxclass_hash
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxclass_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc  = Cfg.num_func,
  localparam int unsigned IndW     = $clog2(Cfg.rss_table),
  localparam int unsigned IndWords = NumFunc * Cfg.rss_table / 2,
  localparam int unsigned IndAddrW = idx_w(IndWords),
  localparam int unsigned FuncIdxW = idx_w(NumFunc)
) (
  input  logic                              core_clk,
  input  logic                              core_rst_n,
  // p2 of every port's lookup (rxclass -> rxclass_hash), from the classifier's registers
  input  logic                              rxclass_hash_valid [NumPorts],
  input  logic               [        63:0] rxclass_hash_map   [NumPorts],
  input  logic               [RSS_IN_W-1:0] rxclass_hash_in    [NumPorts],
  // active copy of every function (the classifier's register)
  input  logic               [ NumFunc-1:0] rxclass_hash_bank,
  // writes into every port's key and indirection copies, from the classifier's registers
  input  ebt_rss_key_wr_t                   rxclass_hash_key_wr,
  input  ebt_rss_ind_wr_t                   rxclass_hash_ind_wr,
  // function table
  input  ebt_func_cfg_t                     fm_all_func_cfg    [ NumFunc],
  // results in p5 (rxclass_hash -> rxclass): the hash and both copies' indirection words
  output logic               [        31:0] hash_rxclass_hash  [NumPorts],
  output ebt_rss_ind_words_t                hash_rxclass_ind   [NumPorts]
);

  localparam int unsigned GroupBits = RSS_IN_W / RSS_GROUPS;

  if (!cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_rxclass_hash: inconsistent configuration");
  end
  if ((1 << IndW) != Cfg.rss_table || Cfg.rss_table > 128) begin : g_bad_ind
    $error("ebt_rxclass_hash: rss_table must be a power of two of at most 128");
  end
  if (IndAddrW > RSS_IND_ADDR_MAX_W || NumFunc > 64) begin : g_bad_size
    $error("ebt_rxclass_hash: too many functions or indirection words");
  end

  logic [NumFunc-1:0] func_en;
  // Indirection read enable of each copy, per port (observed by the bound checker).
  logic [NumPorts-1:0][RSS_COPIES-1:0] ind_rd_en;

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    assign func_en[f] = fm_all_func_cfg[f].enable;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // -------------------------------------------------------------------------------------
    // p2: function and copy of the frame, key read. Only a single-destination frame uses the
    // hash; its enabled map has one bit, which is then the first. Other frames read a row
    // that the classifier does not use.
    // -------------------------------------------------------------------------------------
    logic [        63:0] p2_map_en;
    logic                p2_any;
    logic [         5:0] p2_first;
    logic [FuncIdxW-1:0] p2_fidx;
    logic                p2_bank;

    assign p2_map_en = rxclass_hash_map[p] & 64'(func_en);
    assign p2_bank   = |(p2_map_en & 64'(rxclass_hash_bank));
    assign p2_fidx   = FuncIdxW'(p2_first);

    ebt_prio_enc #(
      .N(64)
    ) u_func_enc (
      .req  (p2_map_en),
      .found(p2_any),
      .idx  (p2_first)
    );

    logic [RSS_KEY_WORDS-1:0][31:0] p3_key_words;

    for (genvar k = 0; k < RSS_KEY_WORDS; k++) begin : g_key
      ebt_ram_1r1w #(
        .Width(32),
        .Depth(RSS_COPIES * NumFunc)
      ) u_key_ram (
        .clk(core_clk),
        .wr_en  (rxclass_hash_key_wr.en && (rxclass_hash_key_wr.all ||
                                            (rxclass_hash_key_wr.word == 4'(unsigned'(k))))),
        .wr_addr({rxclass_hash_key_wr.bank, FuncIdxW'(rxclass_hash_key_wr.func)}),
        .wr_data(rxclass_hash_key_wr.data),
        .rd_en(rxclass_hash_valid[p]),
        .rd_addr({p2_bank, p2_fidx}),
        .rd_data(p3_key_words[RSS_KEY_WORDS-1-k])
      );
    end

    logic                p3_valid;
    logic                p3_bank;
    logic [FuncIdxW-1:0] p3_fidx;
    logic [RSS_IN_W-1:0] p3_in;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        p3_valid <= 1'b0;
      end else begin
        p3_valid <= rxclass_hash_valid[p];
      end
    end

    always_ff @(posedge core_clk) begin
      if (rxclass_hash_valid[p]) begin
        p3_bank <= p2_bank;
        p3_fidx <= p2_fidx;
        p3_in   <= rxclass_hash_in[p];
      end
    end

    // -------------------------------------------------------------------------------------
    // p3: Toeplitz partial XORs over four groups of input bits
    // -------------------------------------------------------------------------------------
    logic [RSS_KEY_W-1:0] p3_key;
    logic [         31:0] p3_part[RSS_GROUPS];

    assign p3_key = p3_key_words;

    always_comb begin
      for (int unsigned g = 0; g < RSS_GROUPS; g++) begin
        p3_part[g] = toeplitz_part(p3_in, p3_key, g * GroupBits, GroupBits);
      end
    end

    logic                p4_valid;
    logic                p4_bank;
    logic [FuncIdxW-1:0] p4_fidx;
    logic [        31:0] p4_part  [RSS_GROUPS];

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        p4_valid <= 1'b0;
      end else begin
        p4_valid <= p3_valid;
      end
    end

    always_ff @(posedge core_clk) begin
      if (p3_valid) begin
        p4_bank <= p3_bank;
        p4_fidx <= p3_fidx;
        p4_part <= p3_part;
      end
    end

    // -------------------------------------------------------------------------------------
    // p4: hash, indirection read of the frame's copy (two entries per word, as in RSS_IND)
    // -------------------------------------------------------------------------------------
    logic [        31:0] p4_hash;
    logic [IndAddrW-1:0] ind_rd_addr;

    always_comb begin
      p4_hash = '0;
      for (int unsigned g = 0; g < RSS_GROUPS; g++) begin
        p4_hash = p4_hash ^ p4_part[g];
      end
    end

    if (IndW > 1) begin : g_ind_addr
      assign ind_rd_addr = IndAddrW'({p4_fidx, p4_hash[IndW-1:1]});
    end else begin : g_ind_addr_one
      assign ind_rd_addr = IndAddrW'(p4_fidx);
    end

    // One RAM per copy, so that a scrub writes both in one cycle; only the frame's copy is
    // read (the other holds its last word).
    for (genvar c = 0; c < RSS_COPIES; c++) begin : g_ind
      assign ind_rd_en[p][c] = p4_valid && (p4_bank == 1'(c));

      ebt_ram_1r1w #(
        .Width(2 * RSS_IND_E_W),
        .Depth(IndWords)
      ) u_ind_ram (
        .clk    (core_clk),
        .wr_en  (rxclass_hash_ind_wr.en[c]),
        .wr_addr(IndAddrW'(rxclass_hash_ind_wr.addr)),
        .wr_data(rxclass_hash_ind_wr.data),
        .rd_en  (ind_rd_en[p][c]),
        .rd_addr(ind_rd_addr),
        .rd_data(hash_rxclass_ind[p][c])
      );
    end

    always_ff @(posedge core_clk) begin
      if (p4_valid) begin
        hash_rxclass_hash[p] <= p4_hash;
      end
    end

    // The index is FuncIdxW bits wide: the map's bits past NumFunc are masked off above.
    logic unused_enc;
    assign unused_enc = p2_any ^ (^p2_first);
  end

  // The function table's other fields belong to other units.
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int unsigned f = 0; f < NumFunc; f++) begin
      unused_cfg = unused_cfg ^ fm_all_func_cfg[f].flr_active ^ fm_all_func_cfg[f].rx_discard ^
                   (^fm_all_func_cfg[f].stream_id) ^ (^fm_all_func_cfg[f].txq_base) ^
                   (^fm_all_func_cfg[f].txq_count) ^ (^fm_all_func_cfg[f].rxq_base) ^
                   (^fm_all_func_cfg[f].rxq_count);
    end
  end

  // Key writes name a function by its index (the field is FUNC_W wide for every size) and
  // indirection writes a word by its address; the bits above the configuration's are zero.
  logic unused_wr;
  assign unused_wr = ^{rxclass_hash_key_wr.func, rxclass_hash_ind_wr.addr};

endmodule
