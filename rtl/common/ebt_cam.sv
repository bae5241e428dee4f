// ebt_cam: small content-addressable memory in flops.
// Function: Entries entries of {key, data, valid}. Lookup compares lk_key with every valid
//           entry in parallel and returns the lowest matching index; free_idx is the lowest
//           invalid entry (priority encoder), for placing a new entry.
// Latency:  lookup and free search combinational; a write takes effect at the next edge.
// Handshakes: none; one write per cycle.
module ebt_cam #(
  parameter  int unsigned Entries = 16,
  parameter  int unsigned KeyW    = 48,
  parameter  int unsigned DataW   = 8,
  localparam int unsigned IdxW    = (Entries <= 2) ? 1 : $clog2(Entries)
) (
  input  logic             clk,
  input  logic             rst_n,
  // write port
  input  logic             wr_valid,
  input  logic [ IdxW-1:0] wr_idx,
  input  logic [ KeyW-1:0] wr_key,
  input  logic [DataW-1:0] wr_data,
  input  logic             wr_entry_valid,
  // lookup
  input  logic [ KeyW-1:0] lk_key,
  output logic             lk_hit,
  output logic [ IdxW-1:0] lk_idx,
  output logic [DataW-1:0] lk_data,
  // first free entry
  output logic             free_valid,
  output logic [ IdxW-1:0] free_idx
);

  if (Entries < 2) begin : g_bad_entries
    $error("ebt_cam: Entries must be at least 2");
  end
  if (Entries * (KeyW + DataW) > 4096) begin : g_bad_size
    $error("ebt_cam: more than 4,096 bits of flops");
  end

  logic [Entries-1:0] cam_valid;
  logic [KeyW-1:0]    cam_key  [Entries];
  logic [DataW-1:0]   cam_data [Entries];
  logic [Entries-1:0] cam_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_valid <= '0;
    end else if (wr_valid) begin
      cam_valid[wr_idx] <= wr_entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      cam_key[wr_idx]  <= wr_key;
      cam_data[wr_idx] <= wr_data;
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      cam_match[e] = cam_valid[e] && (cam_key[e] == lk_key);
    end
  end

  ebt_prio_enc #(
    .N(Entries)
  ) u_enc_match (
    .req  (cam_match),
    .found(lk_hit),
    .idx  (lk_idx)
  );

  assign lk_data = cam_data[lk_idx];

  ebt_prio_enc #(
    .N(Entries)
  ) u_enc_free (
    .req  (~cam_valid),
    .found(free_valid),
    .idx  (free_idx)
  );

endmodule
