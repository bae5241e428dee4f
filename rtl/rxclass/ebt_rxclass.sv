// ebt_rxclass: receive classifier: MAC/VLAN filter, replication map, RSS queue selection.
// Function: one lookup pipeline per port (ebt_rxclass_lookup), each with its own copy of the
//           filter set RAM, RSS key RAM and indirection RAM; the command engine
//           (ebt_rxclass_filt) owns the filter valid bits and the overflow CAM and writes
//           every set RAM copy in the same cycle; the RSS register side (ebt_rxclass_rss:
//           image, active-copy bits, refresh, scrub) writes every RSS copy in the same cycle.
//           The exact-match table (ebt_rxclass_em, a table copy per port) is looked up in p3
//           by every single-destination IP frame and acts in p5; its register side is
//           ebt_rxclass_em_regs. Both ports look up in the same cycle.
// Latency:  classification 8 cycles after its header record (RX_CLS_LAT is 16).
// Handshakes: per port hdr valid/ready in, cls valid/ready out, once per frame in order,
//           one per cycle sustained; register bus request valid/ready, response without
//           ready. rxclass_rxbuf_defq gives each function's RX_DEFQ (function-relative), for
//           the replicas that rxbuf makes on each function's default queue.
module ebt_rxclass
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxclass_pkg::*;
  import ebt_rxclass_em_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc  = Cfg.num_func
) (
  input  logic                        core_clk,
  input  logic                        core_rst_n,
  // header records (rxparse -> rxclass), per port
  input  logic                        rxparse_rxclass_hdr_valid[NumPorts],
  output logic                        rxparse_rxclass_hdr_ready[NumPorts],
  input  ebt_rx_hdr_t                 rxparse_rxclass_hdr      [NumPorts],
  // register bus
  input  logic                        regs_rxclass_req_valid,
  output logic                        regs_rxclass_req_ready,
  input  ebt_reg_req_t                regs_rxclass_req,
  output logic                        rxclass_regs_rsp_valid,
  output ebt_reg_rsp_t                rxclass_regs_rsp,
  // function table
  input  ebt_func_cfg_t               fm_all_func_cfg          [ NumFunc],
  // classifications (rxclass -> rxbuf), per port
  output logic                        rxclass_rxbuf_cls_valid  [NumPorts],
  input  logic                        rxclass_rxbuf_cls_ready  [NumPorts],
  output ebt_rx_cls_t                 rxclass_rxbuf_cls        [NumPorts],
  // default RX queue of every function (rxclass -> rxbuf), for replicas
  output logic          [  QID_W-1:0] rxclass_rxbuf_defq       [ NumFunc],
  // function-level reset: RSS key and table walk or exact-match walk of the function
  // pending or running
  output logic          [NumFunc-1:0] rxclass_fm_scrub_busy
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
  logic                                           em_is;
  logic                                           em_is_ram;
  logic                                           em_ready;
  logic                                           em_accept;
  logic             [             31:0]           em_rd_data;
  logic             [             31:0]           em_ram_rdata;
  logic             [      NumFunc-1:0]           rss_scrub_busy;
  logic             [      NumFunc-1:0]           em_walk_busy;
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
    .em_is                 (em_is),
    .em_is_ram             (em_is_ram),
    .em_ready              (em_ready),
    .em_accept             (em_accept),
    .em_rd_data            (em_rd_data),
    .em_ram_rdata          (em_ram_rdata)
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
  // Exact-match table and its registers
  // ---------------------------------------------------------------------------------------
  logic        [NumPorts-1:0]                em_lk_valid;
  ebt_em_key_t [NumPorts-1:0]                em_lk_key;
  logic        [NumPorts-1:0]                em_res_valid;
  logic        [NumPorts-1:0]                em_res_hit;
  logic        [NumPorts-1:0][EM_SLOT_W-1:0] em_res_slot;
  ebt_em_act_t [NumPorts-1:0]                em_res_act;
  logic                                      em_cmd_valid;
  logic                                      em_cmd_ready;
  ebt_em_cmd_t                               em_cmd;
  logic                                      em_cmd_done;
  ebt_em_rsp_t                               em_cmd_rsp;
  logic        [ NumFunc-1:0][EM_USED_W-1:0] em_quota;
  logic        [ NumFunc-1:0][EM_USED_W-1:0] em_used;

  ebt_rxclass_em_regs #(
    .Cfg(Cfg)
  ) u_em_regs (
    .clk         (core_clk),
    .rst_n       (core_rst_n),
    .req         (regs_rxclass_req),
    .is_em       (em_is),
    .is_em_ram   (em_is_ram),
    .em_ready    (em_ready),
    .em_accept   (em_accept),
    .em_rd_data  (em_rd_data),
    .em_ram_rdata(em_ram_rdata),
    .cmd_valid   (em_cmd_valid),
    .cmd_ready   (em_cmd_ready),
    .cmd         (em_cmd),
    .cmd_done    (em_cmd_done),
    .cmd_rsp     (em_cmd_rsp),
    .quota       (em_quota),
    .used        (em_used),
    .flr_active  (flr_active)
  );

  ebt_rxclass_em #(
    .Cfg(Cfg)
  ) u_em (
    .clk       (core_clk),
    .rst_n     (core_rst_n),
    .lk_valid  (em_lk_valid),
    .lk_key    (em_lk_key),
    .res_valid (em_res_valid),
    .res_hit   (em_res_hit),
    .res_slot  (em_res_slot),
    .res_act   (em_res_act),
    .cmd_valid (em_cmd_valid),
    .cmd_ready (em_cmd_ready),
    .cmd       (em_cmd),
    .cmd_done  (em_cmd_done),
    .cmd_rsp   (em_cmd_rsp),
    .quota     (em_quota),
    .used      (em_used),
    .flr_active(flr_active),
    .walk_busy (em_walk_busy)
  );

  // fm ends a function's reset only when its RSS state and its exact-match entries are
  // scrubbed (its exact-match operands read zero at once: ebt_rxclass_em_regs).
  assign rxclass_fm_scrub_busy = rss_scrub_busy | em_walk_busy;

  // The slot of a hit is counted inside the table; the classifier does not report it.
  logic unused_em_slot;
  assign unused_em_slot = ^em_res_slot;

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
      .key_wr_en   (key_wr_en),
      .key_wr_all  (key_wr_all),
      .key_wr_bank (key_wr_bank),
      .key_wr_word (key_wr_word),
      .key_wr_func (key_wr_func),
      .key_wr_data (key_wr_data),
      .ind_wr_en   (ind_wr_en),
      .ind_wr_addr (ind_wr_addr),
      .ind_wr_data (ind_wr_data),
      .func_en     (func_en),
      .flr_active  (flr_active),
      .rss_en      (rss_en),
      .rss_bank    (rss_bank),
      .defq        (defq),
      .rxq_base    (rxq_base),
      .rxq_count   (rxq_count),
      .miss_to_pf  (miss_to_pf),
      .miss_pulse  (miss_pulse[p]),
      .em_lk_valid (em_lk_valid[p]),
      .em_lk_key   (em_lk_key[p]),
      .em_res_valid(em_res_valid[p]),
      .em_res_hit  (em_res_hit[p]),
      .em_res_act  (em_res_act[p])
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
