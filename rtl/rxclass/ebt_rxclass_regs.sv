// ebt_rxclass_regs: register target of the classifier (0x200-0x3FF and 0x900-0x93F).
// Function: RSS_KEY and RSS_IND (the shadow copy) and RSS_COMMIT go to ebt_rxclass_rss,
//           which holds the register image and the active-copy bits; RSS_CTRL, RX_DEFQ
//           (FSEL), RX_MISS, the FILT_* operands, FILT_CMD (starts the command engine) and
//           FILT_MISSES are flops. A function's RSS_KEY, RSS_IND and RSS_COMMIT writes are
//           ignored while its flr_active is high, and its RSS enable is held at zero. The
//           PF-written default queue survives the reset. Exact-match registers (EM_* offsets)
//           are forwarded to the unit rxem from registers and its answer is passed on.
// Latency:  one request at a time: flop registers and every write answer one cycle after
//           acceptance, RSS table reads two cycles after (image read, answer), exact-match
//           requests one cycle after rxem's answer. A FILT_CMD write waits while a command
//           runs; a function's RSS table accesses wait while its rss_hold bit is high, its
//           RSS_COMMIT writes also while commit_hold is high.
// Handshakes: regs_rxclass_req valid/ready; rxclass_regs_rsp valid without ready, one answer
//           per request in order; to rxem a request pulse (the next request is accepted only
//           after the answer), rxem's answer pulse.
module ebt_rxclass_regs
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxclass_pkg::*;
  import ebt_rxem_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumFunc  = Cfg.num_func,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned FuncIdxW = idx_w(NumFunc)
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
  // register bus
  input  logic                                       regs_rxclass_req_valid,
  output logic                                       regs_rxclass_req_ready,
  input  ebt_reg_req_t                               regs_rxclass_req,
  output logic                                       rxclass_regs_rsp_valid,
  output ebt_reg_rsp_t                               rxclass_regs_rsp,
  // function table
  input  ebt_func_cfg_t                              fm_all_func_cfg       [NumFunc],
  // RSS shadow access and commit (ebt_rxclass_rss)
  output logic                                       tbl_wr_en,
  output logic                                       tbl_rd_en,
  output logic                                       tbl_ind,
  output logic             [         5:0]            tbl_word,
  output logic             [FuncIdxW-1:0]            tbl_func,
  output logic             [        31:0]            tbl_wdata,
  input  logic             [        31:0]            tbl_rdata,
  output logic                                       commit_en,
  output logic             [FuncIdxW-1:0]            commit_func,
  input  logic             [ NumFunc-1:0]            rss_hold,
  input  logic                                       commit_hold,
  input  logic             [ NumFunc-1:0]            rss_busy,
  input  logic             [ NumFunc-1:0]            rss_bank,
  // settings
  output logic             [ NumFunc-1:0]            rss_en,
  output logic             [ NumFunc-1:0][QID_W-1:0] defq,
  output logic                                       miss_to_pf,
  // filter commands
  output logic                                       cmd_start,
  output ebt_filt_op_e                               cmd_op,
  output ebt_filt_entry_t                            cmd_entry,
  input  logic                                       cmd_busy,
  input  ebt_filt_status_e                           cmd_status,
  input  logic             [        11:0]            cmd_slot,
  // filter misses of the ports this cycle
  input  logic             [NumPorts-1:0]            miss_pulse,
  // exact-match registers (rxclass -> rxem), one request outstanding
  output logic                                       rxclass_rxem_req_valid,
  output ebt_reg_req_t                               rxclass_rxem_req,
  input  logic                                       rxem_rxclass_rsp_valid,
  input  ebt_reg_rsp_t                               rxem_rxclass_rsp
);

  localparam int unsigned KeyEnd = 32'(RSS_KEY_OFS) + 4 * RSS_KEY_WORDS;
  localparam int unsigned IndEnd = 32'(RSS_IND_OFS) + 4 * (Cfg.rss_table / 2);

  typedef enum logic [1:0] {
    REG_IDLE    = 2'd0,
    REG_WAIT_RD = 2'd1,  // an RSS table read of the image answers next cycle
    REG_WAIT_EM = 2'd2   // an exact-match request is in rxem until its answer
  } reg_state_e;

  reg_state_e                  state_q;
  ebt_reg_req_t                req;
  logic                        req_accept;
  logic                        func_ok;
  logic                        is_key;
  logic                        is_ind;
  logic                        is_cmd_wr;
  logic                        is_commit;
  logic                        fn_flr;  // the request's function is in reset
  logic                        fn_hold;  // the request's function's RSS accesses wait
  logic                        em_is;  // an exact-match register: forwarded to rxem
  logic         [         3:0] key_word;
  logic         [         5:0] ind_word;
  logic         [FuncIdxW-1:0] fidx;
  logic         [        31:0] filt_mac_lo;
  logic         [        31:0] filt_mac_hi;
  logic         [        31:0] filt_map_lo;
  logic         [        31:0] filt_map_hi;
  logic         [        31:0] filt_misses;

  assign req = regs_rxclass_req;
  assign fidx = FuncIdxW'(req.func);
  assign func_ok = (32'(req.func) < NumFunc);
  assign is_key    = !req.pf && func_ok && (32'(req.addr) >= 32'(RSS_KEY_OFS)) &&
                     (32'(req.addr) < KeyEnd);
  assign is_ind    = !req.pf && func_ok && (32'(req.addr) >= 32'(RSS_IND_OFS)) &&
                     (32'(req.addr) < IndEnd);
  assign key_word = 4'((req.addr - RSS_KEY_OFS) >> 2);
  assign ind_word = 6'((req.addr - RSS_IND_OFS) >> 2);
  assign is_cmd_wr = req.pf && req.wr && (req.addr == FILT_CMD_OFS);
  assign is_commit = !req.pf && func_ok && req.wr && (req.addr == RSS_COMMIT_OFS);
  assign fn_flr = func_ok && fm_all_func_cfg[fidx].flr_active;
  assign fn_hold = func_ok && rss_hold[fidx];
  assign em_is = em_reg_hit(req.pf, req.addr);

  assign regs_rxclass_req_ready = (state_q == REG_IDLE) && !(is_cmd_wr && cmd_busy) &&
                                  !((is_key || is_ind || is_commit) && fn_hold) &&
                                  !(is_commit && commit_hold);
  assign req_accept = regs_rxclass_req_valid && regs_rxclass_req_ready;

  // ---------------------------------------------------------------------------------------
  // RSS shadow access and commit. Writes of a function in reset are answered and ignored,
  // so that its tables read zero after the reset's scrub whatever the writes' timing.
  // ---------------------------------------------------------------------------------------
  assign tbl_wr_en = req_accept && req.wr && (is_key || is_ind) && !fn_flr;
  assign tbl_rd_en = req_accept && !req.wr && (is_key || is_ind);
  assign tbl_ind = is_ind;
  assign tbl_word = is_ind ? ind_word : 6'(key_word);
  assign tbl_func = fidx;
  assign tbl_wdata = req.wdata;
  assign commit_en = req_accept && is_commit && req.wdata[0] && !fn_flr;
  assign commit_func = fidx;

  reg_state_e state_d;
  always_comb begin
    state_d = state_q;
    case (state_q)
      REG_IDLE: begin
        if (tbl_rd_en) state_d = REG_WAIT_RD;
        else if (req_accept && em_is) state_d = REG_WAIT_EM;
      end
      REG_WAIT_RD: state_d = REG_IDLE;
      REG_WAIT_EM: if (rxem_rxclass_rsp_valid) state_d = REG_IDLE;
      default:     state_d = REG_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REG_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Exact-match requests leave for rxem from registers, one at a time: the register target
  // accepts nothing while the request is in rxem.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxclass_rxem_req_valid <= 1'b0;
    end else begin
      rxclass_rxem_req_valid <= req_accept && em_is;
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept && em_is) begin
      rxclass_rxem_req <= req;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flop registers
  // ---------------------------------------------------------------------------------------
  logic wr_pf;
  logic wr_fn;
  assign wr_pf = req_accept && req.wr && req.pf;
  assign wr_fn = req_accept && req.wr && !req.pf;

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    logic sel;  // the request's function is this one
    assign sel = func_ok && (fidx == FuncIdxW'(unsigned'(f)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rss_en[f] <= 1'b0;
        defq[f]   <= '0;
      end else begin
        // RSS_CTRL is the function's own setting and is cleared while its reset lasts;
        // RX_DEFQ is the PF's assignment and survives the reset.
        if (fm_all_func_cfg[f].flr_active) begin
          rss_en[f] <= 1'b0;
        end else if (wr_fn && (req.addr == RSS_CTRL_OFS) && sel) begin
          rss_en[f] <= req.wdata[0];
        end
        if (wr_pf && (req.addr == RX_DEFQ_OFS) && sel) begin
          defq[f] <= req.wdata[QID_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_to_pf  <= RX_MISS_RESET;
      filt_mac_lo <= '0;
      filt_mac_hi <= '0;
      filt_map_lo <= '0;
      filt_map_hi <= '0;
    end else if (wr_pf) begin
      case (req.addr)
        RX_MISS_OFS:     miss_to_pf <= req.wdata[0];
        FILT_MAC_LO_OFS: filt_mac_lo <= req.wdata;
        FILT_MAC_HI_OFS: filt_mac_hi <= req.wdata & 32'h1FFF_FFFF;
        FILT_MAP_LO_OFS: filt_map_lo <= req.wdata;
        FILT_MAP_HI_OFS: filt_map_hi <= req.wdata;
        default:         ;
      endcase
    end
  end

  assign cmd_start            = req_accept && is_cmd_wr && (req.wdata[0] || req.wdata[1]);
  assign cmd_op               = req.wdata[0] ? FILT_OP_ADD : FILT_OP_DEL;
  assign cmd_entry.mac        = {filt_mac_hi[15:0], filt_mac_lo};
  assign cmd_entry.vlan_match = filt_mac_hi[28];
  assign cmd_entry.vlan_id    = filt_mac_hi[27:16];
  assign cmd_entry.func_map   = {filt_map_hi, filt_map_lo};

  // Frames that missed the filter, both ports in one cycle included (wraps at 2^32).
  logic [1:0] miss_now;
  always_comb begin
    miss_now = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      miss_now = miss_now + 2'(miss_pulse[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_misses <= '0;
    end else begin
      filt_misses <= filt_misses + 32'(miss_now);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------
  logic [31:0] rd_data;

  always_comb begin
    rd_data = '0;
    if (!req.pf) begin
      if ((req.addr == RSS_CTRL_OFS) && func_ok) begin
        rd_data = {31'd0, rss_en[fidx]};
      end else if ((req.addr == RSS_COMMIT_OFS) && func_ok) begin
        rd_data = {rss_busy[fidx], 22'd0, rss_bank[fidx], 8'd0};
      end
    end else begin
      case (req.addr)
        RX_DEFQ_OFS:     rd_data = func_ok ? 32'(defq[fidx]) : '0;
        RX_MISS_OFS:     rd_data = {31'd0, miss_to_pf};
        FILT_MAC_LO_OFS: rd_data = filt_mac_lo;
        FILT_MAC_HI_OFS: rd_data = filt_mac_hi;
        FILT_MAP_LO_OFS: rd_data = filt_map_lo;
        FILT_MAP_HI_OFS: rd_data = filt_map_hi;
        FILT_CMD_OFS:    rd_data = {cmd_busy, 13'd0, cmd_status, 4'd0, cmd_slot};
        FILT_MISSES_OFS: rd_data = filt_misses;
        default:         rd_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxclass_regs_rsp_valid <= 1'b0;
    end else begin
      rxclass_regs_rsp_valid <= (req_accept && !tbl_rd_en && !em_is) ||
                                (state_q == REG_WAIT_RD) ||
                                ((state_q == REG_WAIT_EM) && rxem_rxclass_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == REG_WAIT_RD) begin
      rxclass_regs_rsp.rdata <= tbl_rdata;
      rxclass_regs_rsp.err   <= 1'b0;
    end else if ((state_q == REG_WAIT_EM) && rxem_rxclass_rsp_valid) begin
      rxclass_regs_rsp <= rxem_rxclass_rsp;
    end else if (req_accept) begin
      rxclass_regs_rsp.rdata <= req.wr ? '0 : rd_data;
      rxclass_regs_rsp.err   <= 1'b0;
    end
  end

  logic unused_req;
  assign unused_req = ^{req.wstrb, req.wdata};

endmodule
