// ebt_rxem_table: exact-match five-tuple table: lookups of every port, hit counters, and the
//           command engine (add, delete, query, counter read, quota, function-level reset
//           walk).
// Function: every port has its own copy of the entry RAM (a row per bucket of Ways entries,
//           1r1w: read by the port, written by the engine); the engine has one more copy
//           (1rw) for its reads. Valid bits and the overflow CAM are flops. A lookup
//           samples row, valid bits and CAM at one edge; a command writes an entry to every
//           copy with its valid bit at one edge. Hit counters per port in a 1r1w RAM (read
//           two cycles after the lookup, written one later, with forwarding) and its mirror
//           (read by the engine); a fresh bit per port and slot makes a new entry count from
//           zero.
// Latency:  lookup result registered at the end of the cycle after the lookup (lk in L,
//           res valid in L + 2); one lookup per cycle per port. A command answers 4 or 5
//           cycles after it is taken; a walk takes 2 * Buckets + 1 cycles.
// Handshakes: lk_valid[p] any cycle; cmd valid/ready (ready while idle with no walk
//           pending), cmd_done pulse with the response. walk_busy[f] from the cycle
//           flr_active[f] rises until the walk that deletes its entries has ended.
module ebt_rxem_table
  import ebt_pkg::*;
  import ebt_cfg_pkg::*;
  import ebt_rxem_pkg::*;
