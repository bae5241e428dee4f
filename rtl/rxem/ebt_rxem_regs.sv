// ebt_rxem_regs: register target of the exact-match table (requests forwarded by rxclass).
// Function: the operand RAM (16 words per function: EM_KEY_SRC[0..3], EM_KEY_DST[0..3],
//           EM_KEY_PORT, EM_KEY_TYPE, EM_KEY_VNI, EM_ACT, EM_MARK, EM_COUNT), EM_CMD (busy,
//           status and slot per function), EM_QUOTA and EM_USED (FSEL). An EM_CMD write loads
//           the page's 13 operand words into a command record, hands it to ebt_rxem_table,
//           writes the results (EM_ACT, EM_MARK of a query, EM_COUNT of a counter read) into
//           the page's words and sets the page's status. A valid bit per word, cleared by
//           the block's reset and the function's reset, makes an unwritten word read zero.
// Latency:  a request is held from the cycle after its req_valid pulse and taken when it may
//           proceed; a flop read or any write is answered one cycle after it is taken, an
//           operand read two cycles after. A command: 14 cycles of load, the table, up to
//           two cycles of results.
// Handshakes: req_valid pulse, at most one request outstanding (the next only after the
//           answer); rsp_valid pulse, one per request, in order. A held EM_CMD write waits
//           while a command is in progress, an operand access while the loader uses the
//           RAM. Table: cmd valid/ready, cmd_done.
module ebt_rxem_regs
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxem_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumFunc  = Cfg.num_func,
  localparam int unsigned FuncIdxW = idx_w(NumFunc)
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  // register requests (rxclass -> rxem) and their answers
  input  logic                                      req_valid,
  input  ebt_reg_req_t                              req_in,
  output logic                                      rsp_valid,
  output ebt_reg_rsp_t                              rsp,
  // exact-match table
  output logic                                      cmd_valid,
  input  logic                                      cmd_ready,
  output ebt_em_cmd_t                               cmd,
  input  logic                                      cmd_done,
  input  ebt_em_rsp_t                               cmd_rsp,
  output logic         [NumFunc-1:0][EM_USED_W-1:0] quota,
  input  logic         [NumFunc-1:0][EM_USED_W-1:0] used,
  // function-level reset
  input  logic         [NumFunc-1:0]                flr_active
);

  localparam int unsigned OpWords = 13;  // operand words loaded by a command
  localparam int unsigned NumWords = 14;  // operand words and EM_COUNT
  localparam logic [3:0] WordAct = 4'd11;
  localparam logic [3:0] WordMark = 4'd12;
  localparam logic [3:0] WordCount = 4'd13;
  localparam logic [REG_OFS_W-1:0] OfsFirst = EM_OFS_FIRST;
  localparam logic [REG_OFS_W-1:0] OfsCmd = EM_OFS_CMD;
  localparam logic [REG_OFS_W-1:0] OfsCount = EM_OFS_COUNT;
  localparam logic [REG_OFS_W-1:0] OfsQuota = EM_OFS_QUOTA;
  localparam logic [REG_OFS_W-1:0] OfsUsed = EM_OFS_USED;

  if (NumFunc > (1 << EM_FUNC_W)) begin : g_bad_func
    $error("ebt_rxem_regs: too many functions for the owner field");
  end
  if (32'(OfsCount) != 32'(OfsFirst) + 4 * 14 || 32'(OfsCmd) != 32'(OfsFirst) + 4 * 13)
  begin : g_bad_map
    $error("ebt_rxem_regs: EM_* offsets do not follow the operand layout");
  end

  // ---------------------------------------------------------------------------------------
  // Held request and decode
  // ---------------------------------------------------------------------------------------
  // The request is registered at the unit's input and decoded from that register; it is
  // taken (em_accept) in the first cycle in which it may proceed.
  ebt_reg_req_t                req;
  logic                        req_pend;
  logic                        is_em;  // the request is one of the exact-match registers
  logic                        is_em_ram;  // an operand word access
  logic                        em_ready;
  logic                        em_accept;
  logic         [        31:0] em_rd_data;  // flop registers
  logic         [        31:0] em_ram_rdata;  // operand word read
  logic         [FuncIdxW-1:0] fidx;
  logic                        func_ok;
  logic                        is_op_word;  // EM_KEY_*, EM_ACT, EM_MARK
  logic                        is_cmd;
  logic                        is_count;
  logic         [         3:0] req_word;

  assign fidx = FuncIdxW'(req.func);
  assign func_ok = (32'(req.func) < NumFunc);
  assign is_op_word = !req.pf && func_ok && (req.addr >= OfsFirst) && (req.addr < OfsCmd);
  assign is_cmd = !req.pf && func_ok && (req.addr == OfsCmd);
  assign is_count = !req.pf && func_ok && (req.addr == OfsCount);
  assign is_em_ram = is_op_word || is_count;
  assign is_em      = is_em_ram || is_cmd || (req.pf && ((req.addr == OfsQuota) ||
                                                         (req.addr == OfsUsed)));
  assign req_word = is_count ? WordCount : 4'((req.addr - OfsFirst) >> 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pend <= 1'b0;
    end else if (req_valid) begin
      req_pend <= 1'b1;
    end else if (em_accept) begin
      req_pend <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      req <= req_in;
    end
  end

  assign em_accept = req_pend && em_ready;

  // ---------------------------------------------------------------------------------------
  // Command loader
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LD_IDLE  = 3'd0,
    LD_LOAD  = 3'd1,  // operand words read, one per cycle
    LD_ISSUE = 3'd2,  // command record to the table
    LD_WAIT  = 3'd3,  // table running the command
    LD_WB    = 3'd4   // results written into the page's words
  } ld_state_e;

  ld_state_e                         ld_q;
  logic        [          3:0]       ld_cnt_q;  // word read (LD_LOAD) or written (LD_WB)
  logic                              ld_cap_q;  // the word read last cycle is captured now
  logic        [          3:0]       ld_cap_word_q;
  logic        [  OpWords-1:0][31:0] op_q;
  logic        [ FuncIdxW-1:0]       iss_q;  // issuing page's function
  ebt_em_op_e                        op_kind_q;
  logic        [EM_FUNC_W-1:0]       owner_q;
  logic        [EM_SLOT_W-1:0]       slot_q;
  ebt_em_rsp_t                       rsp_q;
  logic                              wb_any;  // the command has results to write
  logic        [          3:0]       wb_last;
  logic                              cmd_start;
  logic                              in_prog;

  assign in_prog = (ld_q != LD_IDLE);
  assign cmd_start = em_accept && is_cmd && req.wr && !flr_active[fidx] &&
                     (req.wdata[30:28] >= 3'(EM_OP_ADD)) && (req.wdata[30:28] <= 3'(EM_OP_COUNT));

  assign wb_any = (rsp_q.status == EM_ST_DONE) &&
                  ((op_kind_q == EM_OP_QUERY) || (op_kind_q == EM_OP_COUNT));
  assign wb_last = (op_kind_q == EM_OP_QUERY) ? WordMark : WordCount;

  ld_state_e ld_d;
  always_comb begin
    ld_d = ld_q;
    case (ld_q)
      LD_IDLE:  if (cmd_start) ld_d = LD_LOAD;
      LD_LOAD:  if (ld_cnt_q == 4'(OpWords - 1)) ld_d = LD_ISSUE;
      LD_ISSUE: if (cmd_ready && !ld_cap_q) ld_d = LD_WAIT;
      LD_WAIT:  if (cmd_done) ld_d = LD_WB;
      LD_WB:    if (!wb_any || (ld_cnt_q == wb_last)) ld_d = LD_IDLE;
      default:  ld_d = LD_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_q     <= LD_IDLE;
      ld_cnt_q <= '0;
      ld_cap_q <= 1'b0;
    end else begin
      ld_q     <= ld_d;
      ld_cap_q <= (ld_q == LD_LOAD);
      if (cmd_start) begin
        ld_cnt_q <= '0;
      end else if (ld_q == LD_LOAD) begin
        ld_cnt_q <= ld_cnt_q + 1'b1;
      end else if ((ld_q == LD_WAIT) && cmd_done) begin
        ld_cnt_q <= (op_kind_q == EM_OP_QUERY) ? WordAct : WordCount;
      end else if (ld_q == LD_WB) begin
        ld_cnt_q <= ld_cnt_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_start) begin
      iss_q     <= fidx;
      op_kind_q <= ebt_em_op_e'(req.wdata[30:28]);
      owner_q   <= (fidx == '0) ? req.wdata[25:20] : EM_FUNC_W'(fidx);
      slot_q    <= req.wdata[EM_SLOT_W-1:0];
    end
    if (ld_q == LD_LOAD) begin
      ld_cap_word_q <= ld_cnt_q;
    end
    if (ld_cap_q) begin
      op_q[ld_cap_word_q] <= em_ram_rdata;
    end
    if (cmd_done) begin
      rsp_q <= cmd_rsp;
    end
  end

  // The command record from the operand words.
  always_comb begin
    cmd               = '0;
    cmd.op            = op_kind_q;
    cmd.func          = owner_q;
    cmd.pf            = (iss_q == '0);
    cmd.key.src_ip    = {op_q[3], op_q[2], op_q[1], op_q[0]};
    cmd.key.dst_ip    = {op_q[7], op_q[6], op_q[5], op_q[4]};
    cmd.key.src_port  = op_q[8][31:16];
    cmd.key.dst_port  = op_q[8][15:0];
    cmd.key.tunnel    = op_q[9][8];
    cmd.key.l4_type   = op_q[9][7:4];
    cmd.key.l3_type   = op_q[9][1:0];
    cmd.key.vni       = op_q[10][EM_VNI_W-1:0];
    cmd.act.act_type  = ebt_em_act_type_e'(op_q[11][1:0]);
    cmd.act.rel_queue = op_q[11][16+:QID_W];
    cmd.act.mark      = op_q[12];
    cmd.slot          = slot_q;
  end

  assign cmd_valid = (ld_q == LD_ISSUE) && !ld_cap_q;

  // Result words: EM_ACT and EM_MARK of a query, EM_COUNT of a counter read.
  logic [31:0] wb_data;
  always_comb begin
    wb_data = rsp_q.count;
    if (ld_cnt_q == WordAct) begin
      wb_data = {6'd0, rsp_q.act.rel_queue, 14'd0, 2'(rsp_q.act.act_type)};
    end else if (ld_cnt_q == WordMark) begin
      wb_data = rsp_q.act.mark;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Operand RAM: the loader first, then the register bus
  // ---------------------------------------------------------------------------------------
  logic                  bus_ram;
  logic                  bus_wr_valid;  // a bus write of an operand word
  logic                  wb_wr;  // a result write
  logic                  ram_en;
  logic                  ram_we;
  logic [FuncIdxW+4-1:0] ram_addr;
  logic [          31:0] ram_wdata;
  logic [          31:0] ram_rdata;

  assign bus_ram      = em_accept && is_em_ram && !(req.wr && flr_active[fidx]);
  assign bus_wr_valid = bus_ram && req.wr;
  assign wb_wr        = (ld_q == LD_WB) && wb_any;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {fidx, req_word};
    ram_wdata = req.wdata;
    if (ld_q == LD_LOAD) begin
      ram_en   = 1'b1;
      ram_addr = {iss_q, ld_cnt_q};
    end else if (wb_wr) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = {iss_q, ld_cnt_q};
      ram_wdata = wb_data;
    end else if (bus_ram) begin
      ram_en = 1'b1;
      ram_we = req.wr;
    end
  end

  ebt_ram_1rw #(
    .Width(32),
    .Depth(NumFunc * 16)
  ) u_op_ram (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
  );

  // Word valid bits: a word not written since the block's reset or the function's reset
  // reads zero, so neither reset has to write the RAM.
  logic [NumFunc-1:0][NumWords-1:0] word_valid;

  for (genvar f = 0; f < NumFunc; f++) begin : g_valid
    for (genvar w = 0; w < NumWords; w++) begin : g_word
      logic bus_sel;
      logic wb_sel;
      assign bus_sel = bus_wr_valid && (fidx == FuncIdxW'(unsigned'(f))) &&
                       (req_word == 4'(unsigned'(w)));
      assign wb_sel = wb_wr && (iss_q == FuncIdxW'(unsigned'(f))) && (ld_cnt_q == 4'(unsigned'(w)));
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_valid[f][w] <= 1'b0;
        end else if (flr_active[f]) begin
          word_valid[f][w] <= 1'b0;
        end else if (bus_sel || wb_sel) begin
          word_valid[f][w] <= 1'b1;
        end
      end
    end
  end

  // The valid bit of the word read, sampled with the read.
  logic rd_valid_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (ram_en && !ram_we) begin
      rd_valid_q <= word_valid[ram_addr[FuncIdxW+4-1:4]][ram_addr[3:0]];
    end
  end

  assign em_ram_rdata = rd_valid_q ? ram_rdata : '0;

  // An operand access waits while the loader uses the RAM (load, results); an EM_CMD write
  // waits while a command is in progress.
  assign em_ready = is_em_ram ? !((ld_q == LD_LOAD) || (ld_q == LD_WB)) :
                    (is_cmd && req.wr) ? !in_prog : 1'b1;

  // ---------------------------------------------------------------------------------------
  // Per-function status, slot and busy; quotas
  // ---------------------------------------------------------------------------------------
  logic [NumFunc-1:0]                busy_q;
  logic [NumFunc-1:0][          2:0] status_q;
  logic [NumFunc-1:0][EM_SLOT_W-1:0] slot_last_q;
  logic                              cmd_end;

  assign cmd_end = (ld_q == LD_WB) && (ld_d == LD_IDLE);

  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    logic is_iss;
    logic sel;
    assign is_iss = (iss_q == FuncIdxW'(unsigned'(f)));
    assign sel    = func_ok && (fidx == FuncIdxW'(unsigned'(f)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[f]      <= 1'b0;
        status_q[f]    <= '0;
        slot_last_q[f] <= '0;
        quota[f]       <= '0;
      end else begin
        if (flr_active[f]) begin
          busy_q[f]      <= 1'b0;
          status_q[f]    <= '0;
          slot_last_q[f] <= '0;
        end else if (cmd_start && sel) begin
          busy_q[f] <= 1'b1;
        end else if (cmd_end && is_iss) begin
          busy_q[f]      <= 1'b0;
          status_q[f]    <= 3'(rsp_q.status);
          slot_last_q[f] <= rsp_q.slot;
        end
        if (em_accept && req.wr && req.pf && (req.addr == OfsQuota) && sel) begin
          quota[f] <= req.wdata[EM_USED_W-1:0];
        end
      end
    end
  end

  always_comb begin
    em_rd_data = '0;
    if (is_cmd) begin
      em_rd_data = {busy_q[fidx], 12'd0, status_q[fidx], 4'd0, slot_last_q[fidx]};
    end else if (req.pf && func_ok && (req.addr == OfsQuota)) begin
      em_rd_data = 32'(quota[fidx]);
    end else if (req.pf && func_ok && (req.addr == OfsUsed)) begin
      em_rd_data = 32'(used[fidx]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Answers: a flop read or a write one cycle after it is taken, an operand read (the RAM
  // word in the cycle after it is taken) two cycles after. A forwarded request that is not
  // an exact-match register of a function in range reads zero.
  // ---------------------------------------------------------------------------------------
  logic        ram_rd_q;  // an operand read was taken last cycle
  logic [31:0] rsp_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_rd_q  <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      ram_rd_q  <= em_accept && is_em_ram && !req.wr;
      rsp_valid <= (em_accept && !(is_em_ram && !req.wr)) || ram_rd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_rd_q) begin
      rsp_rdata <= em_ram_rdata;
    end else if (em_accept) begin
      rsp_rdata <= (req.wr || !is_em) ? '0 : em_rd_data;
    end
  end

  assign rsp.rdata = rsp_rdata;
  assign rsp.err   = 1'b0;

  // Byte strobes are treated as 0xF (register page).
  logic unused_wstrb;
  assign unused_wstrb = ^req.wstrb;

endmodule
