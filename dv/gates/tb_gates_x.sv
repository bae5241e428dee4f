// tb_gates_x: reset from X of the synthesized Single-25G Compact netlist, in Icarus Verilog.
// Function: the netlist (module ebt_nic_gl) with the kit's cell models and the project's RAM
//           macro models starts with every flop, latch and RAM word unknown (no initial
//           value anywhere). Clocks run from the start; both resets are asserted at 0.5 ns,
//           held for ResetCycles core cycles and released together. Every input other than
//           clocks and resets is driven to a known idle value: valids low, readies high,
//           data and sideband 0. From the release on, for CheckCycles core cycles, every
//           output named in the list printed at the start is sampled at each falling edge of
//           its clock and must be 0 or 1 in every bit, never X or Z.
// Latency:  none (a check).
// Handshakes: none driven: the environment stays idle.
// Output: one line per checked output (handshake: a valid or ready; information: the rest),
//         one line per output first seen unknown (time, cycle, value), the count of unknown
//         handshake outputs, and a closing line "GATES X CHECK PASSED" (every output known)
//         or "GATES X CHECK FAILED".
// Plusargs: +check_cycles=N (default CheckCycles).
`timescale 1ns / 1ps
module tb_gates_x;
  import ebt_pkg::*;

  // Single-25G Compact (the configuration pages): one port, 128-bit paths, 4 functions.
  localparam int unsigned NumPorts = 1;
  localparam int unsigned DataW = 128;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned RegAddrW = 14;  // 4 KB page per function, 4 functions
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned CheckCycles = 200;
  localparam int unsigned NumOut = 37;  // outputs in the checked list

  // ---------------------------------------------------------------------------------------
  // Clocks and resets (periods of the reference flow: core 2.0 ns, port 3.2 ns)
  // ---------------------------------------------------------------------------------------
  logic core_clk = 1'b0;
  logic port_clk = 1'b0;
  logic core_rst_n = 1'b1;
  logic port_rst_n = 1'b1;
  always #1.0 core_clk = ~core_clk;
  always #1.6 port_clk = ~port_clk;

  // ---------------------------------------------------------------------------------------
  // Netlist ports
  // ---------------------------------------------------------------------------------------
  wire                    m_axi_awvalid;
  logic                   m_axi_awready = 1'b1;
  wire  [   AXI_ID_W-1:0] m_axi_awid;
  wire  [     ADDR_W-1:0] m_axi_awaddr;
  wire  [  AXI_LEN_W-1:0] m_axi_awlen;
  wire  [            2:0] m_axi_awsize;
  wire  [            1:0] m_axi_awburst;
  wire  [            3:0] m_axi_awcache;
  wire  [            2:0] m_axi_awprot;
  wire  [STREAM_ID_W-1:0] m_axi_awuser;
  wire                    m_axi_wvalid;
  logic                   m_axi_wready = 1'b1;
  wire  [      DataW-1:0] m_axi_wdata;
  wire  [      StrbW-1:0] m_axi_wstrb;
  wire                    m_axi_wlast;
  logic                   m_axi_bvalid = 1'b0;
  wire                    m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_bid = '0;
  logic [            1:0] m_axi_bresp = '0;
  wire                    m_axi_arvalid;
  logic                   m_axi_arready = 1'b1;
  wire  [   AXI_ID_W-1:0] m_axi_arid;
  wire  [     ADDR_W-1:0] m_axi_araddr;
  wire  [  AXI_LEN_W-1:0] m_axi_arlen;
  wire  [            2:0] m_axi_arsize;
  wire  [            1:0] m_axi_arburst;
  wire  [            3:0] m_axi_arcache;
  wire  [            2:0] m_axi_arprot;
  wire  [STREAM_ID_W-1:0] m_axi_aruser;
  logic                   m_axi_rvalid = 1'b0;
  wire                    m_axi_rready;
  logic [   AXI_ID_W-1:0] m_axi_rid = '0;
  logic [      DataW-1:0] m_axi_rdata = '0;
  logic [            1:0] m_axi_rresp = '0;
  logic                   m_axi_rlast = 1'b0;
  logic                   s_axil_awvalid = 1'b0;
  wire                    s_axil_awready;
  logic [   RegAddrW-1:0] s_axil_awaddr = '0;
  logic [            2:0] s_axil_awprot = '0;
  logic                   s_axil_wvalid = 1'b0;
  wire                    s_axil_wready;
  logic [           31:0] s_axil_wdata = '0;
  logic [            3:0] s_axil_wstrb = '0;
  wire                    s_axil_bvalid;
  logic                   s_axil_bready = 1'b1;
  wire  [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid = 1'b0;
  wire                    s_axil_arready;
  logic [   RegAddrW-1:0] s_axil_araddr = '0;
  logic [            2:0] s_axil_arprot = '0;
  wire                    s_axil_rvalid;
  logic                   s_axil_rready = 1'b1;
  wire  [           31:0] s_axil_rdata;
  wire  [            1:0] s_axil_rresp;
  wire  [   NumPorts-1:0] mac_tx_tvalid;
  logic [   NumPorts-1:0] mac_tx_tready = '1;
  wire  [      DataW-1:0] mac_tx_tdata;
  wire  [      StrbW-1:0] mac_tx_tkeep;
  wire  [   NumPorts-1:0] mac_tx_tlast;
  wire  [   NumPorts-1:0] mac_tx_tuser;
  logic [   NumPorts-1:0] mac_rx_tvalid = '0;
  logic [      DataW-1:0] mac_rx_tdata = '0;
  logic [      StrbW-1:0] mac_rx_tkeep = '0;
  logic [   NumPorts-1:0] mac_rx_tlast = '0;
  logic [   NumPorts-1:0] mac_rx_tuser = '0;

  ebt_nic_gl u_gl (
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .port_clk      (port_clk),
    .port_rst_n    (port_rst_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_awuser  (m_axi_awuser),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_aruser  (m_axi_aruser),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .mac_tx_tvalid (mac_tx_tvalid),
    .mac_tx_tready (mac_tx_tready),
    .mac_tx_tdata  (mac_tx_tdata),
    .mac_tx_tkeep  (mac_tx_tkeep),
    .mac_tx_tlast  (mac_tx_tlast),
    .mac_tx_tuser  (mac_tx_tuser),
    .mac_rx_tvalid (mac_rx_tvalid),
    .mac_rx_tdata  (mac_rx_tdata),
    .mac_rx_tkeep  (mac_rx_tkeep),
    .mac_rx_tlast  (mac_rx_tlast),
    .mac_rx_tuser  (mac_rx_tuser)
  );

  // ---------------------------------------------------------------------------------------
  // Checked outputs: every output of the block, by clock domain. Each is packed into one
  // slot of the sample vectors below (a slot is as wide as the widest output).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SlotW = DataW;
  localparam int unsigned NumCore = 32;  // core-domain outputs (AXI4, AXI4-Lite)

  logic [SlotW-1:0] out_value[NumOut];
  string out_name[NumOut];
  int unsigned out_width[NumOut];
  bit out_port[NumOut];  // sampled on the port clock
  bit out_bad[NumOut];
  bit out_hs[NumOut];  // a valid or ready output (handshake), else information

  always_comb begin
    out_value[0]  = SlotW'(m_axi_awvalid);
    out_value[1]  = SlotW'(m_axi_awid);
    out_value[2]  = SlotW'(m_axi_awaddr);
    out_value[3]  = SlotW'(m_axi_awlen);
    out_value[4]  = SlotW'(m_axi_awsize);
    out_value[5]  = SlotW'(m_axi_awburst);
    out_value[6]  = SlotW'(m_axi_awcache);
    out_value[7]  = SlotW'(m_axi_awprot);
    out_value[8]  = SlotW'(m_axi_awuser);
    out_value[9]  = SlotW'(m_axi_wvalid);
    out_value[10] = SlotW'(m_axi_wdata);
    out_value[11] = SlotW'(m_axi_wstrb);
    out_value[12] = SlotW'(m_axi_wlast);
    out_value[13] = SlotW'(m_axi_bready);
    out_value[14] = SlotW'(m_axi_arvalid);
    out_value[15] = SlotW'(m_axi_arid);
    out_value[16] = SlotW'(m_axi_araddr);
    out_value[17] = SlotW'(m_axi_arlen);
    out_value[18] = SlotW'(m_axi_arsize);
    out_value[19] = SlotW'(m_axi_arburst);
    out_value[20] = SlotW'(m_axi_arcache);
    out_value[21] = SlotW'(m_axi_arprot);
    out_value[22] = SlotW'(m_axi_aruser);
    out_value[23] = SlotW'(m_axi_rready);
    out_value[24] = SlotW'(s_axil_awready);
    out_value[25] = SlotW'(s_axil_wready);
    out_value[26] = SlotW'(s_axil_bvalid);
    out_value[27] = SlotW'(s_axil_bresp);
    out_value[28] = SlotW'(s_axil_arready);
    out_value[29] = SlotW'(s_axil_rvalid);
    out_value[30] = SlotW'(s_axil_rdata);
    out_value[31] = SlotW'(s_axil_rresp);
    out_value[32] = SlotW'(mac_tx_tvalid);
    out_value[33] = SlotW'(mac_tx_tdata);
    out_value[34] = SlotW'(mac_tx_tkeep);
    out_value[35] = SlotW'(mac_tx_tlast);
    out_value[36] = SlotW'(mac_tx_tuser);
  end

  // One entry of the list: name, width, clock domain.
  function automatic void entry(input int i, input string name, input int unsigned width,
                                input bit handshake);
    out_name[i]  = name;
    out_width[i] = width;
    out_port[i]  = (i >= int'(NumCore));
    out_bad[i]   = 1'b0;
    out_hs[i]    = handshake;
  endfunction

  initial begin
    entry(0, "m_axi_awvalid", 1, 1);
    entry(1, "m_axi_awid", AXI_ID_W, 0);
    entry(2, "m_axi_awaddr", ADDR_W, 0);
    entry(3, "m_axi_awlen", AXI_LEN_W, 0);
    entry(4, "m_axi_awsize", 3, 0);
    entry(5, "m_axi_awburst", 2, 0);
    entry(6, "m_axi_awcache", 4, 0);
    entry(7, "m_axi_awprot", 3, 0);
    entry(8, "m_axi_awuser", STREAM_ID_W, 0);
    entry(9, "m_axi_wvalid", 1, 1);
    entry(10, "m_axi_wdata", DataW, 0);
    entry(11, "m_axi_wstrb", StrbW, 0);
    entry(12, "m_axi_wlast", 1, 0);
    entry(13, "m_axi_bready", 1, 1);
    entry(14, "m_axi_arvalid", 1, 1);
    entry(15, "m_axi_arid", AXI_ID_W, 0);
    entry(16, "m_axi_araddr", ADDR_W, 0);
    entry(17, "m_axi_arlen", AXI_LEN_W, 0);
    entry(18, "m_axi_arsize", 3, 0);
    entry(19, "m_axi_arburst", 2, 0);
    entry(20, "m_axi_arcache", 4, 0);
    entry(21, "m_axi_arprot", 3, 0);
    entry(22, "m_axi_aruser", STREAM_ID_W, 0);
    entry(23, "m_axi_rready", 1, 1);
    entry(24, "s_axil_awready", 1, 1);
    entry(25, "s_axil_wready", 1, 1);
    entry(26, "s_axil_bvalid", 1, 1);
    entry(27, "s_axil_bresp", 2, 0);
    entry(28, "s_axil_arready", 1, 1);
    entry(29, "s_axil_rvalid", 1, 1);
    entry(30, "s_axil_rdata", 32, 0);
    entry(31, "s_axil_rresp", 2, 0);
    entry(32, "mac_tx_tvalid", NumPorts, 1);
    entry(33, "mac_tx_tdata", DataW, 0);
    entry(34, "mac_tx_tkeep", StrbW, 0);
    entry(35, "mac_tx_tlast", NumPorts, 0);
    entry(36, "mac_tx_tuser", NumPorts, 0);
  end

  // ---------------------------------------------------------------------------------------
  // Sequence and check
  // ---------------------------------------------------------------------------------------
  int unsigned check_cycles;
  int unsigned core_cycle = 0;  // core cycles since the reset release
  bit          checking = 1'b0;
  int unsigned samples = 0;
  int unsigned unknown_outputs = 0;
  int unsigned unknown_handshakes = 0;  // valid and ready outputs among unknown_outputs
  int unsigned num_handshakes = 0;

  // True when any bit of the output's slot is X or Z.
  function automatic bit unknown(input logic [SlotW-1:0] value, input int unsigned width);
    logic [SlotW-1:0] mask;
    mask = (width >= SlotW) ? '1 : ((SlotW'(1) << width) - 1'b1);
    return ((^(value & mask)) === 1'bx);
  endfunction

  task automatic sample (input bit port_side);
    for (int i = 0; i < int'(NumOut); i++) begin
      if (out_port[i] == port_side) begin
        samples++;
        if (unknown(out_value[i], out_width[i]) && !out_bad[i]) begin
          out_bad[i] = 1'b1;
          unknown_outputs++;
          if (out_hs[i]) unknown_handshakes++;
          $display("UNKNOWN %s at %0t ps, core cycle %0d after the reset release: %h", out_name[i],
                   $time, core_cycle, out_value[i][SlotW-1:0]);
        end
      end
    end
  endtask

  always @(negedge core_clk) begin
    if (checking) sample (1'b0);
  end
  always @(negedge port_clk) begin
    if (checking) sample (1'b1);
  end
  always @(posedge core_clk) begin
    if (checking) core_cycle++;
  end

  initial begin
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = CheckCycles;
    #0.1;
    $display("tb_gates_x: Single-25G Compact netlist from X, reset %0d core cycles, check %0d",
             ResetCycles, check_cycles);
    for (int i = 0; i < int'(NumOut); i++) begin
      $display("checked output: %-32s %3d bit  %s clock  %s", out_name[i], out_width[i],
               out_port[i] ? "port" : "core", out_hs[i] ? "handshake" : "information");
    end
    #0.4;
    core_rst_n = 1'b0;
    port_rst_n = 1'b0;
    repeat (ResetCycles) @(posedge core_clk);
    #0.1;
    core_rst_n = 1'b1;
    port_rst_n = 1'b1;
    checking   = 1'b1;
    while (core_cycle < check_cycles) @(posedge core_clk);
    @(negedge port_clk);
    #0.1;
    checking = 1'b0;
    for (int i = 0; i < int'(NumOut); i++) num_handshakes += out_hs[i];
    $display("tb_gates_x: %0d outputs checked, %0d samples, %0d outputs seen unknown", NumOut,
             samples, unknown_outputs);
    // The verdict covers every output; this line tells the handshakes apart.
    $display("tb_gates_x: handshake outputs (valid, ready): %0d checked, %0d seen unknown",
             num_handshakes, unknown_handshakes);
    if (unknown_outputs == 0 && samples > 0) $display("GATES X CHECK PASSED");
    else $display("GATES X CHECK FAILED");
    $finish;
  end
endmodule
