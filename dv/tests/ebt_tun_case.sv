// ebt_tun_case: one case of the tunnel transmit corpus (dv/tests/cases/tun_tx_corpus.txt,
// written by dv/py/gen_corpus.py with scapy): its name, kind (a whole packet, or the header
// template of a large send), first descriptor, the status the corpus computed for each
// configuration (independently of the SystemVerilog model), and its bytes. load() reads
// the corpus; packet() gives the packet to post (a large send: the template, `payload`
// random bytes, and the outer and inner IP lengths and the outer UDP length written for the
// whole packet, modulo 2^16, as software would).
class ebt_tun_case;
  string                name;
  string                kind;
  bit           [127:0] desc;
  int                   status  [2];
  int                   payload;
  int                   ol3;
  int                   ol4;
  int                   il3;
  byte unsigned         data    [$];

  static function void load(string path, ref ebt_tun_case q[$]);
    int fd;
    string line;
    string dh;
    string hx;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tunnel corpus: cannot open %s", path);
    while (!$feof(
      fd
    )) begin
      ebt_tun_case c;
      int nf;
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 3 || line[0] == "#") continue;
      c = new();
      nf = $sscanf(
        line,
        "%s %s %s %d %d %d %d %d %d %s",
        c.name,
        c.kind,
        dh,
        c.status[0],
        c.status[1],
        c.payload,
        c.ol3,
        c.ol4,
        c.il3,
        hx
      );
      if (nf != 10 || dh.len() != 32) $fatal(1, "tunnel corpus: bad line '%s'", line);
      for (int i = 0; i < 16; i++) c.desc[8*i+:8] = 8'(dh.substr(2 * i, 2 * i + 1).atohex());
      for (int i = 0; i + 1 < hx.len(); i += 2) c.data.push_back(8'(hx.substr(i, i + 1).atohex()));
      q.push_back(c);
    end
    $fclose(fd);
    if (q.size() == 0) $fatal(1, "tunnel corpus %s is empty", path);
  endfunction

  function void packet(ebt_rng rng, ref byte unsigned pkt[$]);
    int n;
    pkt = data;
    if (kind != "tso") return;
    for (int i = 0; i < payload; i++) pkt.push_back(8'(rng.next32()));
    n = pkt.size();
    if (pkt[ol3][7:4] == 4'd4) ebt_csum::put16(pkt, ol3 + 2, 16'(n - ol3));
    else ebt_csum::put16(pkt, ol3 + 4, 16'(n - ol3 - 40));
    ebt_csum::put16(pkt, ol4 + 4, 16'(n - ol4));
    if (pkt[il3][7:4] == 4'd4) ebt_csum::put16(pkt, il3 + 2, 16'(n - il3));
    else ebt_csum::put16(pkt, il3 + 4, 16'(n - il3 - 40));
  endfunction
endclass
