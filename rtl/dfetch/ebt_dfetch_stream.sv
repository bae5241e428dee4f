// ebt_dfetch_stream: one direction's descriptor cache and its read-out stream.
// Function: the cache of every queue of one direction in Lanes single-lane RAM banks
//           (bank = ring index mod Lanes, row = {queue, (index mod 16) / Lanes}), so a
//           returning beat writes all its lanes in one cycle and a read takes one
//           descriptor per cycle. Jobs from the engine (queue, first index, count) are
//           streamed one descriptor per cycle in job order. The engine frees a job's slots
//           when it creates the job; until they are read the query port gives, for one
//           queue, the first index still to be read, so that no new read reserves them. A
//           stale job answers one response with stale set and reads nothing.
// Latency:  job push to first response: 3 cycles (queue, read, RAM); then one per cycle.
//           Query combinational from flops.
// Handshakes: job push only while job_room; responses have no ready.
module ebt_dfetch_stream
  import ebt_pkg::*;
  import ebt_dfetch_pkg::*;
#(
  parameter  int unsigned Lanes  = 4,
  parameter  int unsigned LaneW  = 128,
  parameter  int unsigned NumQ   = 1024,
  localparam int unsigned QW     = ebt_cfg_pkg::idx_w(NumQ),
  localparam int unsigned LaneLg = $clog2(Lanes),
  localparam int unsigned RowQW  = DF_SLOT_W - LaneLg,
  localparam int unsigned RowW   = QW + RowQW,
  localparam int unsigned Rows   = NumQ * (DF_SLOTS / Lanes)
) (
  input  logic                      core_clk,
  input  logic                      core_rst_n,
  // Cache writes from the tag table
  input  logic    [      Lanes-1:0] wr_en,
  input  logic    [       RowW-1:0] wr_row,
  input  logic    [Lanes*LaneW-1:0] wr_data,
  // Jobs from the engine
  input  logic                      job_push,
  input  df_job_t                   job,
  output logic                      job_room,
  // Responses (no ready)
  output logic                      rsp_valid,
  output logic    [      LaneW-1:0] rsp_desc,
  output logic    [ RING_IDX_W-1:0] rsp_idx,
  output logic                      rsp_last,
  output logic                      rsp_stale,
  // Slots still to be read for one queue
  input  logic    [    DF_QX_W-1:0] qry_qx,
  output logic                      qry_hit,
  output logic    [ RING_IDX_W-1:0] qry_start,
  // Drain query: no job held or streaming
  output logic                      idle
);

  localparam int unsigned JobDepth = 8;
  localparam int unsigned JIdxW = $clog2(JobDepth);

  if ((Lanes & (Lanes - 1)) != 0 || Lanes > DF_SLOTS) begin : g_bad_lanes
    $error("ebt_dfetch_stream: Lanes must be a power of two up to 16");
  end

  // ------------------------------------------------------------------ job queue
  // Flops, so that the query can compare every waiting job.
  df_job_t                jq       [JobDepth];
  logic    [JobDepth-1:0] jq_vld;
  logic    [   JIdxW-1:0] jq_wr;
  logic    [   JIdxW-1:0] jq_rd;
  logic    [     JIdxW:0] jq_count;
  logic                   jq_pop;

  // The engine has up to three events in flight behind the room check.
  assign job_room = (jq_count <= (JIdxW + 1)'(JobDepth - 4));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      jq_vld   <= '0;
      jq_wr    <= '0;
      jq_rd    <= '0;
      jq_count <= '0;
    end else begin
      if (job_push) begin
        jq_vld[jq_wr] <= 1'b1;
        jq_wr         <= jq_wr + 1'b1;
      end
      if (jq_pop) begin
        jq_vld[jq_rd] <= 1'b0;
        jq_rd         <= jq_rd + 1'b1;
      end
      if (job_push && !jq_pop) begin
        jq_count <= jq_count + 1'b1;
      end else if (!job_push && jq_pop) begin
        jq_count <= jq_count - 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (job_push) jq[jq_wr] <= job;
  end

  // ------------------------------------------------------------------ streamer, p0
  logic                   cur_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // count and epoch are read from the queue entry
  df_job_t                cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [DF_CNT_W-1:0] cur_left;
  logic                   cur_last;
  logic                   cur_load;

  assign cur_last = cur_valid && (cur.stale || cur_left == DF_CNT_W'(1));
  assign cur_load = (!cur_valid || cur_last) && jq_vld[jq_rd];
  assign jq_pop   = cur_load;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cur_valid <= 1'b0;
    end else if (cur_load) begin
      cur_valid <= 1'b1;
    end else if (cur_last) begin
      cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (cur_load) begin
      cur      <= jq[jq_rd];
      cur_left <= jq[jq_rd].cnt;
    end else if (cur_valid) begin
      cur.start <= cur.start + 1'b1;
      cur_left  <= cur_left - 1'b1;
    end
  end

  // ------------------------------------------------------------------ pending-slot query
  // The oldest job of the queue holds its first slot still to be read: the current job
  // (its next slot) before the waiting ones, the waiting ones in queue order.
  logic [JobDepth-1:0] q_match;
  logic [JobDepth-1:0] q_rot;
  logic                q_found;
  logic [   JIdxW-1:0] q_pos;
  logic [   JIdxW-1:0] q_idx;

  always_comb begin
    for (int k = 0; k < JobDepth; k++) begin
      q_match[k] = jq_vld[k] && !jq[k].stale && (jq[k].qx == qry_qx);
    end
    q_rot = JobDepth'({q_match, q_match} >> jq_rd);
  end

  ebt_prio_enc #(
    .N(JobDepth)
  ) u_qry_enc (
    .req  (q_rot),
    .found(q_found),
    .idx  (q_pos)
  );

  assign q_idx = q_pos + jq_rd;

  always_comb begin
    qry_hit   = 1'b0;
    qry_start = jq[q_idx].start;
    if (cur_valid && !cur.stale && cur.qx == qry_qx) begin
      qry_hit   = 1'b1;
      qry_start = cur.start;
    end else if (q_found) begin
      qry_hit = 1'b1;
    end
  end

  // ------------------------------------------------------------------ cache banks
  logic [    Lanes-1:0] rd_en;
  logic [     RowW-1:0] rd_row;
  logic [    LaneW-1:0] bank_rdata[Lanes];
  logic [DF_SLOT_W-1:0] cur_slot;

  // Bank of a slot: the low bits of the ring index (Lanes is a power of two).
  function automatic int lane_of(logic [DF_SLOT_W-1:0] slot);
    return int'(slot) & (Lanes - 1);
  endfunction

  assign cur_slot = cur.start[DF_SLOT_W-1:0];
  assign rd_row   = {cur.qx[QW-1:0], cur_slot[DF_SLOT_W-1:LaneLg]};

  for (genvar l = 0; l < Lanes; l++) begin : g_bank
    assign rd_en[l] = cur_valid && !cur.stale && (lane_of(cur_slot) == l);
    ebt_ram_1r1w #(
      .Width(LaneW),
      .Depth(Rows)
    ) u_bank (
      .clk    (core_clk),
      .wr_en  (wr_en[l]),
      .wr_addr(wr_row),
      .wr_data(wr_data[l*LaneW+:LaneW]),
      .rd_en  (rd_en[l]),
      .rd_addr(rd_row),
      .rd_data(bank_rdata[l])
    );
  end

  // ------------------------------------------------------------------ response, p1
  logic                  p1_valid;
  logic [RING_IDX_W-1:0] p1_idx;
  logic                  p1_last;
  logic                  p1_stale;
  logic [ DF_SLOT_W-1:0] p1_slot;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= cur_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (cur_valid) begin
      p1_idx   <= cur.start;
      p1_last  <= cur_last;
      p1_stale <= cur.stale;
      p1_slot  <= cur_slot;
    end
  end

  assign rsp_valid = p1_valid;
  assign rsp_idx   = p1_idx;
  assign rsp_last  = p1_last;
  assign rsp_stale = p1_stale;
  assign rsp_desc  = p1_stale ? '0 : bank_rdata[lane_of(p1_slot)];

  assign idle      = !cur_valid && (jq_count == '0) && !p1_valid;

endmodule
