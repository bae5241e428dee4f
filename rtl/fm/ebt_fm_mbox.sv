// ebt_fm_mbox: mailboxes of the function manager, 16 words each way per function.
// Function: the words live in one ebt_ram_1rw, address {function, direction, word}; the
//           "up" direction is function to PF (function's MBOX_OUT, PF's MBOX_PF_IN), "down"
//           is PF to function (PF's MBOX_PF_OUT, function's MBOX_IN). A send sets the
//           direction's valid bit (sender's busy, receiver's incoming valid) and makes an
//           event MSI pending for the receiver (the PF for up, the function for down); the
//           receiver's acknowledge clears it. While a direction is valid its words are
//           read-only, so the receiver reads the message as sent. A walk writes zero into
//           the words, one per cycle, while ebt_fm holds register requests back (scrub_busy):
//           after reset every word (NumFunc x 32 cycles), after a function scrub pulse
//           (function-level reset) the function's 32, whose valid bits the pulse clears.
// Latency:  the RAM is read in the cycle a request arrives, so its data is there in the
//           request stage s0 of ebt_fm; control and word reads answer with ebt_fm's others.
//           Scrub pulse to scrub_done: 33 cycles; the walk after reset: NumFunc x 32 cycles.
// Handshakes: none of its own: follows ebt_fm's request stream (one request per cycle).
module ebt_fm_mbox
  import ebt_pkg::*;
  import ebt_regmap_pkg::*;
