// ebt_test_tx_drops: transmit drops that keep the queue running. Function 1 has the source
// check on (two allowed MACs, VLAN 100, untagged allowed). Interleaved with good packets:
// a wrong source MAC, a wrong inserted VLAN, a wrong VLAN already in the packet (status 4,
// source denied); IPv4 header checksum offload on an IPv6 packet and on a non-IP frame, L4
// checksum offload on a non-IP frame and on an IPv4 fragment (status 2, malformed); a packet
// of 1,523 bytes (status 3). Every good packet around them must be sent and every drop must
// complete with its status in ring order, without a frame.
class ebt_test_tx_drops extends ebt_test_base;
  function new(ebt_env e);
    super.new(e, "tx_drops");
  endfunction

  task good(ebt_q_state q, int k);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    b.udp  = k % 2;
    b.smac = 48'h02_00_00_00_10_01;
    b.src4 = 32'h0A05_0000 | 32'(k);
    for (int i = 0; i < 64 + k; i++) pay.push_back(8'(i * 7 + k));
    b.good_l4_csum = 0;
    b.build(pkt, pay, env.rng);
    d0         = '0;
    d0.l4_csum = 1;
    env.host.tx_post(q, pkt, d0, 1 + k % 3, $sformatf("good%0d", k));
  endtask

  task bad(ebt_q_state q, int kind);
    ebt_pkt_build b = new();
    byte unsigned pkt[$];
    byte unsigned pay[$];
    ebt_pkg::ebt_tx_desc_t d0;
    ebt_tx_expect e;
    int exp_status;
    d0     = '0;
    b.smac = 48'h02_00_00_00_10_01;
    for (int i = 0; i < 80; i++) pay.push_back(8'(i));
    case (kind)
      0: begin  // source MAC not allowed
        b.smac     = 48'h02_00_00_00_66_66;
        exp_status = ebt_pkg::TXS_SRC_DENIED;
      end
      1: begin  // inserted VLAN not allowed
        d0.vlan_ins = 1;
        d0.vlan_tci = 16'h0065;
        exp_status  = ebt_pkg::TXS_SRC_DENIED;
      end
      2: begin  // VLAN in the packet not allowed
        b.nvlan    = 1;
        b.tci[0]   = 16'h00C8;
        exp_status = ebt_pkg::TXS_SRC_DENIED;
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
      default: begin  // too long
        pay = {};
        for (int i = 0; i < 1523 - 42; i++) pay.push_back(8'(i));
        exp_status = ebt_pkg::TXS_TOO_LONG;
      end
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
    env.host.tx_post(q, pkt, d0, 2, $sformatf("bad%0d", kind));
    e = env.sb.last_tx(q.abs_q);
    if (e.status != exp_status)
      $fatal(
        1,
        "%s: model gives status %0d for drop kind %0d, the test expects %0d",
        name,
        e.status,
        kind,
        exp_status
      );
  endtask

  virtual task run();
    ebt_q_state q;
    bit [47:0] macs[$];
    env.host.pf_assign(0, 0, 1, 0, 1, stream_of(0));
    env.host.pf_assign(1, 1, 1, 1, 1, stream_of(1));
    macs = '{48'h02_00_00_00_10_01, 48'h02_00_00_00_10_02};
    env.host.pf_sav(1, 1, macs, 12'd100, 1);
    env.host.msi_setup(1, 0);
    env.host.q_setup(1, 0, 0, 7, 7, 0, 0, 1, 0, q);
    fork
      env.host.poll_loop();
    join_none
    for (int kind = 0; kind < 8; kind++) begin
      good(q, 2 * kind);
      bad(q, kind);
      good(q, 2 * kind + 1);
      env.host.tx_doorbell(q);
    end
    wait_done();
    finish();
  endtask
endclass