#(
  parameter  ebt_cfg_t    Cfg      = CFG_DUAL,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumFunc  = Cfg.num_func
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  // lookups, per port
  input  logic        [NumPorts-1:0]                lk_valid,
  input  ebt_em_key_t [NumPorts-1:0]                lk_key,
  output logic        [NumPorts-1:0]                res_valid,   // lookup of two cycles ago
  output logic        [NumPorts-1:0]                res_hit,
  output logic        [NumPorts-1:0][EM_SLOT_W-1:0] res_slot,
  output ebt_em_act_t [NumPorts-1:0]                res_act,
  // commands
  input  logic                                      cmd_valid,
  output logic                                      cmd_ready,
  input  ebt_em_cmd_t                               cmd,
  output logic                                      cmd_done,
  output ebt_em_rsp_t                               cmd_rsp,
  // quotas (PF) and entries held, per function
  input  logic        [ NumFunc-1:0][EM_USED_W-1:0] quota,
  output logic        [ NumFunc-1:0][EM_USED_W-1:0] used,
  // function-level reset
  input  logic        [ NumFunc-1:0]                flr_active,
  output logic        [ NumFunc-1:0]                walk_busy
);

  localparam int unsigned Ways = Cfg.em_ways;
  localparam int unsigned Buckets = Cfg.em_hashed / Cfg.em_ways;
  localparam int unsigned BucketW = idx_w(Buckets);
  localparam int unsigned WayW = idx_w(Ways);
  localparam int unsigned CamN = Cfg.em_cam;
  localparam int unsigned CamW = idx_w(CamN);
  localparam int unsigned Slots = Cfg.em_hashed + CamN;
  localparam int unsigned FuncIdxW = idx_w(NumFunc);
  localparam int unsigned CntAddrW = idx_w(Slots);

  if ((1 << WayW) != Ways || (1 << BucketW) != Buckets || Buckets < 2) begin : g_bad_geom
    $error("ebt_rxem_table: ways and buckets must be powers of two");
  end
  if (Slots > (1 << EM_SLOT_W) || BucketW > EM_HASH_MAX_W) begin : g_bad_size
    $error("ebt_rxem_table: table too large for the slot field or the hash");
  end
  if (NumFunc > (1 << EM_FUNC_W) || Slots >= (1 << EM_USED_W)) begin : g_bad_func
    $error("ebt_rxem_table: too many functions or slots for the key or the counts");
  end

  // ---------------------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------------------
  logic          [Buckets-1:0][Ways-1:0] way_valid;
  ebt_em_entry_t [   CamN-1:0]           cam_entry;
  logic          [   CamN-1:0]           cam_valid;
  logic                                  eng_ram_en;
  logic                                  eng_ram_we;
  logic          [BucketW-1:0]           eng_ram_addr;
  ebt_em_entry_t [   Ways-1:0]           row_wdata;
  ebt_em_entry_t [   Ways-1:0]           eng_rdata;
  logic                                  eng_row_wr;
  logic          [BucketW-1:0]           cmd_bucket;  // bucket of the command's key or slot

  // The engine's copy; the ports' copies are below.
  ebt_ram_1rw #(
    .Width(Ways * EM_ENTRY_W),
    .Depth(Buckets)
  ) u_entry_ram (
    .clk      (clk),
    .ram_en   (eng_ram_en),
    .ram_we   (eng_ram_we),
    .ram_addr (eng_ram_addr),
    .ram_wdata(row_wdata),
    .ram_rdata(eng_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Lookups: L reads the port's row copy and samples valid bits and CAM; L + 1 compares
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : g_lk
    logic                        l1_valid;
    ebt_em_key_t                 l1_key;
    logic          [BucketW-1:0] l1_bucket;
    logic          [   Ways-1:0] l1_wvalid;
    logic                        l1_cam_hit;
    logic          [   CamW-1:0] l1_cam_idx;
    ebt_em_act_t                 l1_cam_act;
    logic          [   CamN-1:0] l0_cam_hit;
    logic                        l0_cam_any;
    logic          [   CamW-1:0] l0_cam_idx;
    logic          [BucketW-1:0] l0_bucket;
    ebt_em_entry_t [   Ways-1:0] l1_rdata;
    logic          [   Ways-1:0] l1_way_hit;
    logic                        l1_way_any;
    logic          [   WayW-1:0] l1_way_idx;

    assign l0_bucket = BucketW'(em_bucket(lk_key[p]));

    ebt_ram_1r1w #(
      .Width(Ways * EM_ENTRY_W),
      .Depth(Buckets)
    ) u_port_ram (
      .clk    (clk),
      .wr_en  (eng_row_wr),
      .wr_addr(cmd_bucket),
      .wr_data(row_wdata),
      .rd_en  (lk_valid[p]),
      .rd_addr(l0_bucket),
      .rd_data(l1_rdata)
    );

    always_comb begin
      for (int unsigned e = 0; e < CamN; e++) begin
        l0_cam_hit[e] = cam_valid[e] && (cam_entry[e].key == lk_key[p]);
      end
    end

    ebt_prio_enc #(
      .N(CamN)
    ) u_cam_enc (
      .req  (l0_cam_hit),
      .found(l0_cam_any),
      .idx  (l0_cam_idx)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        l1_valid     <= 1'b0;
        res_valid[p] <= 1'b0;
      end else begin
        l1_valid     <= lk_valid[p];
        res_valid[p] <= l1_valid;
      end
    end

    // Everything the lookup uses is sampled at the edge that ends L (the RAM returns the
    // row as it was before a write at that edge).
    always_ff @(posedge clk) begin
      if (lk_valid[p]) begin
        l1_key     <= lk_key[p];
        l1_bucket  <= l0_bucket;
        l1_wvalid  <= way_valid[l0_bucket];
        l1_cam_hit <= l0_cam_any;
        l1_cam_idx <= l0_cam_idx;
        l1_cam_act <= cam_entry[l0_cam_idx].act;
      end
    end

    always_comb begin
      for (int unsigned w = 0; w < Ways; w++) begin
        l1_way_hit[w] = l1_wvalid[w] && (l1_rdata[w].key == l1_key);
      end
    end

    ebt_prio_enc #(
      .N(Ways)
    ) u_way_enc (
      .req  (l1_way_hit),
      .found(l1_way_any),
      .idx  (l1_way_idx)
    );

    // A key is held once, so at most one way or CAM slot hits.
    always_ff @(posedge clk) begin
      if (l1_valid) begin
        res_hit[p] <= l1_way_any || l1_cam_hit;
        res_slot[p] <= l1_way_any ? EM_SLOT_W'({l1_bucket, l1_way_idx})
                                  : EM_SLOT_W'(Cfg.em_hashed + 32'(l1_cam_idx));
        res_act[p] <= l1_way_any ? l1_rdata[l1_way_idx].act : l1_cam_act;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hit counters, per port: read in L + 2, written in L + 3; the mirror is the engine's
  // ---------------------------------------------------------------------------------------
  logic                      eng_cnt_rd;  // engine counter read this cycle
  logic                      fresh_set;  // an add's entry write this cycle
  logic [CntAddrW-1:0]       fresh_addr;
  logic [NumPorts-1:0][31:0] eng_cnt_val;  // counts of the slot read, per port
  logic [EM_CNT_W-1:0]       eng_cnt_sum;

  for (genvar p = 0; p < NumPorts; p++) begin : g_cnt
    logic [CntAddrW-1:0] inc_addr;
    logic                inc;  // a hit's counter read this cycle
    logic                inc_q;  // its write this cycle
    logic [CntAddrW-1:0] inc_addr_q;
    logic [EM_CNT_W-1:0] cnt_rdata;
    logic [EM_CNT_W-1:0] cnt_old;  // the value the hit increments
    logic [EM_CNT_W-1:0] cnt_wdata;
    logic                fwd_q;
    logic [EM_CNT_W-1:0] fwd_data_q;
    logic                fresh_q;  // the slot read was fresh
    logic [   Slots-1:0] fresh;
    logic [EM_CNT_W-1:0] mir_rdata;
    logic                mir_fresh_q;

    assign inc       = res_valid[p] && res_hit[p];
    assign inc_addr  = CntAddrW'(res_slot[p]);
    assign cnt_old   = fwd_q ? fwd_data_q : (fresh_q ? '0 : cnt_rdata);
    assign cnt_wdata = cnt_old + 1'b1;

    ebt_ram_1r1w #(
      .Width(EM_CNT_W),
      .Depth(Slots)
    ) u_cnt_ram (
      .clk    (clk),
      .wr_en  (inc_q),
      .wr_addr(inc_addr_q),
      .wr_data(cnt_wdata),
      .rd_en  (inc),
      .rd_addr(inc_addr),
      .rd_data(cnt_rdata)
    );

    ebt_ram_1r1w #(
      .Width(EM_CNT_W),
      .Depth(Slots)
    ) u_mirror_ram (
      .clk    (clk),
      .wr_en  (inc_q),
      .wr_addr(inc_addr_q),
      .wr_data(cnt_wdata),
      .rd_en  (eng_cnt_rd),
      .rd_addr(CntAddrW'(cmd_rsp.slot)),
      .rd_data(mir_rdata)
    );

    // A read of the counter written in the same cycle gets the written value; forwarding
    // comes before the fresh bit, which the write clears.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inc_q       <= 1'b0;
        fwd_q       <= 1'b0;
        fresh_q     <= 1'b0;
        mir_fresh_q <= 1'b0;
        fresh       <= '0;
      end else begin
        inc_q       <= inc;
        fwd_q       <= inc && inc_q && (inc_addr == inc_addr_q);
        fresh_q     <= inc && fresh[inc_addr];
        mir_fresh_q <= eng_cnt_rd && fresh[CntAddrW'(cmd_rsp.slot)];
        if (inc_q) fresh[inc_addr_q] <= 1'b0;
        if (fresh_set) fresh[fresh_addr] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (inc) begin
        inc_addr_q <= inc_addr;
      end
      if (inc && inc_q) begin
        fwd_data_q <= cnt_wdata;
      end
    end

    assign eng_cnt_val[p] = mir_fresh_q ? '0 : mir_rdata;
  end

  always_comb begin
    eng_cnt_sum = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      eng_cnt_sum = eng_cnt_sum + eng_cnt_val[p];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Command engine
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ENG_IDLE     = 3'd0,
    ENG_READ     = 3'd1,  // row read from the engine's copy
    ENG_DECIDE   = 3'd2,  // row data here: compare, place, statuses
    ENG_WRITE    = 3'd3,  // row (every copy) or CAM write
    ENG_CNT_RD   = 3'd4,  // counter read from every port's mirror
    ENG_CNT_DATA = 3'd5,  // counter data here
    ENG_DONE     = 3'd6,  // response
    ENG_WALK     = 3'd7   // walk: row read, then clear of the walked functions' ways
  } eng_state_e;

  eng_state_e                 eng_q;
  ebt_em_cmd_t                cmd_q;
  ebt_em_rsp_t                rsp_q;
  logic        [    WayW-1:0] cmd_way_q;  // way to write
  logic        [    CamW-1:0] cmd_cam_q;  // CAM slot to write
  logic                       cmd_to_cam_q;
  logic        [    Ways-1:0] row_valid_q;  // valid bits of the row read
  logic        [ NumFunc-1:0] flr_q;
  logic        [ NumFunc-1:0] walk_pend;
  logic        [ NumFunc-1:0] walk_set_q;  // functions of the running walk
  logic                       walk_any;
  logic                       walk_clr_q;  // walk: the row read last cycle is cleared now
  logic        [ BucketW-1:0] walk_row_q;
  logic                       walk_start;
  logic                       walk_last;
  ebt_em_key_t                cmd_key;  // the key with the owning function
  logic        [FuncIdxW-1:0] cmd_fidx;
  logic                       cmd_func_ok;
  logic                       cmd_flr;  // the owner is in reset (or out of range)

  assign walk_any    = |walk_pend;
  assign cmd_ready   = (eng_q == ENG_IDLE) && !walk_any;
  assign walk_start  = (eng_q == ENG_IDLE) && walk_any;
  assign cmd_fidx    = FuncIdxW'(cmd_q.func);
  assign cmd_func_ok = (32'(cmd_q.func) < NumFunc);
  assign cmd_flr     = !cmd_func_ok || flr_active[cmd_fidx];
  assign walk_last   = walk_clr_q && (walk_row_q == BucketW'(Buckets - 1));

  always_comb begin
    cmd_key      = cmd_q.key;
    cmd_key.func = cmd_q.func;
  end

  // A counter read names its slot; the other commands hash their key.
  assign cmd_bucket = (cmd_q.op == EM_OP_COUNT) ? BucketW'(cmd_q.slot >> WayW) : BucketW'(em_bucket(
    cmd_key
  ));

  // Decisions of ENG_DECIDE.
  logic [     Ways-1:0] dec_way_hit;
  logic                 dec_way_any;
  logic [     WayW-1:0] dec_way_idx;
  logic [     CamN-1:0] dec_cam_hit;
  logic                 dec_cam_any;
  logic [     CamW-1:0] dec_cam_idx;
  logic                 dec_free_way_any;
  logic [     WayW-1:0] dec_free_way;
  logic                 dec_free_cam_any;
  logic [     CamW-1:0] dec_free_cam;
  logic                 dec_quota_ok;
  logic                 dec_slot_cam;  // counter read of a CAM slot
  logic                 dec_slot_ok;  // counter read of a slot in range
  logic [     CamW-1:0] dec_slot_cam_idx;
  logic                 dec_slot_valid;
  logic [EM_FUNC_W-1:0] dec_slot_owner;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      dec_way_hit[w] = row_valid_q[w] && (eng_rdata[w].key == cmd_key);
    end
    for (int unsigned e = 0; e < CamN; e++) begin
      dec_cam_hit[e] = cam_valid[e] && (cam_entry[e].key == cmd_key);
    end
  end

  ebt_prio_enc #(
    .N(Ways)
  ) u_dec_way_enc (
    .req  (dec_way_hit),
    .found(dec_way_any),
    .idx  (dec_way_idx)
  );
  ebt_prio_enc #(
    .N(CamN)
  ) u_dec_cam_enc (
    .req  (dec_cam_hit),
    .found(dec_cam_any),
    .idx  (dec_cam_idx)
  );
  ebt_prio_enc #(
    .N(Ways)
  ) u_free_way_enc (
    .req  (~row_valid_q),
    .found(dec_free_way_any),
    .idx  (dec_free_way)
  );
  ebt_prio_enc #(
    .N(CamN)
  ) u_free_cam_enc (
    .req  (~cam_valid),
    .found(dec_free_cam_any),
    .idx  (dec_free_cam)
  );

  assign dec_quota_ok = (used[cmd_fidx] < quota[cmd_fidx]);
  assign dec_slot_cam = (32'(cmd_q.slot) >= Cfg.em_hashed);
  assign dec_slot_ok = (32'(cmd_q.slot) < Slots);
  assign dec_slot_cam_idx = CamW'(32'(cmd_q.slot) - Cfg.em_hashed);
  assign dec_slot_valid   = dec_slot_cam ? cam_valid[dec_slot_cam_idx]
                                         : row_valid_q[WayW'(cmd_q.slot)];
  assign dec_slot_owner   = dec_slot_cam ? cam_entry[dec_slot_cam_idx].key.func
                                         : eng_rdata[WayW'(cmd_q.slot)].key.func;

  // Next state.
  eng_state_e eng_d;
  always_comb begin
    eng_d = eng_q;
    case (eng_q)
      ENG_IDLE: begin
        if (walk_any) eng_d = ENG_WALK;
        else if (cmd_valid) eng_d = ENG_READ;
      end
      ENG_READ:     eng_d = ENG_DECIDE;
      ENG_DECIDE: begin
        eng_d = ENG_DONE;
        if (cmd_flr) begin
          eng_d = ENG_DONE;
        end else if (cmd_q.op == EM_OP_ADD) begin
          if (!(dec_way_any || dec_cam_any) && dec_quota_ok &&
              (dec_free_way_any || dec_free_cam_any)) begin
            eng_d = ENG_WRITE;
          end
        end else if (cmd_q.op == EM_OP_COUNT) begin
          if (dec_slot_ok && dec_slot_valid && (cmd_q.pf || (dec_slot_owner == cmd_q.func))) begin
            eng_d = ENG_CNT_RD;
          end
        end
      end
      ENG_WRITE:    eng_d = ENG_DONE;
      ENG_CNT_RD:   eng_d = ENG_CNT_DATA;
      ENG_CNT_DATA: eng_d = ENG_DONE;
      ENG_DONE:     eng_d = ENG_IDLE;
      ENG_WALK:     if (walk_last) eng_d = ENG_IDLE;
      default:      eng_d = ENG_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_q <= ENG_IDLE;
    end else begin
      eng_q <= eng_d;
    end
  end

  // Command, placement and valid-bit registers.
  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_q <= cmd;
    end
    if (eng_q == ENG_READ) begin
      row_valid_q <= way_valid[cmd_bucket];
    end
    if ((eng_q == ENG_WALK) && !walk_clr_q) begin
      row_valid_q <= way_valid[walk_row_q];
    end
    if (eng_q == ENG_DECIDE) begin
      cmd_to_cam_q <= !dec_free_way_any;
      cmd_way_q    <= dec_free_way;
      cmd_cam_q    <= dec_free_cam;
    end
  end

  // Response of the command: status and slot decided in ENG_DECIDE, data later.
  always_ff @(posedge clk) begin
    if (eng_q == ENG_DECIDE) begin
      rsp_q.act <= dec_way_any ? eng_rdata[dec_way_idx].act : cam_entry[dec_cam_idx].act;
      rsp_q.count <= '0;
      rsp_q.slot  <= dec_way_any ? EM_SLOT_W'({cmd_bucket, dec_way_idx})
                                 : EM_SLOT_W'(Cfg.em_hashed + 32'(dec_cam_idx));
      if (cmd_flr) begin
        rsp_q.status <= EM_ST_NOT_OWNED;
      end else begin
        case (cmd_q.op)
          EM_OP_ADD: begin
            rsp_q.slot <= dec_free_way_any ? EM_SLOT_W'({cmd_bucket, dec_free_way})
                                           : EM_SLOT_W'(Cfg.em_hashed + 32'(dec_free_cam));
            if (dec_way_any || dec_cam_any) begin
              rsp_q.status <= EM_ST_DUPLICATE;
              rsp_q.slot   <= dec_way_any ? EM_SLOT_W'({cmd_bucket, dec_way_idx})
                                          : EM_SLOT_W'(Cfg.em_hashed + 32'(dec_cam_idx));
            end else if (!dec_quota_ok || !(dec_free_way_any || dec_free_cam_any)) begin
              rsp_q.status <= EM_ST_FULL;
            end else begin
              rsp_q.status <= EM_ST_DONE;
            end
          end
          EM_OP_DEL, EM_OP_QUERY: begin
            rsp_q.status <= (dec_way_any || dec_cam_any) ? EM_ST_DONE : EM_ST_NOT_FOUND;
          end
          EM_OP_COUNT: begin
            rsp_q.slot <= cmd_q.slot;
            if (!dec_slot_ok || !dec_slot_valid) begin
              rsp_q.status <= EM_ST_NOT_FOUND;
            end else if (!cmd_q.pf && (dec_slot_owner != cmd_q.func)) begin
              rsp_q.status <= EM_ST_NOT_OWNED;
            end else begin
              rsp_q.status <= EM_ST_DONE;
            end
          end
          default: rsp_q.status <= EM_ST_NOT_FOUND;
        endcase
      end
    end
    if (eng_q == ENG_CNT_DATA) begin
      rsp_q.count <= eng_cnt_sum;
    end
  end

  assign cmd_done = (eng_q == ENG_DONE);
  assign cmd_rsp  = rsp_q;

  // Engine access to its copy of the entry RAM; the row write goes to every copy.
  ebt_em_entry_t new_entry;
  always_comb begin
    new_entry.key = cmd_key;
    new_entry.act = cmd_q.act;
  end

  logic eng_row_rd;
  assign eng_row_rd = (eng_q == ENG_READ) || ((eng_q == ENG_WALK) && !walk_clr_q);
  assign eng_row_wr = (eng_q == ENG_WRITE) && !cmd_to_cam_q;
  assign eng_cnt_rd = (eng_q == ENG_CNT_RD);

  // The row written keeps the other ways as read in ENG_DECIDE (no command changes the row
  // in between; the walk does not run during a command).
  ebt_em_entry_t [Ways-1:0] row_q;
  always_ff @(posedge clk) begin
    if (eng_q == ENG_DECIDE) begin
      row_q <= eng_rdata;
    end
  end

  always_comb begin
    row_wdata            = row_q;
    row_wdata[cmd_way_q] = new_entry;
  end

  assign eng_ram_en   = eng_row_rd || eng_row_wr;
  assign eng_ram_we   = eng_row_wr;
  assign eng_ram_addr = (eng_q == ENG_WALK) ? walk_row_q : cmd_bucket;

  // ---------------------------------------------------------------------------------------
  // Valid bits, CAM, fresh bits, entries held: written by the engine only
  // ---------------------------------------------------------------------------------------
  logic            add_way;  // the add's row write (and valid bit) this cycle
  logic            add_cam;
  logic            del_way;
  logic            del_cam;
  logic [Ways-1:0] walk_ways;  // ways of the row read that belong to the walked functions
  logic [CamN-1:0] walk_cams;

  assign add_way = eng_row_wr;
  assign add_cam = (eng_q == ENG_WRITE) && cmd_to_cam_q;
  assign del_way = (eng_q == ENG_DECIDE) && (cmd_q.op == EM_OP_DEL) && dec_way_any && !cmd_flr;
  assign del_cam    = (eng_q == ENG_DECIDE) && (cmd_q.op == EM_OP_DEL) && !dec_way_any &&
                      dec_cam_any && !cmd_flr;
  assign fresh_set = add_way || add_cam;
  assign fresh_addr = CntAddrW'(rsp_q.slot);

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      walk_ways[w] = row_valid_q[w] && walk_set_q[FuncIdxW'(eng_rdata[w].key.func)];
    end
    for (int unsigned e = 0; e < CamN; e++) begin
      walk_cams[e] = cam_valid[e] && walk_pend[FuncIdxW'(cam_entry[e].key.func)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_valid <= '0;
      cam_valid <= '0;
    end else begin
      if (add_way) way_valid[cmd_bucket][cmd_way_q] <= 1'b1;
      if (del_way) way_valid[cmd_bucket][dec_way_idx] <= 1'b0;
      if (walk_clr_q) way_valid[walk_row_q] <= way_valid[walk_row_q] & ~walk_ways;
      if (add_cam) cam_valid[cmd_cam_q] <= 1'b1;
      if (del_cam) cam_valid[dec_cam_idx] <= 1'b0;
      if (walk_start) cam_valid <= cam_valid & ~walk_cams;
    end
  end

  always_ff @(posedge clk) begin
    if (add_cam) begin
      cam_entry[cmd_cam_q] <= new_entry;
    end
  end

  // Entries held per function.
  for (genvar f = 0; f < NumFunc; f++) begin : g_used
    logic sel;
    assign sel = (cmd_fidx == FuncIdxW'(unsigned'(f)));
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used[f] <= '0;
      end else if (walk_last && walk_set_q[f]) begin
        used[f] <= '0;
      end else if ((add_way || add_cam) && sel) begin
        used[f] <= used[f] + 1'b1;
      end else if ((del_way || del_cam) && sel) begin
        used[f] <= used[f] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Function-level reset walk: one pass for every function pending at its start
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_q      <= '0;
      walk_pend  <= '0;
      walk_set_q <= '0;
      walk_row_q <= '0;
      walk_clr_q <= 1'b0;
    end else begin
      flr_q     <= flr_active;
      walk_pend <= (walk_start ? '0 : walk_pend) | (flr_active & ~flr_q);
      if (walk_start) begin
        walk_set_q <= walk_pend;
        walk_row_q <= '0;
        walk_clr_q <= 1'b0;
      end else if (eng_q == ENG_WALK) begin
        walk_clr_q <= !walk_clr_q;
        if (walk_clr_q) walk_row_q <= walk_row_q + 1'b1;
        if (walk_last) walk_set_q <= '0;
      end
    end
  end

  assign walk_busy = walk_pend | walk_set_q | (flr_active & ~flr_q);

endmodule
