// ebt_rxclass_filt: MAC/VLAN filter state and the add/delete command engine.
// Function: holds the valid bits of the hashed filter (flops), the overflow CAM entries
//           (flops) and the command copy of the set RAM. A command reads the set of its MAC,
//           compares every way and CAM slot, then: add updates a matching entry's function
//           map in place, else takes the first free way (priority encoder), else the first
//           free CAM slot, else reports full; delete clears the matching entry or reports not
//           found. The set RAM write goes to every lookup copy at the same edge.
// Latency:  cmd_busy for four cycles after cmd_start (read, compare, decide, write).
// Handshakes: cmd_start is taken only while cmd_busy is low (the register block holds a
//           command write until then); status and slot are valid while cmd_busy is low.
module ebt_rxclass_filt
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxclass_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg  = CFG_DUAL,
  localparam int unsigned Ways = Cfg.filt_ways,
  localparam int unsigned Sets = Cfg.filt_hashed / Cfg.filt_ways,
  localparam int unsigned SetW = idx_w(Sets),
  localparam int unsigned CamN = Cfg.filt_cam,
  localparam int unsigned WayW = idx_w(Ways),
  localparam int unsigned CamW = idx_w(CamN)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  // command from the registers
  input  logic                                  cmd_start,
  input  ebt_filt_op_e                          cmd_op,
  input  ebt_filt_entry_t                       cmd_entry,
  output logic                                  cmd_busy,
  output ebt_filt_status_e                      cmd_status,
  output logic             [    11:0]           cmd_slot,
  // filter state to the lookup pipelines
  output logic             [Sets-1:0][Ways-1:0] set_valid,
  output ebt_filt_entry_t  [CamN-1:0]           cam_entry,
  output logic             [CamN-1:0]           cam_valid,
  output logic                                  set_wr_en,
  output logic             [SetW-1:0]           set_wr_addr,
  output ebt_filt_entry_t  [Ways-1:0]           set_wr_data
);

  typedef enum logic [1:0] {
    CMD_IDLE    = 2'd0,
    CMD_READ    = 2'd1,  // set RAM read issued; data next cycle
    CMD_COMPARE = 2'd2,  // ways and CAM compared, decision registered
    CMD_WRITE   = 2'd3   // writes and status
  } cmd_state_e;

  typedef enum logic [2:0] {
    ACT_NONE    = 3'd0,
    ACT_WAY     = 3'd1,  // write a way of the set (new or updated entry)
    ACT_WAY_DEL = 3'd2,  // clear a way's valid bit
    ACT_CAM     = 3'd3,  // write a CAM slot
    ACT_CAM_DEL = 3'd4   // clear a CAM slot's valid bit
  } cmd_act_e;

  cmd_state_e                  state_q;
  cmd_state_e                  state_d;
  ebt_filt_op_e                op_q;
  ebt_filt_entry_t             entry_q;
  logic             [SetW-1:0] set_q;
  ebt_filt_entry_t  [Ways-1:0] set_data;  // command copy of the set, after CMD_READ
  ebt_filt_entry_t  [Ways-1:0] set_data_q;
  cmd_act_e                    act_q;
  logic             [WayW-1:0] way_q;
  logic             [CamW-1:0] cam_idx_q;
  ebt_filt_status_e            status_d;

  // ---------------------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      CMD_IDLE:    if (cmd_start) state_d = CMD_READ;
      CMD_READ:    state_d = CMD_COMPARE;
      CMD_COMPARE: state_d = CMD_WRITE;
      CMD_WRITE:   state_d = CMD_IDLE;
      default:     state_d = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CMD_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign cmd_busy = (state_q != CMD_IDLE);

  always_ff @(posedge clk) begin
    if ((state_q == CMD_IDLE) && cmd_start) begin
      op_q    <= cmd_op;
      entry_q <= cmd_entry;
      set_q   <= SetW'(set_hash(cmd_entry.mac, SetW));
    end
  end

  // Command copy of the set RAM: read at the start, written with the lookup copies.
  ebt_ram_1rw #(
    .Width(Ways * FILT_ENTRY_W),
    .Depth(Sets)
  ) u_cmd_set_ram (
    .clk      (clk),
    .ram_en   (((state_q == CMD_IDLE) && cmd_start) || set_wr_en),
    .ram_we   (set_wr_en),
    .ram_addr (set_wr_en ? set_wr_addr : SetW'(set_hash(cmd_entry.mac, SetW))),
    .ram_wdata(set_wr_data),
    .ram_rdata(set_data)
  );

  // ---------------------------------------------------------------------------------------
  // Compare (CMD_READ: RAM data valid) and decision
  // ---------------------------------------------------------------------------------------
  logic     [Ways-1:0] way_same;
  logic     [CamN-1:0] cam_same;
  logic                way_same_found;
  logic     [WayW-1:0] way_same_idx;
  logic                way_free_found;
  logic     [WayW-1:0] way_free_idx;
  logic                cam_same_found;
  logic     [CamW-1:0] cam_same_idx;
  logic                cam_free_found;
  logic     [CamW-1:0] cam_free_idx;
  logic     [Ways-1:0] cur_valid;
  cmd_act_e            act_d;
  logic     [WayW-1:0] way_d;
  logic     [CamW-1:0] cam_idx_d;

  assign cur_valid = set_valid[set_q];

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_same[w] = cur_valid[w] &&
        entry_same(set_data[w], entry_q.mac, entry_q.vlan_match, entry_q.vlan_id);
    end
    for (int unsigned e = 0; e < CamN; e++) begin
      cam_same[e] = cam_valid[e] &&
        entry_same(cam_entry[e], entry_q.mac, entry_q.vlan_match, entry_q.vlan_id);
    end
  end

  ebt_prio_enc #(
    .N(Ways)
  ) u_way_same (
    .req  (way_same),
    .found(way_same_found),
    .idx  (way_same_idx)
  );
  ebt_prio_enc #(
    .N(Ways)
  ) u_way_free (
    .req  (~cur_valid),
    .found(way_free_found),
    .idx  (way_free_idx)
  );
  ebt_prio_enc #(
    .N(CamN)
  ) u_cam_same (
    .req  (cam_same),
    .found(cam_same_found),
    .idx  (cam_same_idx)
  );
  ebt_prio_enc #(
    .N(CamN)
  ) u_cam_free (
    .req  (~cam_valid),
    .found(cam_free_found),
    .idx  (cam_free_idx)
  );

  always_comb begin
    act_d     = ACT_NONE;
    way_d     = way_same_idx;
    cam_idx_d = cam_same_idx;
    status_d  = FILT_ST_DONE;
    if (op_q == FILT_OP_ADD) begin
      if (way_same_found) begin
        act_d = ACT_WAY;
      end else if (cam_same_found) begin
        act_d = ACT_CAM;
      end else if (way_free_found) begin
        act_d = ACT_WAY;
        way_d = way_free_idx;
      end else if (cam_free_found) begin
        act_d     = ACT_CAM;
        cam_idx_d = cam_free_idx;
      end else begin
        status_d = FILT_ST_FULL;
      end
    end else begin
      if (way_same_found) begin
        act_d = ACT_WAY_DEL;
      end else if (cam_same_found) begin
        act_d = ACT_CAM_DEL;
      end else begin
        status_d = FILT_ST_NOT_FOUND;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q      <= ACT_NONE;
      cmd_status <= FILT_ST_DONE;
      cmd_slot   <= '0;
    end else if (state_q == CMD_READ) begin
      act_q      <= act_d;
      cmd_status <= status_d;
      if ((act_d == ACT_WAY) || (act_d == ACT_WAY_DEL)) begin
        cmd_slot <= 12'(set_q) * 12'(Ways) + 12'(way_d);
      end else if ((act_d == ACT_CAM) || (act_d == ACT_CAM_DEL)) begin
        cmd_slot <= 12'(Cfg.filt_hashed) + 12'(cam_idx_d);
      end else begin
        cmd_slot <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CMD_READ) begin
      way_q      <= way_d;
      cam_idx_q  <= cam_idx_d;
      set_data_q <= set_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Writes (CMD_COMPARE -> CMD_WRITE edge)
  // ---------------------------------------------------------------------------------------
  logic do_write;
  assign do_write = (state_q == CMD_COMPARE);

  always_comb begin
    set_wr_data        = set_data_q;
    set_wr_data[way_q] = entry_q;
  end

  assign set_wr_en   = do_write && (act_q == ACT_WAY);
  assign set_wr_addr = set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid <= '0;
      cam_valid <= '0;
    end else if (do_write) begin
      if (act_q == ACT_WAY) begin
        set_valid[set_q][way_q] <= 1'b1;
      end
      if (act_q == ACT_WAY_DEL) begin
        set_valid[set_q][way_q] <= 1'b0;
      end
      if (act_q == ACT_CAM) begin
        cam_valid[cam_idx_q] <= 1'b1;
      end
      if (act_q == ACT_CAM_DEL) begin
        cam_valid[cam_idx_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_write && (act_q == ACT_CAM)) begin
      cam_entry[cam_idx_q] <= entry_q;
    end
  end

endmodule
