// ebt_prio_enc_fv: formal harness of ebt_prio_enc (free inputs, properties attached).
// Function: instantiates the cell and its properties for SymbiYosys.
// Latency:  combinational.
// Handshakes: none.
module ebt_prio_enc_fv #(
  parameter  int unsigned N    = 5,
  localparam int unsigned IdxW = (N <= 2) ? 1 : $clog2(N)
) (
  input logic [N-1:0] req
);

  logic            found;
  logic [IdxW-1:0] idx;

  ebt_prio_enc #(
    .N(N)
  ) u_dut (
    .req  (req),
    .found(found),
    .idx  (idx)
  );

  ebt_prio_enc_props #(
    .N(N)
  ) u_props (
    .req  (req),
    .found(found),
    .idx  (idx)
  );

endmodule
