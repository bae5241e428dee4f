// ebt_txsched_ffs: lowest set bit of a wide vector in two levels (groups of 8 bits).
// Function: found is high when any bit is set; idx is the lowest set bit. The groups are
//           encoded in parallel by ebt_prio_enc, then the lowest non-empty group is picked,
//           which keeps the depth near two 8-input encoders instead of one N-input chain.
// Latency:  combinational.
// Handshakes: none.
module ebt_txsched_ffs #(
  parameter  int unsigned N    = 64,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input  logic [   N-1:0] req,
  output logic            found,
  output logic [IdxW-1:0] idx
);

  localparam int unsigned GrpW = (N < 8) ? N : 8;
  localparam int unsigned Grps = (N + GrpW - 1) / GrpW;
  localparam int unsigned GIdxW = (GrpW <= 2) ? 1 : $clog2(GrpW);
  localparam int unsigned GSelW = (Grps <= 2) ? 1 : $clog2(Grps);

  if (N < 1) begin : g_bad_n
    $error("ebt_txsched_ffs: N must be at least 1");
  end

  logic [ Grps-1:0] grp_any;
  logic [GIdxW-1:0] grp_idx   [Grps];
  logic             grp_found;
  logic [GSelW-1:0] grp_sel;

  for (genvar g = 0; g < Grps; g++) begin : g_grp
    logic [GrpW-1:0] bits;
    always_comb begin
      bits = '0;
      for (int b = 0; b < GrpW; b++) begin
        if (g * GrpW + b < N) bits[b] = req[g*GrpW+b];
      end
    end
    ebt_prio_enc #(
      .N(GrpW)
    ) u_enc (
      .req  (bits),
      .found(grp_any[g]),
      .idx  (grp_idx[g])
    );
  end

  ebt_prio_enc #(
    .N(Grps)
  ) u_enc_grp (
    .req  (grp_any),
    .found(grp_found),
    .idx  (grp_sel)
  );

  assign found = grp_found;
  assign idx   = IdxW'((int'(grp_sel) * GrpW) + int'(grp_idx[grp_sel]));

endmodule
