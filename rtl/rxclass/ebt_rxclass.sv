// ebt_rxclass: receive classifier: MAC/VLAN filter, replication map, RSS queue selection.
// Function: one lookup pipeline per port (ebt_rxclass_lookup), each with its own copy of the
//           filter set RAM; the command engine (ebt_rxclass_filt) owns the filter valid bits
//           and the overflow CAM and writes every set RAM copy in the same cycle; the RSS
//           register side (ebt_rxclass_rss: image, active-copy bits, refresh, scrub) writes
//           every port's RSS key and table copy, held by the hash unit rxclass_hash, through
//           registers here. The hash unit hashes each frame from p2's registers and returns
//           the hash and indirection words in p5.
//           Every single-destination IP frame is looked up in the exact-match table of the
//           unit rxem (key from a p2 register, result from rxem's registers in p5, every
//           port in the same cycle); exact-match register requests are forwarded to rxem
//           from registers and its answers passed to the register bus.
// Latency:  classification 8 cycles after its header record (RX_CLS_LAT is 16).
// Handshakes: per port hdr valid/ready in, cls valid/ready out, once per frame in order,
//           one per cycle sustained; register bus request valid/ready, response without
//           ready; to rxem a request pulse with one request outstanding, its answer pulse.
//           rxclass_rxbuf_defq gives each function's RX_DEFQ (function-relative), for the
//           replicas that rxbuf makes on each function's default queue.
module ebt_rxclass
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxclass_pkg::*;
  import ebt_rxem_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc  = Cfg.num_func
) (
  input  logic                              core_clk,
  input  logic                              core_rst_n,
  // header records (rxparse -> rxclass), per port
  input  logic                              rxparse_rxclass_hdr_valid[NumPorts],
  output logic                              rxparse_rxclass_hdr_ready[NumPorts],
  input  ebt_rx_hdr_t                       rxparse_rxclass_hdr      [NumPorts],
  // register bus
  input  logic                              regs_rxclass_req_valid,
  output logic                              regs_rxclass_req_ready,
  input  ebt_reg_req_t                      regs_rxclass_req,
  output logic                              rxclass_regs_rsp_valid,
  output ebt_reg_rsp_t                      rxclass_regs_rsp,
  // function table
  input  ebt_func_cfg_t                     fm_all_func_cfg          [ NumFunc],
  // classifications (rxclass -> rxbuf), per port
  output logic                              rxclass_rxbuf_cls_valid  [NumPorts],
  input  logic                              rxclass_rxbuf_cls_ready  [NumPorts],
  output ebt_rx_cls_t                       rxclass_rxbuf_cls        [NumPorts],
  // default RX queue of every function (rxclass -> rxbuf), for replicas
  output logic               [   QID_W-1:0] rxclass_rxbuf_defq       [ NumFunc],
  // exact-match lookups (rxclass -> rxem) and their results, per port
  output logic                              rxclass_rxem_lk_valid    [NumPorts],
  output ebt_em_key_t                       rxclass_rxem_lk_key      [NumPorts],
  input  logic                              rxem_rxclass_res_valid   [NumPorts],
  input  logic                              rxem_rxclass_res_hit     [NumPorts],
  input  ebt_em_act_t                       rxem_rxclass_res_act     [NumPorts],
  // exact-match register requests (rxclass -> rxem) and their answers
  output logic                              rxclass_rxem_req_valid,
  output ebt_reg_req_t                      rxclass_rxem_req,
  input  logic                              rxem_rxclass_rsp_valid,
  input  ebt_reg_rsp_t                      rxem_rxclass_rsp,
  // exact-match walk of the function pending or running (rxem)
  input  logic               [ NumFunc-1:0] rxem_rxclass_walk_busy,
  // RSS hash unit: each port's p2 registers, the active copies, the copies' writes
  output logic                              rxclass_hash_valid       [NumPorts],
  output logic               [        63:0] rxclass_hash_map         [NumPorts],
  output logic               [RSS_IN_W-1:0] rxclass_hash_in          [NumPorts],
  output logic               [ NumFunc-1:0] rxclass_hash_bank,
  output ebt_rss_key_wr_t                   rxclass_hash_key_wr,
  output ebt_rss_ind_wr_t                   rxclass_hash_ind_wr,
  // RSS hash and both copies' indirection words of each port's frame in p5
  input  logic               [        31:0] hash_rxclass_hash        [NumPorts],
  input  ebt_rss_ind_words_t                hash_rxclass_ind         [NumPorts],
  // function-level reset: RSS key and table walk or exact-match walk of the function
  // pending or running
  output logic               [ NumFunc-1:0] rxclass_fm_scrub_busy
);

  localparam int unsigned Ways = Cfg.filt_ways;
  localparam int unsigned Sets = Cfg.filt_hashed / Cfg.filt_ways;
  localparam int unsigned SetW = idx_w(Sets);
  localparam int unsigned CamN = Cfg.filt_cam;
  localparam int unsigned IndWords = NumFunc * Cfg.rss_table / 2;
  localparam int unsigned IndAddrW = idx_w(IndWords);
  localparam int unsigned FuncIdxW = idx_w(NumFunc);

  if (!cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_rxclass: inconsistent configuration");
  end
  if (Cfg.filt_hashed + Cfg.filt_cam > 4096) begin : g_bad_slots
    $error("ebt_rxclass: filter slots must fit the 12-bit FILT_CMD slot field");
  end

  // ---------------------------------------------------------------------------------------
  // Function settings
  // ---------------------------------------------------------------------------------------
  logic [NumFunc-1:0]            func_en;
  logic [NumFunc-1:0][QID_W-1:0] rxq_base;
  logic [NumFunc-1:0][  QID_W:0] rxq_count;
  logic [NumFunc-1:0]            rss_en;
  logic [NumFunc-1:0][QID_W-1:0] defq;
  logic                          miss_to_pf;

  // A function in its function-level reset stays a destination: rxbuf refuses its frames and
  // replicas at admission and counts them as drops of the function (FUNC_OFF).
  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    assign func_en[f]            = fm_all_func_cfg[f].enable;
    assign rxq_base[f]           = fm_all_func_cfg[f].rxq_base;
    assign rxq_count[f]          = fm_all_func_cfg[f].rxq_count;
    assign rxclass_rxbuf_defq[f] = defq[f];
  end

  // ---------------------------------------------------------------------------------------
  // Registers and filter command engine
  // ---------------------------------------------------------------------------------------
  logic                                           key_wr_en;
  logic                                           key_wr_all;
  logic                                           key_wr_bank;
  logic             [              3:0]           key_wr_word;
  logic             [     FuncIdxW-1:0]           key_wr_func;
  logic             [             31:0]           key_wr_data;
  logic             [   RSS_COPIES-1:0]           ind_wr_en;
  logic             [     IndAddrW-1:0]           ind_wr_addr;
  logic             [2*RSS_IND_E_W-1:0]           ind_wr_data;
  logic                                           tbl_wr_en;
  logic                                           tbl_rd_en;
  logic                                           tbl_ind;
  logic             [              5:0]           tbl_word;
  logic             [     FuncIdxW-1:0]           tbl_func;
  logic             [             31:0]           tbl_wdata;
  logic             [             31:0]           tbl_rdata;
  logic                                           commit_en;
  logic             [     FuncIdxW-1:0]           commit_func;
  logic             [      NumFunc-1:0]           rss_hold;
  logic                                           commit_hold;
  logic             [      NumFunc-1:0]           rss_busy;
  logic             [      NumFunc-1:0]           rss_bank;
  logic             [      NumFunc-1:0]           flr_active;
  logic                                           cmd_start;
  ebt_filt_op_e                                   cmd_op;
  ebt_filt_entry_t                                cmd_entry;
  logic                                           cmd_busy;
  ebt_filt_status_e                               cmd_status;
  logic             [             11:0]           cmd_slot;
  logic             [     NumPorts-1:0]           miss_pulse;
  logic             [         Sets-1:0][Ways-1:0] set_valid;
  logic             [      NumFunc-1:0]           rss_scrub_busy;
  ebt_filt_entry_t  [         CamN-1:0]           cam_entry;
  logic             [         CamN-1:0]           cam_valid;
  logic                                           set_wr_en;
  logic             [         SetW-1:0]           set_wr_addr;
  ebt_filt_entry_t  [         Ways-1:0]           set_wr_data;

  ebt_rxclass_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk                   (core_clk),
    .rst_n                 (core_rst_n),
    .regs_rxclass_req_valid(regs_rxclass_req_valid),
    .regs_rxclass_req_ready(regs_rxclass_req_ready),
    .regs_rxclass_req      (regs_rxclass_req),
    .rxclass_regs_rsp_valid(rxclass_regs_rsp_valid),
    .rxclass_regs_rsp      (rxclass_regs_rsp),
    .fm_all_func_cfg       (fm_all_func_cfg),
    .tbl_wr_en             (tbl_wr_en),
    .tbl_rd_en             (tbl_rd_en),
    .tbl_ind               (tbl_ind),
    .tbl_word              (tbl_word),
    .tbl_func              (tbl_func),
    .tbl_wdata             (tbl_wdata),
    .tbl_rdata             (tbl_rdata),
    .commit_en             (commit_en),
    .commit_func           (commit_func),
    .rss_hold              (rss_hold),
    .commit_hold           (commit_hold),
    .rss_busy              (rss_busy),
    .rss_bank              (rss_bank),
    .rss_en                (rss_en),
    .defq                  (defq),
    .miss_to_pf            (miss_to_pf),
    .cmd_start             (cmd_start),
    .cmd_op                (cmd_op),
    .cmd_entry             (cmd_entry),
    .cmd_busy              (cmd_busy),
    .cmd_status            (cmd_status),
    .cmd_slot              (cmd_slot),
    .miss_pulse            (miss_pulse),
    .rxclass_rxem_req_valid(rxclass_rxem_req_valid),
    .rxclass_rxem_req      (rxclass_rxem_req),
    .rxem_rxclass_rsp_valid(rxem_rxclass_rsp_valid),
    .rxem_rxclass_rsp      (rxem_rxclass_rsp)
  );

  for (genvar f = 0; f < NumFunc; f++) begin : g_flr
    assign flr_active[f] = fm_all_func_cfg[f].flr_active;
  end

  ebt_rxclass_rss #(
    .Cfg(Cfg)
  ) u_rss (
    .clk          (core_clk),
    .rst_n        (core_rst_n),
    .flr_active   (flr_active),
    .tbl_wr_en    (tbl_wr_en),
    .tbl_rd_en    (tbl_rd_en),
    .tbl_ind      (tbl_ind),
    .tbl_word     (tbl_word),
    .tbl_func     (tbl_func),
    .tbl_wdata    (tbl_wdata),
    .tbl_rdata    (tbl_rdata),
    .commit_en    (commit_en),
    .commit_func  (commit_func),
    .rss_hold     (rss_hold),
    .commit_hold  (commit_hold),
    .rss_busy     (rss_busy),
    .rss_bank     (rss_bank),
    .scrub_fn_busy(rss_scrub_busy),
    .key_wr_en    (key_wr_en),
    .key_wr_all   (key_wr_all),
    .key_wr_bank  (key_wr_bank),
    .key_wr_word  (key_wr_word),
    .key_wr_func  (key_wr_func),
    .key_wr_data  (key_wr_data),
    .ind_wr_en    (ind_wr_en),
    .ind_wr_addr  (ind_wr_addr),
    .ind_wr_data  (ind_wr_data)
  );

  ebt_rxclass_filt #(
    .Cfg(Cfg)
  ) u_filt (
    .clk        (core_clk),
    .rst_n      (core_rst_n),
    .cmd_start  (cmd_start),
    .cmd_op     (cmd_op),
    .cmd_entry  (cmd_entry),
    .cmd_busy   (cmd_busy),
    .cmd_status (cmd_status),
    .cmd_slot   (cmd_slot),
    .set_valid  (set_valid),
    .cam_entry  (cam_entry),
    .cam_valid  (cam_valid),
    .set_wr_en  (set_wr_en),
    .set_wr_addr(set_wr_addr),
    .set_wr_data(set_wr_data)
  );

  // ---------------------------------------------------------------------------------------
  // Writes into the hash unit's key and table copies leave from registers: every copy is
  // written one cycle after the image. No frame reads a shadow, and a refresh or scrub
  // write, which can meet a frame's read, comes later than the frame's read by one cycle
  // more (section "RSS key and table: shadow and active copies" of the classifier page).
  // ---------------------------------------------------------------------------------------
  logic                          key_wr_en_q;
  logic                          key_wr_all_q;
  logic                          key_wr_bank_q;
  logic [                   3:0] key_wr_word_q;
  logic [            FUNC_W-1:0] key_wr_func_q;
  logic [                  31:0] key_wr_data_q;
  logic [        RSS_COPIES-1:0] ind_wr_en_q;
  logic [RSS_IND_ADDR_MAX_W-1:0] ind_wr_addr_q;
  logic [     2*RSS_IND_E_W-1:0] ind_wr_data_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      key_wr_en_q <= 1'b0;
      ind_wr_en_q <= '0;
    end else begin
      key_wr_en_q <= key_wr_en;
      ind_wr_en_q <= ind_wr_en;
    end
  end

  always_ff @(posedge core_clk) begin
    if (key_wr_en) begin
      key_wr_all_q  <= key_wr_all;
      key_wr_bank_q <= key_wr_bank;
      key_wr_word_q <= key_wr_word;
      key_wr_func_q <= FUNC_W'(key_wr_func);
      key_wr_data_q <= key_wr_data;
    end
    if (ind_wr_en != '0) begin
      ind_wr_addr_q <= RSS_IND_ADDR_MAX_W'(ind_wr_addr);
      ind_wr_data_q <= ind_wr_data;
    end
  end

  assign rxclass_hash_key_wr = '{
      en: key_wr_en_q,
      all: key_wr_all_q,
      bank: key_wr_bank_q,
      word: key_wr_word_q,
      func: key_wr_func_q,
      data: key_wr_data_q
    };
  assign rxclass_hash_ind_wr = '{en: ind_wr_en_q, addr: ind_wr_addr_q, data: ind_wr_data_q};
  assign rxclass_hash_bank = rss_bank;

  // fm ends a function's reset only when its RSS state and its exact-match entries are
  // scrubbed (its exact-match operands read zero at once: rxem's register target).
  assign rxclass_fm_scrub_busy = rss_scrub_busy | rxem_rxclass_walk_busy;

  // ---------------------------------------------------------------------------------------
  // Lookup pipelines, one per port
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    ebt_rxclass_lookup #(
      .Cfg(Cfg)
    ) u_lookup (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .hdr_valid   (rxparse_rxclass_hdr_valid[p]),
      .hdr_ready   (rxparse_rxclass_hdr_ready[p]),
      .hdr         (rxparse_rxclass_hdr[p]),
      .cls_valid   (rxclass_rxbuf_cls_valid[p]),
      .cls_ready   (rxclass_rxbuf_cls_ready[p]),
      .cls         (rxclass_rxbuf_cls[p]),
      .set_valid   (set_valid),
      .cam_entry   (cam_entry),
      .cam_valid   (cam_valid),
      .set_wr_en   (set_wr_en),
      .set_wr_addr (set_wr_addr),
      .set_wr_data (set_wr_data),
      .func_en     (func_en),
      .flr_active  (flr_active),
      .rss_en      (rss_en),
      .rss_bank    (rss_bank),
      .defq        (defq),
      .rxq_base    (rxq_base),
      .rxq_count   (rxq_count),
      .miss_to_pf  (miss_to_pf),
      .miss_pulse  (miss_pulse[p]),
      .em_lk_valid (rxclass_rxem_lk_valid[p]),
      .em_lk_key   (rxclass_rxem_lk_key[p]),
      .em_res_valid(rxem_rxclass_res_valid[p]),
      .em_res_hit  (rxem_rxclass_res_hit[p]),
      .em_res_act  (rxem_rxclass_res_act[p]),
      .hash_valid  (rxclass_hash_valid[p]),
      .hash_map    (rxclass_hash_map[p]),
      .hash_in     (rxclass_hash_in[p]),
      .hash_p5     (hash_rxclass_hash[p]),
      .hash_ind_p5 (hash_rxclass_ind[p])
    );
  end

  // The function table's other fields belong to other units.
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int unsigned f = 0; f < NumFunc; f++) begin
      unused_cfg = unused_cfg ^ fm_all_func_cfg[f].rx_discard ^ (^fm_all_func_cfg[f].stream_id) ^
                   (^fm_all_func_cfg[f].txq_base) ^ (^fm_all_func_cfg[f].txq_count);
    end
  end

endmodule
