// ebt_test_tx_drops: transmit drops that keep the queue running, and the source address
// check. Function 1: check on, untagged allowed, MACs A and B valid (entries 0 and 2) and C
// present but not valid (entry 1), VLANs 100 and 200 valid (entries 0 and 3) and 300 not
// valid. Between good packets: source MACs A, B (sent), C and D (status 4, source denied);
// inserted and in-packet tags, one and two tags, 100 / 200 sent and 101 / 300 denied, the
// inserted tag deciding over one already present, priority bits ignored; large sends
// denied by MAC and by inserted VLAN (no segment on the wire) and one allowed; offload on
// wrong headers (status 2) and a 1,523-byte packet (status 3). Function 2: check on with
// untagged not allowed (untagged denied, VLAN 100 sent). Function 3: entries set, check
// disabled: everything sent. Then function 1's check is turned off (a denied MAC and a
// denied large send are sent) and on again without untagged. The SAV registers read zero
// from reset, read back per function (FSEL) as written, and answer SLVERR from a function's
// own page.
class ebt_test_tx_drops extends ebt_test_base;
  localparam bit [47:0] MacA = 48'h02_00_00_00_10_01;
  localparam bit [47:0] MacB = 48'h02_00_00_00_10_02;
  localparam bit [47:0] MacC = 48'h02_00_00_00_10_03;
  localparam bit [47:0] MacD = 48'h02_00_00_00_66_66;
  int n_pkt = 0;

  function new(ebt_env e);
    super.new(e, "tx_drops");
  endfunction

  task good(ebt_q_state q, int k);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp  = k % 2;
    b.smac = MacA;
    b.src4 = 32'h0A05_0000 | 32'(k);
    for (int i = 0; i < 64 + k; i++) pay.push_back(8'(i * 7 + k));
    b.good_l4_csum = 0;
    b.build(pkt, pay, env.rng);
    d0         = '0;
    d0.l4_csum = 1;
    env.host.tx_post(q, pkt, d0, 1 + k % 3, $sformatf("good%0d", k));
  endtask

  // The test's own expectation is compared with the model's before the packet is posted.
  function void expect_status(ebt_q_state q, int kind, int exp_status);
    ebt_tx_expect e;
    e = env.sb.last_tx(q.abs_q);
    if (e.status != exp_status)
      $fatal(
        1,
        "%s: model gives status %0d for case %0d, the test expects %0d",
        name,
        e.status,
        kind,
        exp_status
      );
  endfunction

  task bad(ebt_q_state q, int kind);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    int exp_status;
    d0         = '0;
    b.smac     = MacA;
    b.src4     = 32'h0A06_0000 | 32'(n_pkt++);
    exp_status = ebt_pkg::TXS_SRC_DENIED;
    for (int i = 0; i < 80; i++) pay.push_back(8'(i));
    case (kind)
      0:       b.smac = MacD;  // source MAC not in the set
      1: begin  // inserted VLAN not allowed
        d0.vlan_ins = 1;
        d0.vlan_tci = 16'h0065;
      end
      2: begin  // VLAN in the packet held by an entry that is not valid
        b.nvlan  = 1;
        b.tci[0] = 16'h012C;
      end
      3: begin  // IPv4 header checksum on IPv6
        b.v6       = 1;
        d0.ip_csum = 1;
        exp_status = ebt_pkg::TXS_MALFORMED;
      end
      4, 5: begin  // checksum offload on a frame that is not IP
        d0.ip_csum = (kind == 4);
        d0.l4_csum = (kind == 5);
        exp_status = ebt_pkg::TXS_MALFORMED;
      end
      6: begin  // L4 checksum on an IPv4 fragment
        d0.l4_csum = 1;
        exp_status = ebt_pkg::TXS_MALFORMED;
      end
      7: begin  // too long
        pay = {};
        for (int i = 0; i < 1523 - 42; i++) pay.push_back(8'(i));
        exp_status = ebt_pkg::TXS_TOO_LONG;
      end
      8:       b.smac = MacC;  // MAC entry present but not valid
      9: begin  // second valid MAC (entry 2)
        b.smac     = MacB;
        exp_status = ebt_pkg::TXS_OK;
      end
      10: begin  // inserted VLAN of entry 3
        d0.vlan_ins = 1;
        d0.vlan_tci = 16'h00C8;
        exp_status  = ebt_pkg::TXS_OK;
      end
      11: begin  // VLAN 100 in the packet
        b.nvlan    = 1;
        b.tci[0]   = 16'h0064;
        exp_status = ebt_pkg::TXS_OK;
      end
      12: begin  // inserted 100 in front of 300 in the packet: the outer tag decides
        b.nvlan     = 1;
        b.tci[0]    = 16'h012C;
        d0.vlan_ins = 1;
        d0.vlan_tci = 16'h0064;
        exp_status  = ebt_pkg::TXS_OK;
      end
      13: begin  // inserted 300 in front of 100
        b.nvlan     = 1;
        b.tci[0]    = 16'h0064;
        d0.vlan_ins = 1;
        d0.vlan_tci = 16'h012C;
      end
      14: begin  // two tags, outer 200 (88A8), inner 300
        b.nvlan    = 2;
        b.tci      = '{16'h00C8, 16'h012C};
        exp_status = ebt_pkg::TXS_OK;
      end
      15: begin  // two tags, outer 300, inner 100
        b.nvlan = 2;
        b.tci   = '{16'h012C, 16'h0064};
      end
      16: begin  // VLAN 100 with priority and DEI bits
        d0.vlan_ins = 1;
        d0.vlan_tci = 16'hF064;
        exp_status  = ebt_pkg::TXS_OK;
      end
      default: $fatal(1, "%s: no case %0d", name, kind);
    endcase
    b.udp = 1;
    b.build(pkt, pay, env.rng);
    if (kind == 4 || kind == 5) begin
      pkt[12] = 8'h88;  // local experimental ethertype: not IP
      pkt[13] = 8'hB5;
    end
    if (kind == 6) begin
      pkt[b.l3_off+6] = 8'h20;  // MF
      ebt_nic_model::put_ip_csum(pkt, b.l3_off);
    end
    env.host.tx_post(q, pkt, d0, 2, $sformatf("case%0d", kind));
    expect_status(q, kind, exp_status);
  endtask

  // A large send from MAC smac, with an inserted tag when tci is not zero.
  task tso(ebt_q_state q, bit [47:0] smac, bit [15:0] tci, int payload, int mss, int exp_status,
           string nm);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.smac      = smac;
    b.src4      = 32'h0A07_0000 | 32'(n_pkt++);
    b.sport     = 16'(2000 + n_pkt);
    b.tcp_flags = 8'h18;
    ebt_tso_pkt::make(b, payload, mss, env.rng, pkt, d0);
    d0.vlan_ins = (tci != 0);
    d0.vlan_tci = tci;
    env.host.tx_post(q, pkt, d0, 3, nm);
    expect_status(q, 100 + n_pkt, exp_status);
  endtask

  // SAV_* of function f (FSEL) read back against the model's copy of what was written.
  task sav_readback(int f);
    ebt_sav_set s;
    bit [31:0] d;
    s = env.model.fn[f].sav;
    env.host.reg_wr(0, R_FSEL, 32'(f));
    env.host.reg_rd(0, R_SAV_CTRL, d);
    if (d != {30'h0, s.untagged_ok, s.enable})
      $fatal(1, "%s: function %0d SAV_CTRL reads %08h", name, f, d);
    for (int i = 0; i < int'(ebt_pkg::SAV_MACS); i++) begin
      env.host.reg_rd(0, R_SAV_MAC_LO + 8 * i, d);
      if (d != s.mac[i][31:0]) $fatal(1, "%s: function %0d SAV_MAC_LO[%0d] %08h", name, f, i, d);
      env.host.reg_rd(0, R_SAV_MAC_HI + 8 * i, d);
      if (d != {s.mac_valid[i], 15'h0, s.mac[i][47:32]})
        $fatal(1, "%s: function %0d SAV_MAC_HI[%0d] %08h", name, f, i, d);
    end
    for (int i = 0; i < int'(ebt_pkg::SAV_VLANS); i++) begin
      env.host.reg_rd(0, R_SAV_VLAN + 4 * i, d);
      if (d != {s.vid_valid[i], 19'h0, s.vid[i]})
        $fatal(1, "%s: function %0d SAV_VLAN[%0d] %08h", name, f, i, d);
    end
  endtask

  virtual task run();
    ebt_q_state q1;
    ebt_q_state q2;
    ebt_q_state q3;
    bit [48:0] macs[$];
    bit [12:0] vids[$];
    bit [31:0] d;
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    env.host.pf_assign(2, 2, 1, 2, 1, stream_of(2));
    env.host.pf_assign(3, 3, 1, 3, 1, stream_of(3));
    // Reset values (zero: check off), then each function's registers after programming; the
    // SAV registers are PF-reserved (SLVERR from a function's own page).
    sav_readback(1);
    env.host.reg_wr(1, R_SAV_CTRL, 32'h1, 2'b10);
    env.host.reg_rd(1, R_SAV_MAC_LO, d, 2'b10);
    macs = '{{1'b1, MacA}, {1'b0, MacC}, {1'b1, MacB}};
    vids = '{{1'b1, 12'd100}, {1'b0, 12'd300}, 13'h0, {1'b1, 12'd200}};
    env.host.pf_sav(1, 1, 1, macs, vids);
    macs = '{{1'b1, MacA}};
    vids = '{{1'b1, 12'd100}};
    env.host.pf_sav(2, 1, 0, macs, vids);
    env.host.pf_sav(3, 0, 0, macs, vids);
    for (int f = 1; f < 4; f++) sav_readback(f);
    for (int f = 1; f < 4; f++) env.host.msi_setup(f, 0);
    env.host.q_setup(1, 0, 0, 7, 7, 0, 0, 1, 0, q1);
    env.host.q_setup(2, 0, 0, 6, 6, int'(env.cfg.num_ports) - 1, 0, 1, 0, q2);
    env.host.q_setup(3, 0, 0, 6, 6, 0, 0, 1, 0, q3);
    fork
      env.host.poll_loop();
    join_none
    // Function 1: every case between two good packets.
    for (int kind = 0; kind < 17; kind++) begin
      good(q1, 2 * kind);
      bad(q1, kind);
      good(q1, 2 * kind + 1);
      env.host.tx_doorbell(q1);
    end
    tso(q1, MacD, 16'h0, 5000, 1000, ebt_pkg::TXS_SRC_DENIED, "tso_mac_denied");
    good(q1, 100);
    tso(q1, MacA, 16'h00C8, 4000, 1200, ebt_pkg::TXS_OK, "tso_vlan_allowed");
    tso(q1, MacB, 16'h012C, 3000, 700, ebt_pkg::TXS_SRC_DENIED, "tso_vlan_denied");
    good(q1, 101);
    env.host.tx_doorbell(q1);
    // Function 2: untagged not allowed.
    begin
      ebt_pkt_build b = new();
      byte unsigned pkt[$];
      byte unsigned pay[$];
      ebt_pkg::ebt_tx_desc_t d0;
      for (int i = 0; i < 100; i++) pay.push_back(8'(i + 5));
      for (int k = 0; k < 3; k++) begin
        b        = new();
        b.smac   = MacA;
        b.src4   = 32'h0A08_0000 | 32'(k);
        b.nvlan  = (k == 1) ? 1 : 0;
        b.tci[0] = 16'h0064;
        b.build(pkt, pay, env.rng);
        d0          = '0;
        d0.vlan_ins = (k == 2);
        d0.vlan_tci = 16'h3064;
        env.host.tx_post(q2, pkt, d0, 1, $sformatf("f2_%0d", k));
        expect_status(q2, 200 + k, (k == 0) ? ebt_pkg::TXS_SRC_DENIED : ebt_pkg::TXS_OK);
      end
      tso(q2, MacA, 16'h0, 2000, 600, ebt_pkg::TXS_SRC_DENIED, "f2_tso_untagged");
      tso(q2, MacA, 16'h0064, 2000, 600, ebt_pkg::TXS_OK, "f2_tso_tagged");
      env.host.tx_doorbell(q2);
      // Function 3: check disabled, a MAC and a VLAN outside its entries are sent.
      b        = new();
      b.smac   = MacD;
      b.nvlan  = 1;
      b.tci[0] = 16'h012C;
      b.src4   = 32'h0A09_0000;
      b.build(pkt, pay, env.rng);
      d0 = '0;
      env.host.tx_post(q3, pkt, d0, 2, "f3_unchecked");
      expect_status(q3, 300, ebt_pkg::TXS_OK);
      tso(q3, MacD, 16'h0, 3000, 1000, ebt_pkg::TXS_OK, "f3_tso_unchecked");
      env.host.tx_doorbell(q3);
    end
    wait_done();
    // Function 1's check off: a denied MAC and a denied large send now leave.
    env.host.pf_sav_ctrl(1, 0, 1);
    bad_again(q1, 0, ebt_pkg::TXS_OK);
    tso(q1, MacD, 16'h0, 5000, 1000, ebt_pkg::TXS_OK, "tso_mac_unchecked");
    env.host.tx_doorbell(q1);
    wait_done();
    // On again without untagged frames: untagged MAC A denied, VLAN 100 sent.
    env.host.pf_sav_ctrl(1, 1, 0);
    good(q1, 200);
    expect_status(q1, 400, ebt_pkg::TXS_SRC_DENIED);
    bad(q1, 11);
    env.host.tx_doorbell(q1);
    wait_done();
    finish();
  endtask

  // Case `kind` again, with the status the current setting gives.
  task bad_again(ebt_q_state q, int kind, int exp_status);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    for (int i = 0; i < 90; i++) pay.push_back(8'(i + kind));
    b.smac = MacD;
    b.src4 = 32'h0A06_0100 | 32'(kind);
    b.build(pkt, pay, env.rng);
    d0 = '0;
    env.host.tx_post(q, pkt, d0, 1, $sformatf("again%0d", kind));
    expect_status(q, 500 + kind, exp_status);
  endtask
endclass
