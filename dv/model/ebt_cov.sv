// ebt_cov: functional coverage of the test plan's cover points, sampled by the scoreboard
// and the host driver: packet types and lengths per direction, TX offload requests and
// completion status, RX error flags, and the function and queue spread.
class ebt_cov;
  int dir;
  int l3;
  int l4;
  int nvlan;
  int len;
  int odd;
  int flag_bit;
  int status;
  int ipcs;
  int l4cs;
  int tso;
  int vlan;
  int ndesc;
  int func;
  int queue;

  covergroup cg_pkt;
    cp_dir: coverpoint dir {bins tx = {0}; bins rx = {1};}
    cp_l3: coverpoint l3 {bins none = {0}; bins v4 = {1}; bins v6 = {2};}
    cp_l4: coverpoint l4 {bins none = {0}; bins tcp = {1}; bins udp = {2};}
    cp_vlan: coverpoint nvlan {bins untagged = {0}; bins one_tag = {1}; bins two_tags = {2};}
    cp_len: coverpoint len {
      bins runt_frame = {[1 : 59]};
      bins minimum = {[60 : 64]};
      bins short_frame = {[65 : 127]};
      bins mid = {[128 : 511]};
      bins long_frame = {[512 : 1023]};
      bins full_size = {[1024 : 1518]};
      bins with_tags_max = {[1519 : 1522]};
      bins over_max = {[1523 : 16383]};
    }
    cp_odd: coverpoint odd {bins even = {0}; bins odd_len = {1};}
    // L4 types exist only under an IP header, so the pairs are listed, not crossed.
    cp_l3_l4: coverpoint {
      2'(l3), 2'(l4)
    } {
      bins none_none = {4'h0};
      bins v4_none = {4'h4};
      bins v4_tcp = {4'h5};
      bins v4_udp = {4'h6};
      bins v6_none = {4'h8};
      bins v6_tcp = {4'h9};
      bins v6_udp = {4'ha};
    }
    x_dir_l4: cross cp_dir, cp_l4;
  endgroup

  covergroup cg_rx_flag;
    cp_flag: coverpoint flag_bit {
      bins ip_good = {0};
      bins ip_bad = {1};
      bins l4_good = {2};
      bins l4_bad = {3};
      bins fragment = {4};
      bins runt = {5};
      bins fcs_err = {6};
      bins bad_len = {7};
      bins oversize = {8};
      bins dma_err = {9};
      bins vlan = {10};
    }
  endgroup

  covergroup cg_tx_req;
    cp_ipcs: coverpoint ipcs {bins off = {0}; bins on = {1};}
    cp_l4cs: coverpoint l4cs {bins off = {0}; bins on = {1};}
    cp_tso: coverpoint tso {bins off = {0}; bins on = {1};}
    cp_vlan: coverpoint vlan {bins off = {0}; bins on = {1};}
    cp_ndesc: coverpoint ndesc {
      bins one = {1}; bins few = {[2 : 4]}; bins many = {[5 : 15]}; bins max = {16};
    }
    x_csum: cross cp_ipcs, cp_l4cs;
  endgroup

  covergroup cg_tx_status;
    cp_status: coverpoint status {
      bins ok = {0};
      bins rd_err = {1};
      bins malformed = {2};
      bins too_long = {3};
      bins src_denied = {4};
      bins tso_bad = {5};
    }
  endgroup

  covergroup cg_spread;
    cp_dir: coverpoint dir {bins tx = {0}; bins rx = {1};}
    cp_func: coverpoint func {bins pf = {0}; bins low = {[1 : 15]}; bins high = {[16 : 63]};}
    cp_queue: coverpoint queue {
      bins q0 = {0}; bins q1_7 = {[1 : 7]}; bins q8_63 = {[8 : 63]}; bins q64up = {[64 : 1023]};
    }
    x_dir_q: cross cp_dir, cp_queue;
  endgroup

  function new();
    cg_pkt       = new();
    cg_rx_flag   = new();
    cg_tx_req    = new();
    cg_tx_status = new();
    cg_spread    = new();
  endfunction

  function void sample_frame(int d, const ref byte unsigned data[$], input bit [15:0] flags);
    ebt_pkt_info p;
    p     = ebt_pkt_info::parse(data);
    dir   = d;
    l3    = p.l3_type;
    l4    = p.l4_type;
    nvlan = p.nvlan;
    len   = data.size();
    odd   = len % 2;
    cg_pkt.sample();
    for (int i = 0; i < 11; i++)
    if (flags[i]) begin
      flag_bit = i;
      cg_rx_flag.sample();
    end
  endfunction

  function void sample_tx_req(ebt_pkg::ebt_tx_desc_t d0, int n);
    ipcs  = d0.ip_csum;
    l4cs  = d0.l4_csum;
    tso   = d0.tso;
    vlan  = d0.vlan_ins;
    ndesc = n;
    cg_tx_req.sample();
  endfunction

  function void sample_tx_status(int s);
    status = s;
    cg_tx_status.sample();
  endfunction

  function void sample_spread(int d, int f, int q);
    dir   = d;
    func  = f;
    queue = q;
    cg_spread.sample();
  endfunction
endclass
