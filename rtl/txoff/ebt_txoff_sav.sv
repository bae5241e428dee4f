// ebt_txoff_sav: source address check table (allowed source MACs and VLAN IDs per function).
// Function: one ebt_sav_entry_t per function, stored in NumPorts + 1 copies of one RAM: one
//           copy per port for that port's lookups and one for the register target, so that
//           register reads never take a lookup slot. Register writes (0x8C0-0x8FF, on FSEL's
//           function) read the register copy, merge the 32-bit word and write the entry to
//           every copy in the same cycle. A flop bitmap marks the entries written since reset;
//           an unwritten entry reads zero (check disabled), so the RAMs need no clearing walk.
// Latency:  lookup request to sav_txoff_rsp: SAV_LAT (2) cycles, one lookup per cycle per
//           port, never stalled. Register request accepted to answer: 2 cycles; a write is
//           in the RAMs in the cycle of its answer, so lookups from the next cycle see it and
//           lookups up to the answer cycle see the old entry.
// Handshakes: regs_sav_req valid/ready, one request at a time (ready low while one is open);
//           sav_regs_rsp valid without ready. Lookups are requests without ready.
module ebt_txoff_sav
  import ebt_pkg::*;
  import ebt_regmap_pkg::*;
#(
  parameter  ebt_cfg_pkg::ebt_cfg_t Cfg      = ebt_cfg_pkg::CFG_DUAL,
  localparam int unsigned           NumPorts = Cfg.num_ports,
  localparam int unsigned           NumFunc  = Cfg.num_func
) (
  input  logic                        core_clk,
  input  logic                        core_rst_n,
  // register bus (0x8C0-0x8FF)
  input  logic                        regs_sav_req_valid,
  output logic                        regs_sav_req_ready,
  input  ebt_reg_req_t                regs_sav_req,
  output logic                        sav_regs_rsp_valid,
  output ebt_reg_rsp_t                sav_regs_rsp,
  // lookups, one per port
  input  logic                        txoff_sav_req_valid[NumPorts],
  input  logic           [FUNC_W-1:0] txoff_sav_req_func [NumPorts],
  output ebt_sav_entry_t              sav_txoff_rsp      [NumPorts]
);

  // ---------------------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FuncIdxW = ebt_cfg_pkg::idx_w(NumFunc);
  localparam int unsigned RamDepth = (NumFunc < 2) ? 2 : NumFunc;
  localparam int unsigned EntryW = $bits(ebt_sav_entry_t);
  // Copies of the table: one per port, then the register copy.
  localparam int unsigned NumCopies = NumPorts + 1;
  localparam int unsigned RegCopy = NumPorts;

  if (!ebt_cfg_pkg::cfg_ok(Cfg)) begin : g_bad_cfg
    $error("ebt_txoff_sav: inconsistent configuration");
  end
  if (SAV_LAT != 2) begin : g_bad_lat
    $error("ebt_txoff_sav: the lookup pipeline has two stages");
  end
  if ((REG_SAV_MAC_LO_COUNT != SAV_MACS) || (REG_SAV_MAC_HI_COUNT != SAV_MACS) ||
      (REG_SAV_VLAN_COUNT != SAV_VLANS)) begin : g_bad_map
    $error("ebt_txoff_sav: register map and entry disagree on the number of MACs or VLANs");
  end

  // ---------------------------------------------------------------------------------------
  // Register word of an entry: decode and merge
  // ---------------------------------------------------------------------------------------
  // Offset is one of the table's registers.
  function automatic logic sav_mapped(logic [REG_OFS_W-1:0] ofs);
    logic hit;
    hit = (ofs == REG_SAV_CTRL);
    for (int i = 0; i < SAV_MACS; i++) begin
      hit |= (ofs == REG_OFS_W'(REG_SAV_MAC_LO + i * REG_SAV_MAC_LO_STRIDE));
      hit |= (ofs == REG_OFS_W'(REG_SAV_MAC_HI + i * REG_SAV_MAC_HI_STRIDE));
    end
    for (int i = 0; i < SAV_VLANS; i++) begin
      hit |= (ofs == REG_OFS_W'(REG_SAV_VLAN + i * REG_SAV_VLAN_STRIDE));
    end
    return hit;
  endfunction

  // Register word at ofs of entry e; zero for an offset that is not a table register.
  function automatic logic [REG_DATA_W-1:0] sav_word(ebt_sav_entry_t e, logic [REG_OFS_W-1:0] ofs);
    logic [REG_DATA_W-1:0] w;
    w = '0;
    if (ofs == REG_SAV_CTRL) begin
      w[REG_SAV_CTRL_CHECK_LSB]    = e.enable;
      w[REG_SAV_CTRL_UNTAGGED_LSB] = e.untagged_ok;
    end
    for (int i = 0; i < SAV_MACS; i++) begin
      if (ofs == REG_OFS_W'(REG_SAV_MAC_LO + i * REG_SAV_MAC_LO_STRIDE)) begin
        w[REG_SAV_MAC_LO_MAC_LSB+:REG_SAV_MAC_LO_MAC_W] = e.mac[i][REG_SAV_MAC_LO_MAC_W-1:0];
      end
      if (ofs == REG_OFS_W'(REG_SAV_MAC_HI + i * REG_SAV_MAC_HI_STRIDE)) begin
        w[REG_SAV_MAC_HI_VALID_LSB]                     = e.mac_valid[i];
        w[REG_SAV_MAC_HI_MAC_LSB+:REG_SAV_MAC_HI_MAC_W] = e.mac[i][MAC_W-1:REG_SAV_MAC_LO_MAC_W];
      end
    end
    for (int i = 0; i < SAV_VLANS; i++) begin
      if (ofs == REG_OFS_W'(REG_SAV_VLAN + i * REG_SAV_VLAN_STRIDE)) begin
        w[REG_SAV_VLAN_VALID_LSB]                   = e.vlan_valid[i];
        w[REG_SAV_VLAN_VID_LSB+:REG_SAV_VLAN_VID_W] = e.vlan_id[i];
      end
    end
    return w;
  endfunction

  // Entry e with the register word at ofs replaced by d (strobes are treated as all ones).
  function automatic ebt_sav_entry_t sav_merge(ebt_sav_entry_t e, logic [REG_OFS_W-1:0] ofs,
                                               logic [REG_DATA_W-1:0] d);
    ebt_sav_entry_t m;
    m = e;
    if (ofs == REG_SAV_CTRL) begin
      m.enable      = d[REG_SAV_CTRL_CHECK_LSB];
      m.untagged_ok = d[REG_SAV_CTRL_UNTAGGED_LSB];
    end
    for (int i = 0; i < SAV_MACS; i++) begin
      if (ofs == REG_OFS_W'(REG_SAV_MAC_LO + i * REG_SAV_MAC_LO_STRIDE)) begin
        m.mac[i][REG_SAV_MAC_LO_MAC_W-1:0] = d[REG_SAV_MAC_LO_MAC_LSB+:REG_SAV_MAC_LO_MAC_W];
      end
      if (ofs == REG_OFS_W'(REG_SAV_MAC_HI + i * REG_SAV_MAC_HI_STRIDE)) begin
        m.mac_valid[i]                         = d[REG_SAV_MAC_HI_VALID_LSB];
        m.mac[i][MAC_W-1:REG_SAV_MAC_LO_MAC_W] = d[REG_SAV_MAC_HI_MAC_LSB+:REG_SAV_MAC_HI_MAC_W];
      end
    end
    for (int i = 0; i < SAV_VLANS; i++) begin
      if (ofs == REG_OFS_W'(REG_SAV_VLAN + i * REG_SAV_VLAN_STRIDE)) begin
        m.vlan_valid[i] = d[REG_SAV_VLAN_VALID_LSB];
        m.vlan_id[i]    = d[REG_SAV_VLAN_VID_LSB+:REG_SAV_VLAN_VID_W];
      end
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Written-entry bitmap (control state): an entry never written since reset reads zero
  // ---------------------------------------------------------------------------------------
  logic           [ NumFunc-1:0] entry_written;
  logic                          tbl_wr_en_s2;
  logic           [FuncIdxW-1:0] tbl_wr_func_s2;
  ebt_sav_entry_t                tbl_wr_data_s2;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      entry_written <= '0;
    end else if (tbl_wr_en_s2) begin
      entry_written[tbl_wr_func_s2] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Table copies. Every copy is written in the same cycle with the same entry. A read of the
  // entry written in the same cycle returns the old entry (RAM rule); the bitmap read in
  // that cycle is also the old one, so both halves of a lookup agree.
  // ---------------------------------------------------------------------------------------
  logic                rd_en     [NumCopies];
  logic [FuncIdxW-1:0] rd_func   [NumCopies];
  logic [  EntryW-1:0] rd_data_s1[NumCopies];

  for (genvar c = 0; c < NumCopies; c++) begin : g_copy
    ebt_ram_1r1w #(
      .Width(EntryW),
      .Depth(RamDepth)
    ) u_ram (
      .clk    (core_clk),
      .wr_en  (tbl_wr_en_s2),
      .wr_addr(tbl_wr_func_s2),
      .wr_data(tbl_wr_data_s2),
      .rd_en  (rd_en[c]),
      .rd_addr(rd_func[c]),
      .rd_data(rd_data_s1[c])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Lookups: s0 request (RAM read, bitmap sampled), s1 RAM data, s2 response register
  // ---------------------------------------------------------------------------------------
  logic lk_valid_s1  [NumPorts];
  logic lk_written_s1[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign rd_en[p]   = txoff_sav_req_valid[p];
    assign rd_func[p] = txoff_sav_req_func[p][FuncIdxW-1:0];

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        lk_valid_s1[p] <= 1'b0;
      end else begin
        lk_valid_s1[p] <= txoff_sav_req_valid[p];
      end
    end

    always_ff @(posedge core_clk) begin
      if (txoff_sav_req_valid[p]) begin
        lk_written_s1[p] <= entry_written[rd_func[p]];
      end
    end

    // The response holds between lookups.
    always_ff @(posedge core_clk) begin
      if (lk_valid_s1[p]) begin
        sav_txoff_rsp[p] <= lk_written_s1[p] ? ebt_sav_entry_t'(rd_data_s1[p]) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register target: s0 accept (register copy read), s1 merge or select, s2 write and answer
  // ---------------------------------------------------------------------------------------
  logic                            reg_take_s0;
  logic                            reg_valid_s1;
  logic                            reg_wr_s1;
  logic                            reg_written_s1;
  logic           [  FuncIdxW-1:0] reg_func_s1;
  logic           [ REG_OFS_W-1:0] reg_ofs_s1;
  logic           [REG_DATA_W-1:0] reg_wdata_s1;
  ebt_sav_entry_t                  reg_old_s1;
  logic                            rsp_valid_s2;
  logic           [REG_DATA_W-1:0] rsp_rdata_s2;

  // One request at a time: a request in s1 or s2 holds the next one, so a request always
  // reads the register copy after the previous write has reached it.
  assign regs_sav_req_ready = !reg_valid_s1 && !rsp_valid_s2;
  assign reg_take_s0        = regs_sav_req_valid && regs_sav_req_ready;
  assign rd_en[RegCopy]     = reg_take_s0;
  assign rd_func[RegCopy]   = regs_sav_req.func[FuncIdxW-1:0];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reg_valid_s1 <= 1'b0;
      rsp_valid_s2 <= 1'b0;
      tbl_wr_en_s2 <= 1'b0;
    end else begin
      reg_valid_s1 <= reg_take_s0;
      rsp_valid_s2 <= reg_valid_s1;
      tbl_wr_en_s2 <= reg_valid_s1 && reg_wr_s1 && sav_mapped(reg_ofs_s1);
    end
  end

  always_ff @(posedge core_clk) begin
    if (reg_take_s0) begin
      reg_wr_s1      <= regs_sav_req.wr;
      reg_func_s1    <= regs_sav_req.func[FuncIdxW-1:0];
      reg_ofs_s1     <= regs_sav_req.addr;
      reg_wdata_s1   <= regs_sav_req.wdata;
      reg_written_s1 <= entry_written[regs_sav_req.func[FuncIdxW-1:0]];
    end
  end

  assign reg_old_s1 = reg_written_s1 ? ebt_sav_entry_t'(rd_data_s1[RegCopy]) : '0;

  always_ff @(posedge core_clk) begin
    if (reg_valid_s1) begin
      tbl_wr_func_s2 <= reg_func_s1;
      tbl_wr_data_s2 <= sav_merge(reg_old_s1, reg_ofs_s1, reg_wdata_s1);
      rsp_rdata_s2   <= reg_wr_s1 ? '0 : sav_word(reg_old_s1, reg_ofs_s1);
    end
  end

  assign sav_regs_rsp_valid = rsp_valid_s2;
  assign sav_regs_rsp.rdata = rsp_rdata_s2;
  assign sav_regs_rsp.err   = 1'b0;

  // The request's PF flag (always set for this range), strobes and the upper function bits
  // are not used; lookups of the upper function bits likewise.
  logic unused_bits;
  always_comb begin
    unused_bits = ^{regs_sav_req.pf, regs_sav_req.wstrb, regs_sav_req.func};
    for (int p = 0; p < NumPorts; p++) begin
      unused_bits ^= ^txoff_sav_req_func[p];
    end
  end

endmodule