#(
  parameter  int unsigned NumFunc  = 64,
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc)
) (
  input  logic                        core_clk,
  input  logic                        core_rst_n,
  // register request as it arrives, and the same request one cycle later (stage s0)
  input  logic                        regs_fm_req_valid,
  input  ebt_reg_req_t                regs_fm_req,
  input  logic                        req_valid_s0,
  input  ebt_reg_req_t                req_s0,
  // read data of a mailbox word or control register in s0 (zero otherwise)
  output logic         [        31:0] mbox_rdata_s0,
  // event MSI for the receiver of a send
  output logic                        mbox_msi_valid,
  output logic         [FuncIdxW-1:0] mbox_msi_func,
  // function scrub: pulse, walk in progress (no request may arrive), walk finished (pulse)
  input  logic                        scrub_valid,
  input  logic         [FuncIdxW-1:0] scrub_func,
  output logic                        scrub_busy,
  output logic                        scrub_done
);

  localparam int unsigned WordW = $clog2(REG_MBOX_OUT_COUNT);
  localparam int unsigned Depth = NumFunc * 2 * REG_MBOX_OUT_COUNT;
  localparam int unsigned BlkLsb = WordW + 2;
  localparam int unsigned BlkW = REG_OFS_W - BlkLsb;
  // 16-word blocks of the offset space holding each mailbox.
  localparam logic [BlkW-1:0] BlkMboxOut = REG_MBOX_OUT[REG_OFS_W-1:BlkLsb];
  localparam logic [BlkW-1:0] BlkMboxIn = REG_MBOX_IN[REG_OFS_W-1:BlkLsb];
  localparam logic [BlkW-1:0] BlkMboxPfOut = REG_MBOX_PF_OUT[REG_OFS_W-1:BlkLsb];
  localparam logic [BlkW-1:0] BlkMboxPfIn = REG_MBOX_PF_IN[REG_OFS_W-1:BlkLsb];
  localparam logic DirUp = 1'b0;
  localparam logic DirDown = 1'b1;

  if (REG_MBOX_OUT_COUNT != 16 || REG_MBOX_IN_COUNT != 16 || REG_MBOX_PF_OUT_COUNT != 16
      || REG_MBOX_PF_IN_COUNT != 16) begin : g_bad_words
    $error("ebt_fm_mbox: mailboxes of 16 words");
  end


  // ---------------------------------------------------------------------------------------
  // Valid bits per function and direction
  // ---------------------------------------------------------------------------------------
  logic [ NumFunc-1:0] up_valid;
  logic [ NumFunc-1:0] down_valid;

  // Control writes in s0.
  logic                fn_ctrl_wr_s0;
  logic                pf_ctrl_wr_s0;
  logic [FuncIdxW-1:0] func_s0;
  logic                up_send_s0;
  logic                up_ack_s0;
  logic                down_send_s0;
  logic                down_ack_s0;

  assign func_s0 = req_s0.func[FuncIdxW-1:0];
  assign fn_ctrl_wr_s0 = req_valid_s0 && req_s0.wr && (req_s0.addr == REG_MBOX_CTRL);
  assign pf_ctrl_wr_s0 = req_valid_s0 && req_s0.wr && (req_s0.addr == REG_MBOX_PF_CTRL);
  assign up_send_s0 = fn_ctrl_wr_s0 && req_s0.wdata[REG_MBOX_CTRL_SEND_LSB] && !up_valid[func_s0];
  assign down_ack_s0 = fn_ctrl_wr_s0 && req_s0.wdata[REG_MBOX_CTRL_IN_ACK_LSB];
  assign down_send_s0  = pf_ctrl_wr_s0 && req_s0.wdata[REG_MBOX_PF_CTRL_SEND_LSB]
                         && !down_valid[func_s0];
  assign up_ack_s0 = pf_ctrl_wr_s0 && req_s0.wdata[REG_MBOX_PF_CTRL_IN_ACK_LSB];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      up_valid   <= '0;
      down_valid <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (scrub_valid && (scrub_func == FuncIdxW'(f))) begin
          up_valid[f]   <= 1'b0;
          down_valid[f] <= 1'b0;
        end else if (func_s0 == FuncIdxW'(f)) begin
          if (up_send_s0) begin
            up_valid[f] <= 1'b1;
          end else if (up_ack_s0) begin
            up_valid[f] <= 1'b0;
          end
          if (down_send_s0) begin
            down_valid[f] <= 1'b1;
          end else if (down_ack_s0) begin
            down_valid[f] <= 1'b0;
          end
        end
      end
    end
  end

  // The receiver of a send: the PF (function 0) for up, the function for down.
  assign mbox_msi_valid = up_send_s0 || down_send_s0;
  assign mbox_msi_func  = up_send_s0 ? '0 : func_s0;

  // ---------------------------------------------------------------------------------------
  // Word RAM, accessed as the request arrives
  // ---------------------------------------------------------------------------------------
  logic                     in_fn_out;
  logic                     in_fn_in;
  logic                     in_pf_out;
  logic                     in_pf_in;
  logic                     in_dir;
  logic                     in_hit;
  logic                     in_we;
  logic [     FuncIdxW-1:0] in_func;
  logic                     dir_busy;
  logic [             31:0] ram_rdata;
  logic [$clog2(Depth)-1:0] ram_addr;
  logic [         BlkW-1:0] in_blk;

  assign in_blk    = regs_fm_req.addr[REG_OFS_W-1:BlkLsb];
  assign in_func   = regs_fm_req.func[FuncIdxW-1:0];
  assign in_fn_out = !regs_fm_req.pf && (in_blk == BlkMboxOut);
  assign in_fn_in  = !regs_fm_req.pf && (in_blk == BlkMboxIn);
  assign in_pf_out = regs_fm_req.pf && (in_blk == BlkMboxPfOut);
  assign in_pf_in  = regs_fm_req.pf && (in_blk == BlkMboxPfIn);
  assign in_dir    = (in_fn_in || in_pf_out) ? DirDown : DirUp;
  assign in_hit    = regs_fm_req_valid && (in_fn_out || in_fn_in || in_pf_out || in_pf_in);

  // A direction is read-only while its message waits. The request in s0 may be a send or an
  // acknowledge of the same function: use the valid bit it leaves behind.
  logic up_next_s0;
  logic down_next_s0;

  assign up_next_s0   = up_send_s0 || (up_valid[func_s0] && !up_ack_s0);
  assign down_next_s0 = down_send_s0 || (down_valid[func_s0] && !down_ack_s0);

  always_comb begin
    if (in_dir == DirUp) begin
      dir_busy = (func_s0 == in_func) ? up_next_s0 : up_valid[in_func];
    end else begin
      dir_busy = (func_s0 == in_func) ? down_next_s0 : down_valid[in_func];
    end
  end

  assign in_we    = regs_fm_req.wr && (in_fn_out || in_pf_out) && !dir_busy;
  assign ram_addr = {in_func, in_dir, regs_fm_req.addr[WordW+1:2]};

  // Walk: {direction, word} counts 0..31 for function scrub_fq. A scrub's walk starts the
  // cycle after the pulse (a request taken in the pulse's cycle has read the RAM already)
  // and covers the scrubbed function. The clear walk after reset (init_run) starts at
  // function 0 and goes on through every function; no request and no scrub pulse can come
  // meanwhile (ebt_fm holds the requests, and a function-level reset starts by one).
  logic [     WordW:0] scrub_idx;
  logic [FuncIdxW-1:0] scrub_fq;
  logic                init_run;
  logic                walk_fn_end;
  logic                walk_end;

  assign walk_fn_end = scrub_busy && (scrub_idx == '1);
  assign walk_end    = walk_fn_end && (!init_run || (scrub_fq == FuncIdxW'(NumFunc - 1)));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scrub_busy <= 1'b1;
      init_run   <= 1'b1;
      scrub_idx  <= '0;
      scrub_fq   <= '0;
    end else if (scrub_valid) begin
      scrub_busy <= 1'b1;
      scrub_idx  <= '0;
      scrub_fq   <= scrub_func;
    end else if (scrub_busy) begin
      scrub_idx <= scrub_idx + 1'b1;
      if (walk_end) begin
        scrub_busy <= 1'b0;
        init_run   <= 1'b0;
      end else if (walk_fn_end) begin
        scrub_fq <= scrub_fq + 1'b1;
      end
    end
  end

  // Only a scrub's walk is answered; the clear walk after reset is not.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scrub_done <= 1'b0;
    end else begin
      scrub_done <= walk_fn_end && !init_run;
    end
  end

  ebt_ram_1rw #(
    .Width(32),
    .Depth(Depth)
  ) u_ram (
    .clk      (core_clk),
    .ram_en   (scrub_busy || (in_hit && (in_we || !regs_fm_req.wr))),
    .ram_we   (scrub_busy || in_we),
    .ram_addr (scrub_busy ? {scrub_fq, scrub_idx} : ram_addr),
    .ram_wdata(scrub_busy ? '0 : regs_fm_req.wdata),
    .ram_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Read data in s0
  // ---------------------------------------------------------------------------------------
  logic word_rd_s0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      word_rd_s0 <= 1'b0;
    end else begin
      word_rd_s0 <= in_hit && !regs_fm_req.wr;
    end
  end

  always_comb begin
    mbox_rdata_s0 = '0;
    if (word_rd_s0) begin
      mbox_rdata_s0 = ram_rdata;
    end else if (!req_s0.wr) begin
      case (req_s0.addr)
        REG_FN_STATUS: begin
          mbox_rdata_s0[REG_FN_STATUS_MBOX_IN_VALID_LSB] = down_valid[func_s0];
        end
        REG_MBOX_CTRL: begin
          mbox_rdata_s0[REG_MBOX_CTRL_OUT_BUSY_LSB] = up_valid[func_s0];
          mbox_rdata_s0[REG_MBOX_CTRL_IN_VALID_LSB] = down_valid[func_s0];
        end
        REG_MBOX_PF_CTRL: begin
          mbox_rdata_s0[REG_MBOX_PF_CTRL_OUT_BUSY_LSB] = down_valid[func_s0];
          mbox_rdata_s0[REG_MBOX_PF_CTRL_IN_VALID_LSB] = up_valid[func_s0];
        end
        REG_MBOX_PF_PEND_LO: begin
          for (int f = 0; f < NumFunc && f < 32; f++) begin
            mbox_rdata_s0[f] = up_valid[f];
          end
        end
        REG_MBOX_PF_PEND_HI: begin
          for (int f = 32; f < NumFunc; f++) begin
            mbox_rdata_s0[f-32] = up_valid[f];
          end
        end
        default: ;
      endcase
    end
  end

  // Request fields the mailboxes do not use; function bits above the table width.
  logic unused_req;
  assign unused_req = ^{regs_fm_req.wstrb, regs_fm_req.func, req_s0.pf, req_s0.wstrb,
                        req_s0.func, req_s0.wdata};

endmodule
