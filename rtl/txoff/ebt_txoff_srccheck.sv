// ebt_txoff_srccheck: source address check of the transmit offload pipeline.
// Function: sends the allowed-set lookup of a job's function at its meta, keeps the answers
//           in order in a two-entry FIFO, and checks the frame's first beat as sent (after
//           VLAN insertion): with the check enabled, the source MAC (bytes 6-11) must equal
//           a valid entry, the outer VLAN ID (bytes 14-15 when bytes 12-13 are 8100 or 88A8)
//           a valid entry, an untagged frame needs untagged_ok; a frame too short to hold
//           its source MAC and EtherType, or its whole tag, fails.
// Latency:  answer SAV_LAT cycles after the lookup, no later than the job's first beat can
//           be checked; one used in the cycle it arrives; the check is combinational.
// Handshakes: lookup and answer have no ready; chk_pop takes the head answer.
module ebt_txoff_srccheck #(
  parameter  int unsigned DataW = 512,
  localparam int unsigned NbW   = $clog2(DataW / 8) + 1
) (
  input logic clk,
  input logic rst_n,
  // lookup of the job at the meta
  input logic req_valid,
  input logic [ebt_pkg::FUNC_W-1:0] req_func,
  output logic txoff_sav_req_valid,
  output logic [ebt_pkg::FUNC_W-1:0] txoff_sav_req_func,
  input ebt_pkg::ebt_sav_entry_t sav_txoff_rsp,
  // first beat of a frame that needs the check
  input logic chk_pop,  // the beat routes: answer used
  // Bytes 0-15 of the beat; the destination MAC and the priority bits are not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [127:0] chk_data,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NbW-1:0] chk_nb,
  output logic ans_valid,  // the beat's answer is there
  output logic deny
);

  import ebt_pkg::*;
  import ebt_txoff_pkg::*;

  if (DataW < 128) begin : g_bad_width
    $error("ebt_txoff_srccheck: the first beat must hold bytes 0-15");
  end
  if (SAV_LAT < 2) begin : g_bad_lat
    $error("ebt_txoff_srccheck: the answer must arrive no earlier than the first beat");
  end

  logic           [SAV_LAT-1:0] due;  // lookups in flight, one bit per cycle of latency
  logic                         push;
  logic                         f_valid;
  logic                         f_in_ready;
  ebt_sav_entry_t               f_head;
  ebt_sav_entry_t               head;

  assign txoff_sav_req_valid = req_valid;
  assign txoff_sav_req_func  = req_func;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) due <= '0;
    else due <= {due[SAV_LAT-2:0], req_valid};
  end

  // Answers wait in order for their frame's first beat; one arriving in the cycle that beat
  // routes is used at once. At most two lookups are ever unused: the one of the first beat
  // waiting in the stage register and the one of the job whose beats follow it. The next
  // meta is taken only with that job's last beat, which enters the stage register only
  // once the waiting first beat has routed and used its answer.
  assign ans_valid = f_valid || due[SAV_LAT-1];
  assign head      = f_valid ? f_head : sav_txoff_rsp;
  assign push      = due[SAV_LAT-1] && !(chk_pop && !f_valid);

  logic [$clog2(2 + 1)-1:0] fifo_count;  // fill level, not needed
  ebt_fifo #(
    .Width($bits(ebt_sav_entry_t)),
    .Depth(2)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (push),
    .in_ready  (f_in_ready),
    .in_data   (sav_txoff_rsp),
    .out_valid (f_valid),
    .out_ready (chk_pop && f_valid),
    .out_data  (f_head),
    .fifo_count(fifo_count)
  );

  always_comb begin
    logic        mac_ok;
    logic        vid_ok;
    logic        has_tag;
    logic [47:0] src_mac;
    logic [11:0] vid;
    logic [15:0] tpid;
    src_mac = {
      chk_data[8*6+:8],
      chk_data[8*7+:8],
      chk_data[8*8+:8],
      chk_data[8*9+:8],
      chk_data[8*10+:8],
      chk_data[8*11+:8]
    };
    tpid = {chk_data[8*12+:8], chk_data[8*13+:8]};
    vid = {chk_data[8*14+:4], chk_data[8*15+:8]};
    has_tag = (tpid == ETH_TYPE_VLAN) || (tpid == ETH_TYPE_QINQ);
    mac_ok = 1'b0;
    vid_ok = 1'b0;
    for (int unsigned i = 0; i < SAV_MACS; i++) begin
      if (head.mac_valid[i] && (head.mac[i] == src_mac)) mac_ok = 1'b1;
    end
    for (int unsigned i = 0; i < SAV_VLANS; i++) begin
      if (head.vlan_valid[i] && (head.vlan_id[i] == vid)) vid_ok = 1'b1;
    end
    deny = head.enable
        && (!mac_ok || (chk_nb < NbW'(32'd14)) || (has_tag && (chk_nb < NbW'(32'd16)))
            || (has_tag ? !vid_ok : !head.untagged_ok));
  end

  // Never low on a push (answers in flight bound the FIFO); checked by ebt_txoff_chk.
  logic unused_srccheck;
  assign unused_srccheck = ^{f_in_ready, fifo_count};

endmodule
