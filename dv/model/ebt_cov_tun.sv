// ebt_cov_tun: cover points of the tunnel transmit offload (test plan, "Tunnel offload",
// cover points), sampled by the scoreboard when a tunneled packet's completion matches the
// model's: the layers of the packet (tunnel type, outer L3, inner L3/L4 pair, outer tags as
// sent, inner tag, GENEVE option length), the checksum requests, the completion status, the
// UDP results of 0000 sent as FFFF at each layer, and per segment of a tunneled large send
// its position crossed with the outer L3 and with the outer checksum request (which outer
// IPv6 always has), the final segment's payload of 1 to 3 bytes and odd lengths. Created by
// the tunnel tests only (enable()), so its bins enter the coverage merge with their runs.
class ebt_cov_tun;
  static ebt_cov_tun inst;
  int tun;
  int ol3;
  int il;
  int otags;
  int itag;
  int opt;
  int req;
  int tso;
  int status;
  int ffff_outer;
  int ffff_inner;
  int pos;
  int l4cs;
  int last_len;
  int odd;

  covergroup cg_tun_pkt;
    cp_tun: coverpoint tun {bins vxlan = {1}; bins geneve = {2};}
    cp_ol3: coverpoint ol3 {bins v4 = {1}; bins v6 = {2};}
    // Inner L3/L4 pairs (an inner L4 exists only under an inner IP header: listed, not
    // crossed).
    cp_il: coverpoint il {
      bins v4_tcp = {5}; bins v4_udp = {6}; bins v6_tcp = {9}; bins v6_udp = {10};
    }
    cp_otags: coverpoint otags {bins none = {0}; bins one = {1}; bins two = {2};}
    cp_itag: coverpoint itag {bins none = {0}; bins one = {1};}
    cp_opt: coverpoint opt {
      bins none = {0};
      bins to_60 = {[4 : 60]};
      bins to_124 = {[64 : 124]};
      bins to_252 = {[128 : 252]};
    }
    x_layers: cross cp_tun, cp_ol3, cp_il;
    x_otags: cross cp_tun, cp_otags;
    x_itag: cross cp_tun, cp_itag;
  endgroup

  covergroup cg_tun_tx_req;
    cp_tun: coverpoint tun {bins vxlan = {1}; bins geneve = {2};}
    // Requests: [0] outer IPv4 header, [1] outer UDP, [2] inner IPv4 header, [3] inner L4.
    cp_req: coverpoint req {
      bins req[] = {[0 : 15]};
    }
    cp_tso: coverpoint tso {bins packet = {0}; bins large_send = {1};}
    cp_ffff_outer: coverpoint ffff_outer {bins sent_ffff = {1};}
    cp_ffff_inner: coverpoint ffff_inner {bins sent_ffff = {1};}
    x_req: cross cp_tun, cp_req;
    x_tso: cross cp_tun, cp_tso;
  endgroup

  covergroup cg_tun_status;
    cp_tun: coverpoint tun {bins vxlan = {1}; bins geneve = {2};}
    cp_status: coverpoint status {
      bins ok = {0}; bins malformed = {2}; bins too_long = {3}; bins tso_bad = {5};
    }
    x_status: cross cp_tun, cp_status;
  endgroup

  covergroup cg_tun_seg;
    cp_pos: coverpoint pos {bins first = {0}; bins middle = {1}; bins last = {2};}
    cp_ol3: coverpoint ol3 {bins v4 = {1}; bins v6 = {2};}
    cp_l4cs: coverpoint l4cs {bins off = {0}; bins on = {1};}
    cp_last_len: coverpoint last_len {bins one = {1}; bins two = {2}; bins three = {3};}
    cp_odd: coverpoint odd {bins even = {0}; bins odd_len = {1};}
    x_pos_ol3: cross cp_pos, cp_ol3;
    x_pos_l4cs: cross cp_pos, cp_l4cs;
  endgroup

  function new();
    cg_tun_pkt    = new();
    cg_tun_tx_req = new();
    cg_tun_status = new();
    cg_tun_seg    = new();
  endfunction

  static function void enable();
    if (inst == null) inst = new();
  endfunction

  // A tunneled packet whose completion matched: e.tun holds the request and, for a packet
  // that parsed, the layers of the frame as sent.
  function void sample (ebt_tx_expect e);
    ebt_tun_hdr t;
    t          = e.tun;
    tun        = t.tun;
    req        = int'({t.il4cs, t.iipcs, t.l4cs, t.ipcs});
    tso        = int'(t.tso);
    status     = e.status;
    ffff_outer = 0;
    ffff_inner = 0;
    if (e.status == ebt_pkg::TXS_OK && !t.tso && t.any_csum() && e.frames.size() == 1) begin
      // A computed checksum field of FFFF is always the substitute for 0000 (the
      // pseudo-header sum is never zero).
      if (t.l4cs && ebt_csum::get16(e.frames[0].data, t.ol4 + 6) == 16'hFFFF) ffff_outer = 1;
      if (t.il4cs && !t.il4_tcp && ebt_csum::get16(e.frames[0].data, t.il4 + 6) == 16'hFFFF)
        ffff_inner = 1;
    end
    cg_tun_tx_req.sample();
    cg_tun_status.sample();
    if (t.err == "") begin
      ol3   = t.ov6 ? 2 : 1;
      il    = (t.il3_type << 2) | t.il4_type;
      otags = t.otags;
      itag  = t.itag;
      opt   = t.opt_bytes;
      cg_tun_pkt.sample();
    end
    if (t.tso && e.status == ebt_pkg::TXS_OK) begin
      l4cs = int'(t.l4cs);
      foreach (e.frames[k]) begin
        pos = (k == 0) ? 0 : (k == e.frames.size() - 1) ? 2 : 1;
        last_len = (k == e.frames.size() - 1) ? e.frames[k].data.size() - t.hlen -
            (t.vlan_ins ? 4 : 0) : 0;
        odd = e.frames[k].data.size() % 2;
        cg_tun_seg.sample();
      end
    end
  endfunction
endclass
