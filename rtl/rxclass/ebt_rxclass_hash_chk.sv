// ebt_rxclass_hash_chk: concurrent assertions of the RSS hash unit, bound to every instance.
// Function: a frame's map and Toeplitz input are known when valid; a key or indirection write
//           is known and names a function and word of the configuration; each port reads at
//           most one indirection copy per cycle.
// Latency:  checker only.
// Handshakes: observes the unit's inputs and its per-port indirection read enables.
module ebt_rxclass_hash_chk
  import ebt_pkg::*;
  import ebt_rxclass_pkg::*;
#(
  parameter int unsigned NumPorts = 2,
  parameter int unsigned NumFunc  = 64,
  parameter int unsigned IndWords = 4096
) (
  input logic                                           core_clk,
  input logic                                           core_rst_n,
  input logic                                           rxclass_hash_valid [NumPorts],
  input logic            [        63:0]                 rxclass_hash_map   [NumPorts],
  input logic            [RSS_IN_W-1:0]                 rxclass_hash_in    [NumPorts],
  input ebt_rss_key_wr_t                                rxclass_hash_key_wr,
  input ebt_rss_ind_wr_t                                rxclass_hash_ind_wr,
  input logic            [NumPorts-1:0][RSS_COPIES-1:0] ind_rd_en
);

  // Assertions sample the asynchronous reset as their disable condition, which is not a
  // synchronous use of the reset in the design.
  /* verilator lint_off SYNCASYNCNET */

  a_key_wr_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rxclass_hash_key_wr.en |-> !$isunknown(
    rxclass_hash_key_wr
  ) && (32'(rxclass_hash_key_wr.func) < NumFunc) &&
    (rxclass_hash_key_wr.all || (32'(rxclass_hash_key_wr.word) < RSS_KEY_WORDS)));

  a_ind_wr_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    (rxclass_hash_ind_wr.en != '0) |-> !$isunknown(
    rxclass_hash_ind_wr
  ) && (32'(rxclass_hash_ind_wr.addr) < IndWords));

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_frame_known :
    assert property (@(posedge core_clk) disable iff (!core_rst_n)
      rxclass_hash_valid[p] |-> !$isunknown(
      {rxclass_hash_map[p], rxclass_hash_in[p]}
    ));

    a_one_copy_read :
    assert property (@(posedge core_clk) disable iff (!core_rst_n) $onehot0(ind_rd_en[p]));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
